set clock_period 3125

# share of the period used by the logic outside the instance on every APB4, AXI4 and
# interrupt path, so the instance keeps 40 % (1,250 ps) between a port and its own flops
set external_share 0.6
set external_delay [expr {$clock_period * $external_share}]

create_clock -name clk -period $clock_period [get_ports clk_i]

# ports
set input_ports [get_ports {paddr_i* psel_i penable_i pwrite_i pwdata_i* pstrb_i* pprot_i* m_axi_*_i*}]
set output_ports [get_ports {pready_o prdata_o* pslverr_o m_axi_*_o* irq_*_o}]
set_input_delay $external_delay -clock clk $input_ports
set_output_delay $external_delay -clock clk $output_ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load 4.0 $output_ports

# resets
# the reset net is not buffered before placement, so only data pins are timed until then
set_input_delay 0 -clock clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
set_false_path -through [get_nets rst_n]
