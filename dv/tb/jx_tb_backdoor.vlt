// ============================================================================
// jx_tb_backdoor.vlt : RAMs and ports visible to the testbench backdoor
// ============================================================================

`verilator_config

public_flat_rw -module "jx_sp_ram" -var "mem"
public_flat_rd -module "jx_sp_ram" -var "ce"
public_flat_rd -module "jx_sp_ram" -var "we"
public_flat_rd -module "jx_sp_ram" -var "addr"

// List register files
public_flat_rw -module "jx_tp_ram" -var "mem"
public_flat_rd -module "jx_tp_ram" -var "re"
public_flat_rd -module "jx_tp_ram" -var "raddr"
public_flat_rd -module "jx_tp_ram" -var "we"
public_flat_rd -module "jx_tp_ram" -var "waddr"
public_flat_rd -module "jx_tp_ram" -var "wdata"

// Free-list offer and returned counts of the input buffers
public_flat_rd -module "jx_ibm" -var "free_valid"
public_flat_rd -module "jx_ibm" -var "free_cell"
public_flat_rd -module "jx_ibm" -var "free_take"
public_flat_rd -module "jx_ibm" -var "ret_valid"
public_flat_rd -module "jx_ibm" -var "ret_class"
public_flat_rd -module "jx_ibm" -var "ret_fanout"

// Delivery of the middle buffers
public_flat_rd -module "jx_mid_buf" -var "dl_valid"
public_flat_rd -module "jx_mid_buf" -var "dl_anon"
public_flat_rd -module "jx_mid_buf" -var "dl_input"
