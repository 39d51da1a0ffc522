# Synthesis of a Cuyuni-WS block on ASAP7, run by gatesyn from tools/synth.mk

# Settings from the make include
proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 2
  }
  return $::env($name)
}

set top       [setting SYNTH_TOP]
set file_list [setting SYNTH_FILE_LIST]
set defines   [setting SYNTH_DEFINES]
set libraries [setting SYNTH_LIBS]
set dont_use  [setting SYNTH_DONT_USE]
set sdc_file  [setting SYNTH_SDC]
set reset     [setting SYNTH_RESET]
set threads   [setting SYNTH_THREADS]
set effort    [setting SYNTH_EFFORT]
set out       [setting SYNTH_OUT]
set path_count [setting SYNTH_PATH_COUNT]
set block     [setting SYNTH_REPORT_BLOCK]
if {$block ni {top lsu mma}} {
  puts stderr "synth.tcl: unknown block '$block' (top, lsu or mma)"
  exit 2
}

# Top parameters, such as DIVERGENCE=1 for the barrier build
set parameters {}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  set parameters $::env(SYNTH_PARAMETERS)
}

# Sources, one a line in the file list
set sources {}
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $handle

# Libraries, the macros last
foreach library $libraries {
  read_liberty $library
}
set_dont_use $dont_use
set_thread_count $threads

# Design
set rtl_options [list -top $top]
foreach define $defines {
  lappend rtl_options -define $define
}
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}
read_rtl {*}$rtl_options {*}$sources
set_reset_inputs $reset
set_design_rules -no_loops -same_polarity
read_sdc $sdc_file

# The netlist is built for a shorter period than the constraints give, so
# that the margin is spent on faster logic and not traded for area. Every
# report still times against the constraints.
set build_options {}
if {[info exists ::env(SYNTH_BUILD_PERIOD)] && $::env(SYNTH_BUILD_PERIOD) ne ""} {
  lappend build_options -period $::env(SYNTH_BUILD_PERIOD)
}

# Inner stages for the equivalence check, when a folder is given
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  lappend build_options -stages $::env(SYNTH_STAGES)
}
synthesize -effort $effort {*}$build_options
write_netlist $out/$top.v

# Figures
report_results > $out/results.txt
report_wns -digits 1 > $out/wns.txt
report_tns -digits 1 > $out/tns.txt
report_cell_usage > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.txt

set flops [llength [all_registers -cells -edge_triggered]]
set latches [llength [all_registers -cells -level_sensitive]]
set macros 0
foreach cell [get_cells *] {
  if {[get_property $cell is_macro]} {
    incr macros
  }
}
set handle [open $out/registers.txt w]
puts $handle "flops $flops"
puts $handle "latches $latches"
puts $handle "macros $macros"
close $handle

# Worst paths, whole and one line each
report_checks -path_count $path_count -digits 1 > $out/paths.txt
report_checks -path_count 1000 -slack_max 0 -format end -digits 1 > $out/failing_ends.txt
if {[info exists ::env(SYNTH_SETUP_MARGIN)] && $::env(SYNTH_SETUP_MARGIN) ne ""} {
  report_checks -path_count 5000 -slack_max $::env(SYNTH_SETUP_MARGIN) -format end -digits 1 > $out/margin_ends.txt
}

set registers [all_registers -cells]
if {[info exists ::env(SYNTH_SETUP_MARGIN)] && $::env(SYNTH_SETUP_MARGIN) ni {"" 0}} {
  report_checks -path_count 5000 -slack_max $::env(SYNTH_SETUP_MARGIN) -format end -digits 1 > $out/margin_ends.txt
}

switch $block {
  top {
    # Issue pick, into and out of the scheduler's registers
    set scheduler [get_cells u_scheduler.*]
    report_checks -from $scheduler -path_count 5 -digits 1 > $out/path_issue_pick.txt
    report_checks -from $registers -to $scheduler -path_count 5 -digits 1 > $out/path_issue_pick_in.txt

    # Operand read, from the bank macros on, and from the collectors into
    # the port registers
    set banks {}
    foreach cell [get_cells g_bank*] {
      if {[get_property $cell is_macro]} {
        lappend banks $cell
      }
    }
    set collectors [get_cells u_collector.*]
    set port_registers [get_cells u_dispatch.*]
    report_checks -to $banks -path_count 5 -digits 1 > $out/path_bank_request.txt
    report_checks -from $banks -path_count 5 -digits 1 > $out/path_operand_read.txt
    report_checks -from $collectors -to $port_registers -path_count 5 -digits 1 > $out/path_operand_dispatch.txt
  }
  lsu {
    # A3: tag compare and MSHR match, from the A2/A3 skid buffer into the
    # L1's state and the memory request queue
    set l1 [get_cells u_l1.*]
    set memq [get_cells u_memq.*]
    report_checks -to $l1 -path_count 5 -digits 1 > $out/path_a3_l1.txt
    report_checks -from $registers -to $memq -path_count 5 -digits 1 > $out/path_a3_memq.txt

    # A5: line to lane select, from the data macros and the fill data into
    # the PMT
    set l1_macros {}
    foreach cell $l1 {
      if {[get_property $cell is_macro]} {
        lappend l1_macros $cell
      }
    }
    set pmt [get_cells u_pmt.*]
    report_checks -from $l1_macros -path_count 5 -digits 1 > $out/path_a5_array.txt
    report_checks -from $l1 -to $pmt -path_count 5 -digits 1 > $out/path_a5_line.txt
  }
  mma {
    # M1: gather and products, from the skid buffer head into the
    # dot-product lanes
    set accept [get_cells u_accept.*]
    set dots [get_cells g_dot*]
    report_checks -from $accept -to $dots -path_count 5 -digits 1 > $out/path_m1_products.txt

    # M2 and M3: the add of C within a lane, and the clamp into the join
    # register
    set result [get_cells u_result.*]
    report_checks -from $dots -to $dots -path_count 5 -digits 1 > $out/path_m2_sum.txt
    report_checks -from $dots -to $result -path_count 5 -digits 1 > $out/path_m3_clamp.txt
  }
}

# From the ports
report_checks -from [all_inputs] -path_count 5 -digits 1 > $out/path_inputs.txt

# Worst path into each unit, by the first level of the register names
set units [dict create]
foreach cell $registers {
  set unit [lindex [split [get_full_name $cell] .] 0]
  dict lappend units $unit $cell
}
set handle [open $out/path_units.txt w]
close $handle
foreach unit [lsort [dict keys $units]] {
  report_checks -to [dict get $units $unit] -path_count 1 -digits 1 >> $out/path_units.txt
}
