# ptr_top timing constraints, ASAP7 (times in ps)
current_design ptr_top

set clk_period 2560
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set stream_inputs [get_ports {s_ord_* s_fb_* m_exch_tready m_client_tready}]
set apb_inputs [get_ports {s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr* s_apb_pwdata* s_apb_pstrb* s_apb_pprot*}]
set data_outputs [all_outputs]

# Port budgets: neighbours launch from and capture into flops near the edge
set_input_delay -max 800 -clock clk $stream_inputs
set_input_delay -min 50 -clock clk $stream_inputs
set_input_delay -max 800 -clock clk $apb_inputs
set_input_delay -min 50 -clock clk $apb_inputs
set_input_delay -max 600 -clock clk [get_ports rst_n]
set_input_delay -min 50 -clock clk [get_ports rst_n]
set_output_delay -max 800 -clock clk $data_outputs
set_output_delay -min 50 -clock clk $data_outputs

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
