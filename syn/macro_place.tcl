# ============================================================================
# macro_place.tcl : SRAM macro placement in two rows
# ============================================================================

# Banks 0 to 3 form the lower row and banks 4 to 7 the upper row. A bank is
# its two data macros with the check-bit macro between them, so every bank
# sits on the channel that holds the crossbar, and the encoder and decoder of
# the bank lie close to all three. The lower row is mirrored to turn its pins
# up to the channel.
set data_width    416.64
set check_width   236.8
set macro_gap     10.0
set bank_gap      30.0
set row_x         69.84
set lower_y       30.0
set upper_y       1288.3

set bank_width [expr {2 * $data_width + $check_width + 2 * $macro_gap}]
set bank_pitch [expr {$bank_width + $bank_gap}]

for {set bank 0} {$bank < 8} {incr bank} {
    set column [expr {$bank % 4}]
    if {$bank < 4} {
        set y      $lower_y
        set orient MX
    } else {
        set y      $upper_y
        set orient R0
    }
    set x [expr {$row_x + $column * $bank_pitch}]
    set prefix "g_bank\[$bank\].u_bank.u_ram"

    place_macro -macro_name "$prefix.g_macro\[0\].u_macro" -location [list $x $y] -orientation $orient
    set x [expr {$x + $data_width + $macro_gap}]
    place_macro -macro_name "$prefix.g_check.u_macro" -location [list $x $y] -orientation $orient
    set x [expr {$x + $check_width + $macro_gap}]
    place_macro -macro_name "$prefix.g_macro\[1\].u_macro" -location [list $x $y] -orientation $orient
}
