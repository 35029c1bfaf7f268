# ============================================================================
# synth.tcl : Slow-corner synthesis and timing sign-off
# ============================================================================
#
# Usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR

lassign $argv top file_list sdc_file out_dir
file mkdir $out_dir

# ---------------------------------------------------------------- libraries
set pdk_ref   $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set srams     {RM_IHPSG13_1P_4096x16_c3_bm_bist RM_IHPSG13_1P_4096x8_c3_bm_bist}

# Standard cells first, because the first Liberty file sets the units.
read_liberty $pdk_ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach sram $srams {
    read_liberty $pdk_ref/sg13g2_sram/lib/${sram}_slow_1p08V_125C.lib
}

read_lef -tech    $pdk_ref/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef -library $pdk_ref/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach sram $srams {
    read_lef -library $pdk_ref/sg13g2_sram/lef/${sram}.lef
}

# ---------------------------------------------------------------- sources
set sources {}
set include_dirs {}
set list_handle [open $file_list r]
foreach line [split [read $list_handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
        continue
    }
    if {[regexp {^\+incdir\+(.*)$} $line -> dir]} {
        lappend include_dirs [string trimright $dir +]
    } else {
        lappend sources $line
    }
}
close $list_handle

set rtl_options [list -top $top]
foreach dir $include_dirs {
    lappend rtl_options -include $dir
}
read_rtl {*}$rtl_options {*}$sources

# ---------------------------------------------------------------- build
# Registers keep their polarity so the netlist can be proved equal to the RTL.
# The period is left free and traded against area at 1% of period for 3% of
# area, the trade the speed goal makes, so that every late path gets area
# instead of stopping at the clock, which leaves margin for the wires and
# clock tree of the layout. The speed goal itself stopped at the clock once
# the design grew past the size at which gatesyn builds repeated modules
# without further builds (FLOW-043).
set_design_rules -same_polarity
set_thread_count 2
link_design $top
read_sdc $sdc_file
synthesize -tradeoff 3 -stages $out_dir/stages

write_netlist $out_dir/$top.v

# ---------------------------------------------------------------- reports
# Sign-off is the path report at the period of the constraints (-as_given),
# with ideal clocks and fan-out wires. The layout estimate of the closing note
# is kept in estimate.rpt as a second opinion.
set rpt          $out_dir/timing.rpt
set macro_outs   [get_pins -hierarchical *.u_macro/A_DOUT*]
set macro_ins    [get_pins -hierarchical *.u_macro/A_*]
set reg_clocks   [all_registers -clock_pins]
set reg_data     [all_registers -data_pins]
set bank_out_d   [get_pins -hierarchical *.u_bank.rdata_q*/D]
set bank_out_clk [get_pins -hierarchical *.u_bank.rdata_q*/CLK]
set csr_inputs   [get_ports {h0_csr_req_* h1_csr_req_*}]
set mpu_clocks   [get_pins -hierarchical *.u_mpu.*/CLK]
set mpu_data     [get_pins -hierarchical *.u_mpu.*/D]
set bk_clocks    [get_pins -hierarchical *.u_agu.bk_*/CLK]
set ldq_data     [get_pins -hierarchical *.u_ldq.*/D]
set check_ins    [get_pins -hierarchical *.g_check.u_macro/A_DIN*]
set fill_clocks  [get_pins -hierarchical *.u_bank.fill_*_q*/CLK]
set fill_data    [get_pins -hierarchical *.u_bank.fill_*_q*/D]

# Lane registers are those outside the banks and the reset synchronizer: the
# crossbar, the store buffers and the AXI write lane.
set lane_clocks {}
foreach pin $reg_clocks {
    set name [get_full_name $pin]
    if {![string match *.u_bank.* $name] && ![string match u_rst_sync.* $name]} {
        lappend lane_clocks $pin
    }
}

proc stage_report {path title args} {
    set channel [open $path a]
    puts $channel "\n==== $title"
    close $channel
    report_checks -as_given {*}$args >> $path
}

report_estimate -path_count 4                                      > $out_dir/estimate.rpt
report_worst_slack -max -as_given                                  > $rpt
report_tns -max -as_given                                         >> $rpt
stage_report $rpt "C0 write grant, fill to encoder" -from $fill_clocks -to $check_ins
stage_report $rpt "C0 lanes to encoder"             -from $lane_clocks -to $check_ins
stage_report $rpt "C0 inputs to encoder"            -from [all_inputs] -to $check_ins
stage_report $rpt "C1 macro to macro"               -through $macro_outs -to $macro_ins
stage_report $rpt "C0 inputs to macro"              -from [all_inputs] -to $macro_ins
stage_report $rpt "C0 registers to macro"           -from $reg_clocks -to $macro_ins
stage_report $rpt "C1 macro to output register"     -through $macro_outs -to $bank_out_d
stage_report $rpt "C1 macro to fill registers"      -through $macro_outs -to $fill_data
stage_report $rpt "C1 macro to other registers"     -through $macro_outs -to $reg_data
stage_report $rpt "C1 BK stage to load queue"       -from $bk_clocks -to $ldq_data
stage_report $rpt "C1 BK stage to registers"        -from $bk_clocks -to $reg_data
stage_report $rpt "C2 output register to outputs"   -from $bank_out_clk -to [all_outputs]
stage_report $rpt "C2 registers to outputs"         -from $reg_clocks -to [all_outputs]
stage_report $rpt "CSR inputs to registers"         -from $csr_inputs -to $reg_data
stage_report $rpt "CSR PMP registers to registers"  -from $mpu_clocks -to $reg_data
stage_report $rpt "CSR registers to PMP registers"  -from $reg_clocks -to $mpu_data
stage_report $rpt "registers to registers"          -from $reg_clocks -to $reg_data
stage_report $rpt "inputs to registers"             -from [all_inputs] -to $reg_data
stage_report $rpt "inputs to outputs"               -from [all_inputs] -to [all_outputs]
stage_report $rpt "worst endpoints"                 -path_count 400 -format end
report_cell_usage                                                  > $out_dir/area.rpt
report_design_area                                                >> $out_dir/area.rpt

# ---------------------------------------------------------------- raw reset to SRAM
# rst_ni can fall anywhere in a cycle, so any path from it to a macro input
# can move that input inside its setup window. Every such timing path and
# every macro input in the fan-out of rst_ni are listed, and synth.mk fails
# the run on any of them.
set reset_port [get_ports -quiet rst_ni]
set sram_cells {}
foreach sram $srams {
    set sram_cells [concat $sram_cells [get_cells -quiet -hierarchical -filter "ref_name == $sram" *]]
}
set sram_inputs {}
if {[llength $sram_cells] > 0} {
    set sram_inputs [get_pins -quiet -of_objects $sram_cells -filter "direction == input"]
}
if {[llength $reset_port] != 1} {
    error "synth: port rst_ni not found"
}
if {[llength $sram_inputs] == 0} {
    error "synth: no SRAM macro input pin found"
}

set sram_names [dict create]
foreach pin $sram_inputs {
    dict set sram_names [get_full_name $pin] 1
}
set reset_rpt $out_dir/reset_sram.rpt
set channel [open $reset_rpt w]
puts $channel [format "%-16s %s" "reset port" [get_full_name $reset_port]]
puts $channel [format "%-16s %d" "SRAM macros" [llength $sram_cells]]
puts $channel [format "%-16s %d" "SRAM input pins" [llength $sram_inputs]]
puts $channel "==== fan-out"
foreach pin [get_fanout -from $reset_port -endpoints_only] {
    if {[dict exists $sram_names [get_full_name $pin]]} {
        puts $channel "pin [get_full_name $pin]"
    }
}
puts $channel "==== timing paths"
close $channel
report_checks -from $reset_port -to $sram_inputs -path_count 100000 -format end -as_given >> $reset_rpt

# ---------------------------------------------------------------- sign-off
set worst [worst_slack -max -as_given]
set channel [open $out_dir/signoff.txt w]
puts $channel [format "signoff worst slack %.4f ns" $worst]
close $channel
if {$worst < 0.0} {
    puts stderr [format "synth: path report misses the clock by %.4f ns" [expr {-$worst}]]
    exit 1
}
