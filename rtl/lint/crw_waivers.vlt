`verilator_config
// ============================================================================
// crw_waivers.vlt : Lint waivers, each with its reason
// ============================================================================

// The macro view has ports only, so its output is undriven by design.
lint_off -rule UNDRIVEN -file "*/crw_macro_stub.v"
lint_off -rule UNUSEDSIGNAL -file "*/crw_macro_stub.v"
