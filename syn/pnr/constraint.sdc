# Constraints of a unit laid out as its own top. Times in ps, loads in fF.

# CLOCKS
set core_period   2777
set sample_period 61095

create_clock -name core_clk -period $core_period [get_ports i_clk]

# Port delays are given on a virtual copy of each clock. The router gives it the
# latency of the unit's own clock tree, because the neighbouring units sit on a
# tree of the same depth. Against the ideal edge, every input would miss hold by
# the insertion delay and get a chain of hold buffers.
create_clock -name core_io -period $core_period
set_clock_uncertainty -setup 60 [get_clocks {core_clk core_io}]
set_clock_uncertainty -hold 20 [get_clocks {core_clk core_io}]

# PORT GROUPS
# Only the front-end port has a sample-clock side. Its sample inputs are timed
# on that clock, and every other input of every unit on the core clock.
if {[llength [get_ports -quiet i_fe_clk]] > 0} {
  create_clock -name fe_clk -period $sample_period [get_ports i_fe_clk]
  create_clock -name fe_io -period $sample_period
  set_clock_uncertainty -setup 200 [get_clocks {fe_clk fe_io}]
  set_clock_uncertainty -hold 20 [get_clocks {fe_clk fe_io}]

  set sample_inputs [get_ports {i_fe_rst_n i_valid i_i* i_q*}]
  set core_inputs [get_ports {i_rst_n i_enable i_format i_pop i_frame_last i_time* i_cfg*}]
} else {
  set sample_inputs {}
  set core_inputs [all_inputs -no_clocks]
}
set core_outputs [all_outputs]
set_clock_transition 30 [get_clocks core_clk]
if {[llength [get_clocks -quiet fe_clk]] > 0} {
  set_clock_transition 30 [get_clocks fe_clk]
}

# CLOCK DOMAIN CROSSINGS
# The front-end port crosses into the core through its gray-coded FIFO and
# two-flop synchronizers. Every path between the clocks is held to one core
# period from its launch, clock latency aside, and hold is not timed between
# them. Each gray pointer bit thus reaches the first flop of its synchronizer
# within one core period, so the bits of a pointer that moves on consecutive
# core cycles are never seen out of order. The read side takes an entry no
# sooner than two core periods after the launch of the write pointer that
# covers it (two synchronizer flops, then the register behind the pop), so the
# storage read, held to one period, settles a period ahead of it.
if {[llength [get_clocks -quiet fe_clk]] > 0} {
  set_max_delay $core_period -ignore_clock_latency -from [get_clocks {core_clk core_io}] -to [get_clocks {fe_clk fe_io}]
  set_max_delay $core_period -ignore_clock_latency -from [get_clocks {fe_clk fe_io}] -to [get_clocks {core_clk core_io}]
  set_false_path -hold -from [get_clocks {core_clk core_io}] -to [get_clocks {fe_clk fe_io}]
  set_false_path -hold -from [get_clocks {fe_clk fe_io}] -to [get_clocks {core_clk core_io}]
}

# PORT DELAYS
# Every port of a unit is given 30% of the core period on the far side, the
# same share as the block's AXI and interrupt ports. Note that this budget
# holds for a registered driver or receiver in the neighbouring unit, and a
# path that runs through logic in two units needs the top-level run.
set core_io_max [expr {0.30 * $core_period}]
set core_io_min 20

set_input_delay -max $core_io_max -clock core_io $core_inputs
set_input_delay -min $core_io_min -clock core_io $core_inputs
set_output_delay -max $core_io_max -clock core_io $core_outputs
set_output_delay -min $core_io_min -clock core_io $core_outputs

# The converter launches on its sample clock. The minimum of 1 ns is its hold
# time after that edge.
if {[llength $sample_inputs] > 0} {
  set sample_io_max [expr {0.30 * $sample_period}]
  set sample_io_min 1000
  set_input_delay -max $sample_io_max -clock fe_io $sample_inputs
  set_input_delay -min $sample_io_min -clock fe_io $sample_inputs
}

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# DESIGN RULES
set_max_fanout 24 [current_design]
set_max_transition 250 [current_design]
