# Unit timing constraints, one core clock

# Take the period from CLOCK_PERIOD where it is set, so that a unit can be
# synthesized at a shorter period than the switch to leave room for its wires
set clock_period 12.5
if {[info exists ::env(CLOCK_PERIOD)] && $::env(CLOCK_PERIOD) ne ""} {
  set clock_period $::env(CLOCK_PERIOD)
}
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Unit ports meet flops of the neighbouring units, so a budget of 2.5 ns on
# each side stands for their clock-to-output and the wires between them
set_input_delay -clock clk -max 2.5 [all_inputs]
set_input_delay -clock clk -min 0.5 [all_inputs]
set_output_delay -clock clk -max 2.5 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]
set_load 0.01 [all_outputs]
