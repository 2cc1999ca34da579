# ============================================================================
# config_jx_ibm.mk : layout settings of the input buffer manager
# ============================================================================

# The data words written into the bit-sliced cell-store macros hold against
# the late macro clock, and their hold buffers reached the stock repair's
# limit of a fifth of the instances in clock tree synthesis
export PRE_CTS_TCL          = $(JX_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(JX_ROOT)/syn/hold_repair.tcl
