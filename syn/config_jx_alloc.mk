# ============================================================================
# config_jx_alloc.mk : layout settings of the allocator
# ============================================================================

# The allocator has about 4,800 pins on 2,200 um2 of cells, so its die is
# sized by the pin perimeter rather than by the cells. Its pins are spread
# over two layers in each direction, because with one layer each the pins sit
# two tracks apart and the detailed router did not clear the edges.
export CORE_UTILIZATION = 15
export IO_PLACER_H      = M4 M6
export IO_PLACER_V      = M5 M7

# Every one of its 2,400 or so output bits holds for the clock skew margin,
# which takes more hold buffers than the stock repair's limit of a fifth of
# the instances
export PRE_CTS_TCL          = $(JX_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(JX_ROOT)/syn/hold_repair.tcl
