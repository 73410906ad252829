source $::env(SCRIPTS_DIR)/load.tcl

set stage 1_synth
if {[info exists ::env(WPTR_TIMING_STAGE)]} {
  set stage $::env(WPTR_TIMING_STAGE)
}
load_design $stage.odb $stage.sdc

# PARASITICS
# Synthesis has no wires yet, so its figures carry pin loads only.
if {$stage ne "1_synth"} {
  set_propagated_clock [all_clocks]
  if {[file exists $::env(RESULTS_DIR)/$stage.spef]} {
    read_spef $::env(RESULTS_DIR)/$stage.spef
  } else {
    estimate_parasitics -placement
  }
}

# PATH GROUPS
# Port paths depend on the assumed port budget, so they are kept apart from
# the paths inside the block, which stay in group clk.
group_path -name through -from [all_inputs -no_clocks] -to [all_outputs]
group_path -name input -from [all_inputs -no_clocks]
group_path -name output -to [all_outputs]

set prefix [lindex [split $stage _] 1]
set reports $::env(REPORTS_DIR)
set fields {slew capacitance fanout input_pin}

# PATH REPORTS
foreach corner $::env(CORNERS) {
  report_checks -scenes $corner -path_delay max -group_path_count 5 \
    -fields $fields -digits 1 > $reports/${prefix}_setup_$corner.rpt
  report_checks -scenes $corner -path_delay min -group_path_count 5 \
    -fields $fields -digits 1 > $reports/${prefix}_hold_$corner.rpt
}
report_checks -unconstrained -group_path_count 5 -digits 1 > $reports/${prefix}_unconstrained.rpt
check_setup -verbose > $reports/${prefix}_check_setup.rpt

# SUMMARY
# Taps, fillers and other physical cells are left out of the count.
set physical_masters [find_physical_only_masters]
set logic_cells 0
foreach instance [[ord::get_db_block] getInsts] {
  if {[lsearch -exact $physical_masters [[$instance getMaster] getName]] < 0} {
    incr logic_cells
  }
}

set summary [open $reports/${prefix}_summary.txt w]
puts $summary "cells $logic_cells"
foreach corner $::env(CORNERS) {
  puts $summary [format "setup_slack_%s %.1f" $corner [sta::worst_slack -scene $corner -max]]
  puts $summary [format "hold_slack_%s %.1f" $corner [sta::worst_slack -scene $corner -min]]
  puts $summary [format "setup_tns_%s %.1f" $corner [sta::total_negative_slack -scene $corner -max]]
  puts $summary [format "hold_tns_%s %.1f" $corner [sta::total_negative_slack -scene $corner -min]]
}

# Recovery at WC and removal at BC, once resets are timed
set reset_pins [all_registers -async_pins]
if {[info exists ::env(WPTR_TIME_RESET)] && [llength $reset_pins] > 0} {
  foreach {check corner delay} {recovery WC max removal BC min} {
    set paths [find_timing_paths -to $reset_pins -scenes $corner -path_delay $delay]
    if {[llength $paths] != 1} {
      error "no $check path at $corner"
    }
    puts $summary [format "%s_slack_%s %.1f" $check $corner [get_property [lindex $paths 0] slack]]
  }
}

# Signal nets with two or more pins and no wire in the database
if {$stage eq "6_final"} {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] ne "SIGNAL"} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $summary "unrouted_nets $unrouted"
}
close $summary
