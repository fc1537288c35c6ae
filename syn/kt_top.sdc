# CLOCK
# ASAP7 libraries count time in ps
set clk_period 2083
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# PORT BUDGET
# Neighbours get 30 % of the period at most and 5 % at least on every port
set io_max [expr {round(0.30 * $clk_period)}]
set io_min [expr {round(0.05 * $clk_period)}]

# Port delays count from the clock at a register, not at clk_i. The
# neighbours hang on the same clock tree, so its insertion delay must not
# turn into hold buffers at every input once the clock is propagated.
set reference [lindex [all_registers -clock_pins] 0]
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -reference_pin $reference -max $io_max $data_inputs
set_input_delay -clock clk_i -reference_pin $reference -min $io_min $data_inputs
set_output_delay -clock clk_i -reference_pin $reference -max $io_max [all_outputs]
set_output_delay -clock clk_i -reference_pin $reference -min $io_min [all_outputs]

# RESET
# Recovery and removal at the asynchronous pins are timed like data. rst_ni
# keeps the budget of every input. In a block it reaches only the reset
# synchronizer, and in a unit laid out alone it stands for the synchronized
# reset that the block distributes.

# DESIGN RULES
# Nets past 16 readers are buffered as early as synthesis, so that paths
# are timed through the trees that layout will build anyway.
set_max_fanout 16 [current_design]
