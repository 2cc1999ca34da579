# ============================================================================
# config_jx_ingress.mk : layout settings of the ingress port
# ============================================================================

# Every bit of its input-buffer word holds for the clock skew margin, and the
# hold buffers of those outputs reached the stock repair's limit of a fifth
# of the instances in clock tree synthesis
export PRE_CTS_TCL          = $(JX_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(JX_ROOT)/syn/hold_repair.tcl
