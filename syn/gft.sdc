# Greenfield-TSN timing constraints

# Clocks
create_clock -name clk -period 12.5 [get_ports clk]
create_clock -name pclk -period 20.0 [get_ports pclk]
set_clock_uncertainty 0.25 [all_clocks]

# Bound the paths between the unrelated clocks to one core clock period. Each ends in the APB
# bridge at a synchronizer or a request or response register, which is read two synchronizer
# stages after its toggle, so data within the bound has settled when it is read.
set_max_delay 12.5 -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk]
set_max_delay 12.5 -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk]

# No hold check between unrelated clocks, whose edges have no fixed distance
set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]

# Each reset enters the other clock only at a reset synchronizer of the APB bridge
set_false_path -from [get_ports rst_n] -to [get_clocks pclk]
set_false_path -from [get_ports presetn] -to [get_clocks clk]

# Resets, released by the integrator on an edge of their own clock, so that recovery and removal
# are timed
set_input_delay -clock clk -max 5.0 [get_ports rst_n]
set_input_delay -clock clk -min 0.5 [get_ports rst_n]
set_input_delay -clock pclk -max 8.0 [get_ports presetn]
set_input_delay -clock pclk -min 0.5 [get_ports presetn]

# Core-domain ports
set core_inputs [get_ports {rx_data* rx_ctrl* rx_valid* s_tdata* s_tkeep* s_tlast s_tvalid m_tready}]
set core_outputs [get_ports {tx_data* tx_ctrl* tx_valid* m_tdata* m_tkeep* m_tlast m_tvalid s_tready irq pps}]
set_input_delay -clock clk -max 5.0 $core_inputs
set_input_delay -clock clk -min 0.5 $core_inputs
set_output_delay -clock clk -max 5.0 $core_outputs
set_output_delay -clock clk -min 0.5 $core_outputs

# APB ports
set apb_inputs [get_ports {paddr* psel penable pwrite pwdata* pstrb*}]
set apb_outputs [get_ports {prdata* pready pslverr}]
set_input_delay -clock pclk -max 8.0 $apb_inputs
set_input_delay -clock pclk -min 0.5 $apb_inputs
set_output_delay -clock pclk -max 8.0 $apb_outputs
set_output_delay -clock pclk -min 0.5 $apb_outputs

# Drive and load
set_driving_cell -lib_cell sg13g2_buf_2 [all_inputs]
set_load 0.01 [all_outputs]
