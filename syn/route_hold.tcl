# ============================================================================
# route_hold.tcl : Hold repair on the detailed routes
# ============================================================================

# The global-route estimate is some 0.1 ns kinder to the AXI write data inputs
# than the extracted wires at the fast corner, so a repair before detailed
# routing left them under the margin. Hold is repaired once more here, and the
# nets that the repair changed are routed again.
set spef $::env(RESULTS_DIR)/5_2_route_hold.spef

set_propagated_clock [all_clocks]
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $spef
read_spef $spef

# ---------------------------------------------------------------- pins of every net
proc net_pins {block} {
    set pins [dict create]
    foreach net [$block getNets] {
        set names {}
        foreach iterm [$net getITerms] {
            lappend names [[$iterm getInst] getName]/[[$iterm getMTerm] getName]
        }
        dict set pins [$net getName] [lsort $names]
    }
    return $pins
}

set block  [ord::get_db_block]
set before [net_pins $block]

# ---------------------------------------------------------------- repair
global_route -start_incremental
repair_timing -hold -hold_margin $::env(ROUTE_HOLD_MARGIN) -verbose
detailed_placement
global_route -end_incremental

# ---------------------------------------------------------------- route changed nets
set changed 0
dict for {name pins} [net_pins $block] {
    if {![dict exists $before $name] || [dict get $before $name] ne $pins} {
        set wire [[$block findNet $name] getWire]
        if {$wire ne "NULL"} {
            odb::dbWire_destroy $wire
        }
        incr changed
    }
}
puts "route_hold: $changed nets changed by the hold repair"
detailed_route {*}$::all_args
