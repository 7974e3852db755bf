`verilator_config
// The malformed-descriptor tests force the response offer into the packer
forceable -module "abd_top" -var "am_rsp_slots"
