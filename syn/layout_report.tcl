# Sign-off figures of the routed block, by corner, from the flow's results

source $::env(SCRIPTS_DIR)/load.tcl

# The last step that the flow finished, so a run that stopped early still
# reports where it stands
set design ""
foreach step {6_final 5_route 4_cts 3_place 2_floorplan} {
  if {[file exists $::env(RESULTS_DIR)/$step.odb] && [file exists $::env(RESULTS_DIR)/$step.sdc]} {
    set design $step
    break
  }
}
if {$design eq ""} {
  error "no finished step in $::env(RESULTS_DIR)"
}
set out_dir $::env(REPORTS_DIR)/signoff
file delete -force $out_dir
file mkdir $out_dir

# The constraints under test, not the copy that the flow wrote beside its
# results. load_design reads the SDC from the results folder, so the file is
# named relative to it.
set sdc [file normalize $::env(SDC_FILE)]
if {![file readable $sdc]} {
  error "constraints $sdc cannot be read"
}
set results [file normalize $::env(RESULTS_DIR)]
set sdc_from_results [string repeat ../ [expr {[llength [file split $results]] - 1}]][string range $sdc 1 end]

load_design $design.odb $sdc_from_results
set_propagated_clock [all_clocks]

# Extracted wires of the final step, else the global route's estimate
set spef $::env(RESULTS_DIR)/$design.spef
if {[file exists $spef]} {
  read_spef $spef
  set parasitics "extracted ($design.spef)"
} else {
  estimate_parasitics -placement
  set parasitics "estimated from placement ($design.odb)"
}

proc write_figure {handle name value} {
  puts $handle [format "%-24s %s" $name $value]
}

# Nets and cells
# Power nets are drawn by the grid, so only signal and clock nets count.
set block [ord::get_db_block]
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}

set instances 0
set macros 0
set physical 0
set hold_buffers 0
foreach inst [$block getInsts] {
  incr instances
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    incr hold_buffers
  }
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP CORE_ANTENNACELL}
            || [string match DECAP* [$master getName]]
            || [string match FILLER* [$master getName]]
            || [string match TAPCELL* [$master getName]]} {
    incr physical
  }
}

set handle [open $out_dir/design.txt w]
write_figure $handle step $design
write_figure $handle constraints $sdc
write_figure $handle time_unit [sta::unit_scaled_suffix time]
write_figure $handle clocks [llength [all_clocks]]
write_figure $handle parasitics "\"$parasitics\""
write_figure $handle nets $signal_nets
write_figure $handle routed_nets $routed_nets
write_figure $handle routed [expr {[design_is_routed] ? 1 : 0}]
write_figure $handle instances $instances
write_figure $handle macros $macros
write_figure $handle physical_cells $physical
write_figure $handle logic_cells [expr {$instances - $macros - $physical}]
write_figure $handle hold_buffers $hold_buffers
close $handle

# Timing by corner
# Each corner gets its worst setup and hold path in full, and one line for
# every failing end, so the slacks and their sums come from the same lists.
foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    report_checks -corner $corner -path_delay $delay -group_path_count 1 \
      -fields {slew cap fanout} -format full_clock_expanded -digits 1 \
      > $out_dir/${corner}_${side}_worst.txt
    report_checks -corner $corner -path_delay $delay -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max 0 -format end -digits 1 \
      > $out_dir/${corner}_${side}_failing.txt
    report_checks -corner $corner -path_delay $delay -group_path_count 20 \
      -endpoint_path_count 1 -slack_max 0 -digits 1 \
      > $out_dir/${corner}_${side}_failing_paths.txt
  }
}

# Clock insertion delay by corner, earliest and latest at the register pins
foreach corner $::env(CORNERS) {
  report_clock_latency -corner $corner -digits 1 > $out_dir/${corner}_clock_latency.txt
}

report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $out_dir/limits.txt

# Clocks, one a line: name, period and source pins
set handle [open $out_dir/clocks.txt w]
foreach clock [all_clocks] {
  set sources [lmap pin [get_property $clock sources] {get_full_name $pin}]
  puts $handle "[get_name $clock] [format %.1f [get_property $clock period]] [join $sources]"
}
close $handle

# Ports that lack a minimum or maximum delay, and ends that nothing times
# check_setup skips clock ports and ports held constant, so the ports that
# the constraints hold constant are listed as well.
check_setup -verbose -no_input_delay > $out_dir/inputs_without_delay.txt
check_setup -verbose -no_output_delay > $out_dir/outputs_without_delay.txt
check_setup -verbose -unconstrained_endpoints > $out_dir/unconstrained_endpoints.txt
set handle [open $out_dir/constant_ports.txt w]
foreach port [concat [all_inputs] [all_outputs]] {
  set pin [sta::get_port_pin $port]
  if {[sta::pin_case_logic_value $pin] in {0 1}} {
    puts $handle [get_full_name $port]
  }
}
close $handle
