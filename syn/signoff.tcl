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
set macros [get_cells -filter "ref_name == RM_IHPSG13_1P_4096x16_c3_bm_bist"]
if {[llength $macros] == 0} {
    error "signoff: no SRAM macro found"
}
set macro_inputs {}
foreach pin [get_pins -of_objects $macros] {
    set name [get_property $pin lib_pin_name]
    if {[regexp {^A_(ADDR|DIN|BM|WEN|MEN|REN)} $name]} {
        lappend macro_inputs $pin
    }
}
set macro_outputs [get_pins -of_objects $macros -filter "direction == output"]
set async_pins    [all_registers -async_pins]
set sync_clocks   [get_pins u_rst_sync.sync_q*/CLK]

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
# Every address, data, mask and enable pin of every macro is listed, so a pin
# left untimed shows as a missing line.
foreach corner $corners {
    report_checks -corner $corner -path_delay min -to $macro_inputs \
        -group_path_count 100000 -endpoint_path_count 1 -format end \
        > $report_dir/signoff_macro_hold_$corner.rpt
    report_checks -corner $corner -path_delay max -to $macro_inputs \
        -group_path_count 100000 -endpoint_path_count 1 -format end \
        > $report_dir/signoff_macro_setup_$corner.rpt
}
section "macro pins"
figure macros           [llength $macros]
figure macro_input_pins [llength $macro_inputs]
report_checks -corner slow -path_delay max -through $macro_outputs -to $macro_inputs \
    > $report_dir/signoff_amo_slow.rpt

# ---------------------------------------------------------------- reset tree
foreach corner $corners {
    report_checks -corner $corner -path_delay max -to $async_pins \
        -group_path_count 5 -endpoint_path_count 1 > $report_dir/signoff_recovery_$corner.rpt
    report_checks -corner $corner -path_delay min -to $async_pins \
        -group_path_count 5 -endpoint_path_count 1 > $report_dir/signoff_removal_$corner.rpt
}
foreach corner $corners {
    report_checks -corner $corner -path_delay max -from $sync_clocks -through $async_pins \
        -to $macro_inputs > $report_dir/signoff_reset_macro_max_$corner.rpt
    report_checks -corner $corner -path_delay min -from $sync_clocks -through $async_pins \
        -to $macro_inputs > $report_dir/signoff_reset_macro_min_$corner.rpt
}

close $channel

# ---------------------------------------------------------------- netlist for LVS
write_cdl -masters $::env(CDL_FILE) $::env(RESULTS_DIR)/6_final.cdl
