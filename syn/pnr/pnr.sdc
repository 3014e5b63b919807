# Unit layout constraints

set clk_period 12.5
set pclk_period 20.0
set core_port_max 2.5
set apb_port_max 8.0
set port_min 0.5

# Core clock, virtual where the unit has no clock port
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $clk_period [get_ports clk]
} else {
  create_clock -name clk -period $clk_period
}

# APB clock where the unit has one
if {[llength [get_ports -quiet pclk]] > 0} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
}
set_clock_uncertainty 0.25 [all_clocks]

# Bound the paths between the unrelated clocks to one core clock period, as at the top, because
# the APB bridge reads the data of a crossing two synchronizer stages after its toggle. Give them
# no hold check, and let each reset enter the other clock only at a reset synchronizer.
if {[llength [get_ports -quiet pclk]] > 0} {
  set_max_delay $clk_period -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk]
  set_max_delay $clk_period -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
  set_false_path -from [get_ports rst_n] -to [get_clocks pclk]
  set_false_path -from [get_ports presetn] -to [get_clocks clk]
}

# Sort the ports by clock, the APB bus and its reset belong to pclk
set apb_names {presetn paddr psel penable pwrite pwdata pstrb prdata pready pslverr}
set core_inputs {}
set core_outputs {}
set apb_inputs {}
set apb_outputs {}
foreach port [all_inputs] {
  set name [regsub {\[.*} [get_name $port] {}]
  if {$name eq "clk" || $name eq "pclk"} {
    continue
  }
  if {[lsearch -exact $apb_names $name] >= 0} {
    lappend apb_inputs $port
  } else {
    lappend core_inputs $port
  }
}
foreach port [all_outputs] {
  set name [regsub {\[.*} [get_name $port] {}]
  if {[lsearch -exact $apb_names $name] >= 0} {
    lappend apb_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# Core ports, 2.5 ns on each side for the neighbouring units
set_input_delay -clock clk -max $core_port_max $core_inputs
set_input_delay -clock clk -min $port_min $core_inputs
set_output_delay -clock clk -max $core_port_max $core_outputs
set_output_delay -clock clk -min $port_min $core_outputs

# APB ports, as at the top
if {[llength $apb_inputs] > 0} {
  set_input_delay -clock pclk -max $apb_port_max $apb_inputs
  set_input_delay -clock pclk -min $port_min $apb_inputs
  set_output_delay -clock pclk -max $apb_port_max $apb_outputs
  set_output_delay -clock pclk -min $port_min $apb_outputs
}

# Drive and load
set_driving_cell -lib_cell sg13g2_buf_2 [all_inputs]
set_load 0.01 [all_outputs]
