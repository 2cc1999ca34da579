# ============================================================================
# config_jx_slot_timer.mk : layout settings of the slot timer
# ============================================================================

# The slot timer has about 330 cells and drives its count and phase to every
# unit, so the hold buffers of its outputs pass the stock repair's limit
export PRE_CTS_TCL          = $(JX_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(JX_ROOT)/syn/hold_repair.tcl
