# Greenfield-TSN timing constraints

# Clocks
create_clock -name clk -period 12.5 [get_ports clk]
create_clock -name pclk -period 20.0 [get_ports pclk]

# The APB clock is unrelated to the core clock, and the bridge passes every
# request and response through its synchronizers, so no path between them is timed
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]
set_clock_uncertainty 0.25 [all_clocks]

# Resets are asynchronous to assert and released by the integrator
set_false_path -from [get_ports {rst_n presetn}]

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
