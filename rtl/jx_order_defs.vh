// ============================================================================
// jx_order_defs.vh : write-order stamps of middle-buffer copies
// ============================================================================

`ifndef JX_ORDER_DEFS_VH
`define JX_ORDER_DEFS_VH

// ----------------------------------------------------------------------------
// Stamps and epoch ages
// ----------------------------------------------------------------------------
// Every copy carries the SC count of its write. Its epoch age counts the
// epochs since then and stops at its top value.
`define JX_STAMP_W         20
`define JX_EPOCH_AGE_W     4
// The middle-buffer proof sets a short epoch, so that ticks fall inside its
// depth. Every other build keeps 2^17 SCs.
`ifndef JX_EPOCH_W
`define JX_EPOCH_W         17
`endif

`endif
