set clk_period 2604
set io_max_delay [expr {0.30 * $clk_period}]
set io_min_delay 0

create_clock -name clk -period $clk_period [get_ports clk]

# PORT DELAYS
# Every port meets a flop of a neighboring unit on the same clock tree, so
# port delays are measured from the clock pin of one register here. That adds
# the insertion delay once clocks are propagated and changes nothing before.
set port_reference [lindex [all_registers -clock_pins] 0]
set_input_delay -max $io_max_delay -clock clk -reference_pin $port_reference [all_inputs -no_clocks]
set_input_delay -min $io_min_delay -clock clk -reference_pin $port_reference [all_inputs -no_clocks]
set_output_delay -max $io_max_delay -clock clk -reference_pin $port_reference [all_outputs]
set_output_delay -min $io_min_delay -clock clk -reference_pin $port_reference [all_outputs]

# RESET
# The reset tree is not buffered before placement, so synthesis times data pins
# only. The place and route run sets WPTR_TIME_RESET and then times rst_n like
# any other input, recovery and removal included, because in the gate every
# unit takes it from the release flop of the reset synchronizer.
set reset_ports [get_ports -quiet rst_n]
if {![info exists ::env(WPTR_TIME_RESET)]} {
  if {[llength $reset_ports] > 0} {
    set_false_path -from $reset_ports
  }
  set_false_path -to [all_registers -async_pins]
}
