# ============================================================================
# reset_arcs.tcl : Timing through the flop clears after placement
# ============================================================================

# A reset that asserts clears flops whose outputs reach the SRAM pins in the
# same cycle, so the timer follows the clear arcs from clock tree synthesis
# on. Before that the reset net is unbuffered, and the arcs stay off.
set ::sta_preset_clear_arcs_enabled 1
