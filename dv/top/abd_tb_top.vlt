`verilator_config
// The malformed-descriptor tests force the response offer at the packer's port
forceable -module "abd_packer" -var "am_rsp_slots"
