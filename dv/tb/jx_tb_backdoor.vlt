// ============================================================================
// jx_tb_backdoor.vlt : cell-store RAMs visible to the testbench backdoor
// ============================================================================

`verilator_config

public_flat_rw -module "jx_sp_ram" -var "mem"
public_flat_rd -module "jx_sp_ram" -var "ce"
public_flat_rd -module "jx_sp_ram" -var "we"
public_flat_rd -module "jx_sp_ram" -var "addr"
