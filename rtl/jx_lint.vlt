// ============================================================================
// jx_lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// sc_second and the middle-buffer occupancy are observed by the testbench
// monitor only; no unit needs them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/jx_top.v" -match "*'sc_second'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/jx_top.v" -match "*'mb_occupancy'*"

