# Gakyid-TM timing constraints
set clk_period 2500
set io_max [expr {$clk_period * 0.3}]
set io_min 50

# Model the clock tree insertion delay
# It must not exceed the least insertion delay of a unit's tree (204 to 390 ps over both corners
# on gk_qmgr at the small build), so that a port path is never credited with more hold margin than
# the tree gives, and make pnr fails when it does.
set tree_latency 200

# Core clock
# Until the tree is built the core clock carries the same latency as the port clock, so the
# pre-placement timing sees the ports exactly as with no latency on either clock.
create_clock -name core_clock -period $clk_period [get_ports clk_i]
set_clock_latency $tree_latency [get_clocks core_clock]
set_clock_uncertainty 50 [get_clocks core_clock]

# Port clock
# At the top level the neighbouring unit is clocked through the same tree, so port delays count
# from a virtual clock that keeps the insertion delay after clock tree synthesis. The latency must
# be a source latency, because clock_tree_synthesis marks every clock propagated, virtual ones
# included, and a propagated clock drops its ideal latency.
create_clock -name port_clock -period $clk_period
set_clock_latency -source $tree_latency [get_clocks port_clock]
set_clock_uncertainty 50 [get_clocks port_clock]

# Port drive and load
# Every unit port faces another unit's logic at the top level, so ports are modelled as a
# small buffer driving a few gate inputs rather than as ideal.
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 [all_outputs]

# Port delays
# Thirty percent of the cycle is left to the neighbour on each side of a port. The reset is
# timed like any input because it is released synchronously to core_clock.
set_input_delay -max $io_max -clock port_clock $inputs
set_input_delay -min $io_min -clock port_clock $inputs
set_output_delay -max $io_max -clock port_clock [all_outputs]
set_output_delay -min $io_min -clock port_clock [all_outputs]
