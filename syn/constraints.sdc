# Gakyid-TM timing constraints
set clk_period 2500
set io_max [expr {$clk_period * 0.3}]
set io_min 50

# Core clock
create_clock -name core_clock -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clock]

# Port drive and load
# Every unit port faces another unit's logic at the top level, so ports are modelled as a
# small buffer driving a few gate inputs rather than as ideal.
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 [all_outputs]

# Port delays
# Thirty percent of the cycle is left to the neighbour on each side of a port. The reset is
# timed like any input because it is released synchronously to core_clock.
set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $io_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]
