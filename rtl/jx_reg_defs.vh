// ============================================================================
// jx_reg_defs.vh : register field and counter widths
// ============================================================================

`ifndef JX_REG_DEFS_VH
`define JX_REG_DEFS_VH

// Age and hold limits, in SCs
`define JX_AGE_W           12

// ----------------------------------------------------------------------------
// Event counters
// ----------------------------------------------------------------------------
`define JX_CNT_W            32
`define JX_PORT_CNTS        8
`define JX_GLOBAL_CNTS      5

`endif
