// ============================================================================
// jx_order_defs.vh : write-order stamps of middle-buffer copies
// ============================================================================

`ifndef JX_ORDER_DEFS_VH
`define JX_ORDER_DEFS_VH

// ----------------------------------------------------------------------------
// Stamps and epoch ages
// ----------------------------------------------------------------------------
// Every copy carries the class count of its output and class at its write.
// Its epoch age counts the epochs of that count since then and stops at its
// top value.
`define JX_STAMP_W         20
`define JX_EPOCH_AGE_W     4
// The proofs set a short epoch, so that ticks fall inside their depth.
// Every other build keeps 2^17 class SCs.
`ifndef JX_EPOCH_W
`define JX_EPOCH_W         17
`endif

// ----------------------------------------------------------------------------
// Head ages that change the match and the admissions
// ----------------------------------------------------------------------------
// A low-class head of the aged age joins the high-class pass of the matcher.
// A head of the hold age prunes its output and class from the fanouts, so no
// queued copy gets old enough to lose its order.
`define JX_AGED_AGE        2
`define JX_HOLD_AGE        12

`endif
