# Unit timing constraints, one core clock

create_clock -name clk -period 12.5 [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Unit ports meet flops of the neighbouring units, so a budget of 2.5 ns on
# each side stands for their clock-to-output and the wires between them
set_input_delay -clock clk -max 2.5 [all_inputs]
set_input_delay -clock clk -min 0.5 [all_inputs]
set_output_delay -clock clk -max 2.5 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]
set_load 0.01 [all_outputs]
