`verilator_config
// Ports writable, the nets of each die readable
public_flat_rw -module "abd_tb_top" -var "*"
public_flat_rd -module "abd_top" -var "*"

// The malformed-descriptor tests force the response offer at the packer's port
public_flat_rd -module "abd_packer" -var "am_rsp_*"
public_flat_rd -module "abd_packer" -var "pk_rsp_take"
public_flat_rw -module "abd_packer" -var "am_rsp_slots"
forceable -module "abd_packer" -var "am_rsp_slots"

// R data slots the receive check still expects, for the short reset test
public_flat_rd -module "abd_rxcheck" -var "owed_reg"
