# CLOCK
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

# PORT DELAYS
# Every input but the clock, the reset included, and every output gets its own minimum and
# maximum delay, so setup and hold are both checked at the ports.
set input_max [expr {0.35 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.35 * $clk_period}]
set output_min 0

set_input_delay -clock clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $input_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# PARTITION PORTS
# make pnr lays the block out in partitions. A port named through an interface (cfg_if.cfg and
# the like) joins two partitions, and each side gets half the period, so a path across the
# boundary still fits in one cycle. The receiving side is held against data that changes at the
# clock edge, which covers any sender.
set boundary_max [expr {0.5 * $clk_period}]
foreach port [get_ports -quiet *.*] {
  if {[get_property $port direction] eq "input"} {
    set_input_delay -clock clk -max $boundary_max $port
    set_input_delay -clock clk -min 0 $port
  } else {
    set_output_delay -clock clk -max $boundary_max $port
    set_output_delay -clock clk -min 0 $port
  }
}

# EXCEPTIONS
# The emergency input is asynchronous and enters through the two-flop synchronizer wrapper, so
# no path from it is timed. It is emergency_in on the thermal partition.
set emergency [get_ports -quiet {emergency_i emergency_in}]
if {[llength $emergency] > 0} {
  set_false_path -from $emergency
}

# Before placement the reset net is one unbuffered net to every flop, so its delay means
# nothing yet. The synthesis timing run sets tq_prelayout to leave it out; the layout flow
# buffers it and times it like any data input.
if {[info exists tq_prelayout]} {
  set_false_path -from [get_ports rst_n]
}
