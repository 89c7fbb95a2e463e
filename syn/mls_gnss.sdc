# Times in ps and loads in fF, the units of the ASAP7 standard-cell libraries.

current_design mls_gnss

# CLOCKS
set core_period   2777
set sample_period 61095

create_clock -name core_clk -period $core_period [get_ports i_clk]
create_clock -name l1_clk -period $sample_period [get_ports i_l1_clk]
create_clock -name l2_clk -period $sample_period [get_ports i_l2_clk]

# Pre-layout margin for jitter and the skew of a clock tree not yet built
set_clock_uncertainty -setup 60 [get_clocks core_clk]
set_clock_uncertainty -hold 20 [get_clocks core_clk]
set_clock_uncertainty -setup 200 [get_clocks {l1_clk l2_clk}]
set_clock_uncertainty -hold 20 [get_clocks {l1_clk l2_clk}]
set_clock_transition 30 [all_clocks]

# CLOCK DOMAIN CROSSINGS
# The sample clocks are frequency-locked to the core but have no known phase to
# it. Every crossing goes through the gray-coded FIFO of a front-end port or a
# two-flop synchronizer, and hold is not timed between the clocks. Each path
# from a sample clock into the core is held to one core period from its
# launch, clock latency aside, so every bit of the write pointer reaches its
# synchronizer within that period. The read side takes an entry no sooner than
# two core periods after the launch of the write pointer that covers it (two
# synchronizer flops, then the register behind the pop), so the storage read
# settles a period ahead of it.
set_max_delay $core_period -ignore_clock_latency -from [get_clocks {l1_clk l2_clk}] -to [get_clocks core_clk]
set_false_path -hold -from [get_clocks {l1_clk l2_clk}] -to [get_clocks core_clk]

# Paths from the core into a sample clock are cut here. The layout estimate of
# synthesis keeps one required time per pin, so a limit at a synchronizer's
# first flop would also hold the sample reset's port path into that flop, which
# can't meet it. The unit layout of the front-end port bounds these paths.
set_false_path -from [get_clocks core_clk] -to [get_clocks {l1_clk l2_clk}]
set_clock_groups -asynchronous -name l1_l2 -group [get_clocks l1_clk] -group [get_clocks l2_clk]

# PORT GROUPS
set core_inputs [get_ports {i_rst_n i_s_* i_m_*}]
set core_outputs [get_ports {o_s_* o_m_* o_irq}]
set l1_inputs [get_ports {i_l1_rst_n i_l1_valid i_l1_i* i_l1_q*}]
set l2_inputs [get_ports {i_l2_rst_n i_l2_valid i_l2_i* i_l2_q*}]

# PORT DELAYS
# The AXI interconnect and the interrupt controller are given 30% of the core
# period on each side. The minimum of 20 ps is the clock-to-output time of a
# registered driver and keeps the hold check meaningful.
set core_io_max [expr {0.30 * $core_period}]
set core_io_min 20

set_input_delay -max $core_io_max -clock core_clk $core_inputs
set_input_delay -min $core_io_min -clock core_clk $core_inputs
set_output_delay -max $core_io_max -clock core_clk $core_outputs
set_output_delay -min $core_io_min -clock core_clk $core_outputs

# The front-end converters launch on the rising edge of their own sample clock
# and are given 30% of its period. The minimum of 1 ns is the converter's hold
# time after that edge.
set sample_io_max [expr {0.30 * $sample_period}]
set sample_io_min 1000

set_input_delay -max $sample_io_max -clock l1_clk $l1_inputs
set_input_delay -min $sample_io_min -clock l1_clk $l1_inputs
set_input_delay -max $sample_io_max -clock l2_clk $l2_inputs
set_input_delay -min $sample_io_min -clock l2_clk $l2_inputs

# DRIVE AND LOAD
# Inputs are driven by a mid-sized buffer. Outputs drive about four gate inputs
# and a short wire to the neighbouring block.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# DESIGN RULES
# Limits on the whole design, so that wide nets are buffered in synthesis and
# the timing reports count them as the router will see them
set_max_fanout 24 [current_design]
set_max_transition 250 [current_design]
