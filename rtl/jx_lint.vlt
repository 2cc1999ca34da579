// ============================================================================
// jx_lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// The visible grid and the middle-buffer occupancy are observed by the
// testbench monitor only. The units load their own grid from sc_phase_next.
lint_off -rule UNUSEDSIGNAL -file "*rtl/jx_top.v" -match "*'sc_start'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/jx_top.v" -match "*'sc_phase'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/jx_top.v" -match "*'sc_second'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/jx_top.v" -match "*'slot_start'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/jx_top.v" -match "*'mb_occupancy'*"

