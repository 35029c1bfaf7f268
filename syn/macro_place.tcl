# ============================================================================
# macro_place.tcl : SRAM macro placement in two rows
# ============================================================================

# Banks 0 to 3 form the lower row and banks 4 to 7 the upper row, two macros
# a bank, so every bank sits on the channel that holds the crossbar and its
# own AMO ALU. The lower row is mirrored to turn its pins up to the channel.
set macro_width   416.64
set macro_height  618.3
set pair_gap      10.0
set bank_gap      30.0
set row_x         68.5
set lower_y       30.0
set upper_y       1288.3

set bank_pitch [expr {2 * $macro_width + $pair_gap + $bank_gap}]

for {set bank 0} {$bank < 8} {incr bank} {
    set column [expr {$bank % 4}]
    if {$bank < 4} {
        set y      $lower_y
        set orient MX
    } else {
        set y      $upper_y
        set orient R0
    }
    for {set half 0} {$half < 2} {incr half} {
        set x [expr {$row_x + $column * $bank_pitch + $half * ($macro_width + $pair_gap)}]
        place_macro -macro_name "g_bank\[$bank\].u_bank.u_ram.g_macro\[$half\].u_macro" \
            -location [list $x $y] -orientation $orient
    }
}
