`verilator_config
// ============================================================================
// crw_waivers.vlt : Lint waivers, each with its reason
// ============================================================================

// The macro views have ports only, so their outputs are undriven by design.
lint_off -rule UNDRIVEN -file "*RM_IHPSG13_1P_4096x16_c3_bm_bist.v"
lint_off -rule UNUSEDSIGNAL -file "*RM_IHPSG13_1P_4096x16_c3_bm_bist.v"
lint_off -rule UNDRIVEN -file "*RM_IHPSG13_1P_4096x8_c3_bm_bist.v"
lint_off -rule UNUSEDSIGNAL -file "*RM_IHPSG13_1P_4096x8_c3_bm_bist.v"

// A unit uses only some of the parameters of each file it includes.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'CRW_*"

// The macro widths are used only by the macro build of the RAM wrapper.
lint_off -rule UNUSEDPARAM -file "*crw_ram_4096x39.v" -match "*HALF_W*"
lint_off -rule UNUSEDPARAM -file "*crw_ram_4096x39.v" -match "*CHECK_W*"

// The ripe bits of each store-buffer slot are the state the lane copies
// mirror and are read by the checkers only, so synthesis removes them.
lint_off -rule UNUSEDSIGNAL -file "*crw_stb.v" -match "*'fripe_q'*"

// The lane copies, the grants and fill phases of each slot half, the merge
// and the departure of the second are formed in the store-lane part of the
// store buffer. Its top level names them for the checker and the proof
// harness, which read them there, and has no use for them itself.
lint_off -rule UNUSEDSIGNAL -file "*crw_stb.v" -match "*'lane_head_*_q'*"
lint_off -rule UNUSEDSIGNAL -file "*crw_stb.v" -match "*'lane_next_*_q'*"
lint_off -rule UNUSEDSIGNAL -file "*crw_stb.v" -match "*'fill_gnt'*"
lint_off -rule UNUSEDSIGNAL -file "*crw_stb.v" -match "*'write_gnt'*"
lint_off -rule UNUSEDSIGNAL -file "*crw_stb.v" -match "*'fill_next_own'*"
lint_off -rule UNUSEDSIGNAL -file "*crw_stb.v" -match "*'merge'*"
lint_off -rule UNUSEDSIGNAL -file "*crw_stb.v" -match "*'second_leaves'*"
