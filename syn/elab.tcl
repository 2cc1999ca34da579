# ============================================================================
# elab.tcl : structural checks of the whole design
# ============================================================================
yosys read_slang -f $::env(JX_FILELIST) --top jx_top
yosys hierarchy -check -top jx_top
yosys proc
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
