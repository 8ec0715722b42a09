// Checker binds for the host controller

`include "ptr_defs.vh"

bind ptr_ctl ptr_ctl_checker #(
    .NUM_SESSIONS(NUM_SESSIONS),
    .SESSION_W(SESSION_W)
) u_ptr_ctl_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq(irq),
    .phase(phase),
    .now(now),
    .gate_ready(gate_ready),
    .init_done_units(init_done_units),
    .host_req_valid(host_req_valid),
    .host_req_table(host_req_table),
    .host_rsp_valid_units(host_rsp_valid_units),
    .mc_valid(mc_valid),
    .mc_busy_now(mc_busy_now),
    .mc_done(mc_done),
    .fault_units(fault_units),
    .reject_new(reject_new),
    .global_reject_new(global_reject_new),
    .cmd_busy_reg(cmd_busy_reg),
    .irq_status_reg(irq_status_reg),
    .irq_enable_reg(irq_enable_reg),
    .log_level(log_level)
);

bind ptr_top ptr_apb_checker #(
    .ADDR_WIDTH(`PTR_APB_ADDR_W),
    .DATA_WIDTH(`PTR_APB_DATA_W)
) u_ptr_apb_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(s_apb_psel),
    .penable(s_apb_penable),
    .pwrite(s_apb_pwrite),
    .paddr(s_apb_paddr),
    .pwdata(s_apb_pwdata),
    .pstrb(s_apb_pstrb),
    .pprot(s_apb_pprot),
    .pready(s_apb_pready),
    .prdata(s_apb_prdata),
    .pslverr(s_apb_pslverr)
);

bind ptr_ctl ptr_ecc_count_checker u_ptr_ecc_count_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_prdata(s_apb_prdata),
    .fault_units(fault_units),
    .ecc_single_count(ecc_single_count)
);
