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
set split_fraction 0.3
set split_earliest_fraction 0.1
set split_late_fraction 0.64
set reset_max [expr {0.1 * $clk_period}]

# Port delays are counted from the clock arrival at one register of this block, because every
# flop that drives an input or takes an output sits on the same clock tree. Against the bare clock
# edge a propagated tree turned every input path into a hold violation of about the insertion
# delay, which the joined design never sees. Referred to the tree, a boundary output must not
# change before the clock reaches the register, and an input is timed from that arrival, so setup
# and hold across a boundary are split as they will be once the partitions join. OpenSTA keeps one
# reference pin per port, so it applies to the maximum delays as well. Before the clock tree is
# built the reference latency is zero.
set clock_leaf [lindex [all_registers -clock_pins] 0]
if {$clock_leaf eq ""} {
  error "no register clock pin to refer the port delays to"
}

set_input_delay -clock clk -max $input_max -reference_pin $clock_leaf [all_inputs -no_clocks]
set_input_delay -clock clk -min $input_min -reference_pin $clock_leaf [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_max -reference_pin $clock_leaf [all_outputs]
set_output_delay -clock clk -min $output_min -reference_pin $clock_leaf [all_outputs]

# The reset comes from the flop of a reset synchronizer beside the block, so it arrives early. It
# also forces the PHY, accept and energy outputs low and the gate into its reset phase without a
# flop, so it reaches every partition boundary.
set_input_delay -clock clk -max $reset_max -reference_pin $clock_leaf [get_ports rst_n]

# PARTITION PORTS
# make pnr lays the block out in partitions. A port named through an interface (cfg_if.cfg and
# the like) joins two partitions. The sending side must deliver by a split point and the
# receiving side has the rest of the period, so a path across the boundary still fits in one
# cycle once the partitions join. Unit outputs are registered and split early. The emergency
# level splits earliest, because it enters the gate decision directly and leaves tq_thermal
# straight from its qualifier flop. The issue bus and the refresh guard's
# outputs are decided in the cycle they are used, and the statistics bus carries the APB
# address, so they split late. A boundary input may change as soon as the clock reaches the
# reference register, and a boundary output no earlier than that.
set split_late {issue_out issue_if ref_out ref_if stats_bus}
set split_earliest {therm_if.emergency}
foreach port [get_ports -quiet *.*] {
  set group [lindex [split [get_full_name $port] .] 0]
  if {$group in $split_late} {
    set split [expr {$split_late_fraction * $clk_period}]
  } elseif {[get_full_name $port] in $split_earliest} {
    set split [expr {$split_earliest_fraction * $clk_period}]
  } else {
    set split [expr {$split_fraction * $clk_period}]
  }
  if {[get_property $port direction] eq "input"} {
    set_input_delay -clock clk -max $split -reference_pin $clock_leaf $port
    set_input_delay -clock clk -min 0 -reference_pin $clock_leaf $port
  } else {
    set_output_delay -clock clk -max [expr {$clk_period - $split}] -reference_pin $clock_leaf $port
    set_output_delay -clock clk -min 0 -reference_pin $clock_leaf $port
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
