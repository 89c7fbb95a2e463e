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
# it. Every crossing goes through the gray-coded FIFO of each front-end port or
# a two-flop synchronizer, so no path between the domains is timed.
set_clock_groups -asynchronous -name core_l1 -group [get_clocks core_clk] -group [get_clocks l1_clk]
set_clock_groups -asynchronous -name core_l2 -group [get_clocks core_clk] -group [get_clocks l2_clk]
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
