# core clock, 480 MHz, in picoseconds
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# ports are registered on both sides, so each gets a third of the period outside
set io_max [expr {$clock_period * 0.3}]
set io_min 20
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# rst_ni is asserted from a clk_i flop when the MLP neighbor keeps running, so
# it keeps the input delays above: its recovery and removal and the
# clear-to-output paths of the port registers are timed like data instead of
# being cut as asynchronous
