`verilator_config
// ============================================================================
// crw_waivers.vlt : Lint waivers, each with its reason
// ============================================================================

// The macro view has ports only, so its output is undriven by design.
lint_off -rule UNDRIVEN -file "*/crw_macro_stub.v"
lint_off -rule UNUSEDSIGNAL -file "*/crw_macro_stub.v"

// Every unit includes the shared localparam files and uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/rtl/include/*.vh"
