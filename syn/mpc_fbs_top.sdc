# 450 MHz, ASAP7 units are picoseconds
create_clock -name clk -period 2222 [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

set sync_inputs [get_ports {psel penable pwrite paddr* pwdata* pstrb* pprot* m_axis_evt_tready ro_valid ro_qubit* ro_i* ro_q* m_axis_res_tready}]
set_input_delay -clock clk -max 600 $sync_inputs
set_input_delay -clock clk -min 50 $sync_inputs
set_output_delay -clock clk -max 600 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]
set_load 2 [all_outputs]

# reset asserts asynchronously and is released through the reset synchronizer
set_false_path -from [get_ports rst_n]
