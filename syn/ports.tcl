source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# PORT SLACK
# One line per port bit: direction, name, worst setup slack through the bit,
# and for an output later than a flop and an inverter, the cells after the
# start of its worst path and that start. Two units can be chained on these
# figures, because a path from one unit's output to another unit's input has
# the slack of both ports less the two port delays taken from the period.
set period [get_property [get_clocks clk] period]
set port_delay [expr {0.30 * $period}]
set registered_arrival 100.0

set ports [open $::env(REPORTS_DIR)/synth_ports.txt w]
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name eq "clk" || $name eq "rst_n"} {
    continue
  }
  set direction [get_property $port direction]

  # A bit without a path reads as the port delay below zero, or unbounded
  set slack [get_property $port slack_max]
  if {abs($slack + $port_delay) < 0.05 || abs($slack) > 1e20} {
    puts $ports [join [list $direction $name none 0 -] "\t"]
    continue
  }

  set levels 0
  set start -
  if {$direction eq "output" && $period - $port_delay - $slack > $registered_arrival} {
    set ends [find_timing_paths -to $port -path_delay max -group_path_count 1 \
      -endpoint_path_count 1]
    foreach end $ends {
      if {[get_property $end slack] <= $slack + 0.1} {
        set levels [expr {([llength [get_property $end points]] - 2) / 2}]
        set start [get_full_name [get_property $end startpoint]]
      }
    }
  }
  puts $ports [join [list $direction $name [format %.1f $slack] $levels $start] "\t"]
}
close $ports
