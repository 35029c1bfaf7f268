# ============================================================================
# signoff.tcl : Routed sign-off figures and reset path reports
# ============================================================================

set report_dir  $::env(REPORTS_DIR)
set figures     $report_dir/signoff.rpt
set block       [ord::get_db_block]
set corners     $::env(CORNERS)

proc figure {name value} {
    upvar 1 channel channel
    puts $channel [format "%-24s %s" $name $value]
}

proc section {title} {
    upvar 1 channel channel
    puts $channel "==== $title"
}

# ---------------------------------------------------------------- pin groups
# The data and check-bit macros of a bank are counted by cell.
set macro_cells {RM_IHPSG13_1P_4096x16_c3_bm_bist RM_IHPSG13_1P_4096x8_c3_bm_bist}
set macros {}
set macro_count [dict create]
foreach cell $macro_cells {
    set found [get_cells -quiet -filter "ref_name == $cell" *]
    dict set macro_count $cell [llength $found]
    set macros [concat $macros $found]
}
if {[llength $macros] == 0} {
    error "signoff: no SRAM macro found"
}

# A macro input tied to a constant has no path to time, so it is listed
# apart. Every other address, data, mask and enable pin must be timed.
proc tie_driven {pin} {
    foreach net [get_nets -quiet -of_objects $pin] {
        foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
            set cell [get_cells -of_objects $driver]
            if {[string match sg13g2_tie* [get_property $cell ref_name]]} {
                return 1
            }
        }
    }
    return 0
}

set macro_inputs {}
set macro_timed  {}
set macro_tied   {}
foreach pin [get_pins -of_objects $macros] {
    set name [get_property $pin lib_pin_name]
    if {[regexp {^A_(ADDR|DIN|BM|WEN|MEN|REN)} $name]} {
        lappend macro_inputs $pin
        if {[tie_driven $pin]} {
            lappend macro_tied $pin
        } else {
            lappend macro_timed $pin
        }
    }
}
set macro_outputs [get_pins -of_objects $macros -filter "direction == output"]
set check_inputs  {}
foreach pin $macro_timed {
    if {[string match *.g_check.u_macro/A_DIN* [get_full_name $pin]]} {
        lappend check_inputs $pin
    }
}
set async_pins    [all_registers -async_pins]
set reset_port    [get_ports -quiet rst_ni]
set macro_all_ins [get_pins -of_objects $macros -filter "direction == input"]
if {[llength $reset_port] != 1} {
    error "signoff: port rst_ni not found"
}
set sync_clocks   [get_pins u_rst_sync.sync_q*/CLK]

# ---------------------------------------------------------------- bank paths
# Write grant from the fill registers, encoder inputs from the lanes outside
# the banks, and the decoder from the macro outputs to the output and fill
# registers. The reset synchronizer is left out of the lanes, because its
# paths through the flop clears have reports of their own.
set fill_clocks [get_pins *.u_bank.fill_*_q*/CLK]
set read_data   [concat [get_pins *.u_bank.rdata_q*/D] [get_pins *.u_bank.fill_*_q*/D]]
set lane_clocks {}
foreach pin [all_registers -clock_pins] {
    set name [get_full_name $pin]
    if {![string match *.u_bank.* $name] && ![string match u_rst_sync.* $name]} {
        lappend lane_clocks $pin
    }
}
if {[llength $check_inputs] == 0 || [llength $fill_clocks] == 0 || [llength $lane_clocks] == 0} {
    error "signoff: bank path pins not found"
}

if {![info exists ::sta_preset_clear_arcs_enabled] || !$::sta_preset_clear_arcs_enabled} {
    error "signoff: the clear arcs are not timed"
}
if {!$::sta_recovery_removal_checks_enabled} {
    error "signoff: recovery and removal are not checked"
}

set channel [open $figures w]

# ---------------------------------------------------------------- nets
# A signal net with two or more pins counts as routed when it has a wire.
set routed   0
set unrouted 0
foreach net [$block getNets] {
    if {[$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
        continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins < 2} {
        continue
    }
    if {[$net getWire] eq "NULL"} {
        incr unrouted
    } else {
        incr routed
    }
}
section "nets"
figure routed_nets   $routed
figure unrouted_nets $unrouted

# ---------------------------------------------------------------- area
set core       [$block getCoreArea]
set dbu        [$block getDbUnitsPerMicron]
set core_area  [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set used_area  0.0
set cells      0
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isFiller] || [$master getType] eq "CORE_SPACER"} {
        continue
    }
    incr cells
    set used_area [expr {$used_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
section "area"
figure core_area_um2  [format "%.1f" $core_area]
figure utilization    [format "%.4f" [expr {$used_area / $core_area}]]
figure cells          $cells

# ---------------------------------------------------------------- timing by corner
foreach corner $corners {
    section "timing $corner"
    figure setup_wns_ns [format "%.4f" [worst_slack -max -corner $corner]]
    figure setup_tns_ns [format "%.4f" [total_negative_slack -max -corner $corner]]
    figure hold_wns_ns  [format "%.4f" [worst_slack -min -corner $corner]]
    figure hold_tns_ns  [format "%.4f" [total_negative_slack -min -corner $corner]]

    report_checks -corner $corner -path_delay max -group_path_count 10 -endpoint_path_count 1 \
        -format end > $report_dir/signoff_setup_$corner.rpt
    report_checks -corner $corner -path_delay max -group_path_count 3 -endpoint_path_count 1 \
        -fields {slew cap fanout} >> $report_dir/signoff_setup_$corner.rpt
    report_checks -corner $corner -path_delay min -group_path_count 10 -endpoint_path_count 1 \
        -format end > $report_dir/signoff_hold_$corner.rpt
    report_checks -corner $corner -path_delay min -group_path_count 3 -endpoint_path_count 1 \
        >> $report_dir/signoff_hold_$corner.rpt
}

# ---------------------------------------------------------------- macro pins
# Every address, data, mask and enable pin that is not tied is listed, so a
# pin left untimed shows as a missing line.
foreach corner $corners {
    report_checks -corner $corner -path_delay min -to $macro_timed \
        -group_path_count 100000 -endpoint_path_count 1 -format end \
        > $report_dir/signoff_macro_hold_$corner.rpt
    report_checks -corner $corner -path_delay max -to $macro_timed \
        -group_path_count 100000 -endpoint_path_count 1 -format end \
        > $report_dir/signoff_macro_setup_$corner.rpt
}
set tied_channel [open $report_dir/signoff_macro_tied.rpt w]
foreach pin $macro_tied {
    puts $tied_channel [get_full_name $pin]
}
close $tied_channel

section "macro pins"
figure macros           [llength $macros]
dict for {cell count} $macro_count {
    figure $cell $count
}
figure macro_input_pins [llength $macro_inputs]
figure macro_timed_pins [llength $macro_timed]
figure macro_tied_pins  [llength $macro_tied]

# ---------------------------------------------------------------- bank path reports
foreach corner $corners {
    report_checks -corner $corner -path_delay max -from $fill_clocks -to $check_inputs \
        > $report_dir/signoff_write_grant_$corner.rpt
    report_checks -corner $corner -path_delay max -from $lane_clocks -to $check_inputs \
        > $report_dir/signoff_encode_$corner.rpt
    report_checks -corner $corner -path_delay max -from [all_inputs] -to $check_inputs \
        > $report_dir/signoff_encode_inputs_$corner.rpt
    report_checks -corner $corner -path_delay max -through $macro_outputs -to $read_data \
        > $report_dir/signoff_decode_$corner.rpt
}

# ---------------------------------------------------------------- reset tree
foreach corner $corners {
    report_checks -corner $corner -path_delay max -to $async_pins \
        -group_path_count 5 -endpoint_path_count 1 > $report_dir/signoff_recovery_$corner.rpt
    report_checks -corner $corner -path_delay min -to $async_pins \
        -group_path_count 5 -endpoint_path_count 1 > $report_dir/signoff_removal_$corner.rpt
}
# rst_ni may fall anywhere in a cycle, so it must reach no macro input at all.
foreach corner $corners {
    report_checks -corner $corner -path_delay min_max -from $reset_port -to $macro_all_ins \
        -group_path_count 100000 -endpoint_path_count 1 -format end \
        > $report_dir/signoff_raw_reset_macro_$corner.rpt
}
foreach corner $corners {
    report_checks -corner $corner -path_delay max -from $sync_clocks -through $async_pins \
        -to $macro_timed > $report_dir/signoff_reset_macro_max_$corner.rpt
    report_checks -corner $corner -path_delay min -from $sync_clocks -through $async_pins \
        -to $macro_timed > $report_dir/signoff_reset_macro_min_$corner.rpt
}

close $channel

# ---------------------------------------------------------------- netlist for LVS
write_cdl -masters $::env(CDL_FILE) $::env(RESULTS_DIR)/6_final.cdl
