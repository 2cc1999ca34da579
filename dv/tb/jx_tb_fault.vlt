// ============================================================================
// jx_tb_fault.vlt : Verilator configuration of the top-level testbench
// ============================================================================
// The descriptor array of each middle buffer is reachable from C++ so that a
// test can corrupt stored descriptors: no register injects descriptor errors.

`verilator_config

public_flat_rw -module "jx_mid_buf" -var "desc_mem"
