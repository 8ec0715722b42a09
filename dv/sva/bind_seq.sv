// Checker binds for the sequence tables

bind ptr_seq_engine ptr_seq_checker u_ptr_seq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .message_read(message_read),
    .message_write(message_write),
    .background_start(background_start),
    .host_mine(host_mine),
    .host_rsp_valid(host_rsp_valid)
);

bind ptr_ingress_seq ptr_seq_event_checker u_ptr_seq_event_checker (
    .clk(clk),
    .rst_n(rst_n),
    .message_event(message_check_reg),
    .background_event(background_check)
);

bind ptr_fb_seq ptr_seq_event_checker u_ptr_seq_event_checker (
    .clk(clk),
    .rst_n(rst_n),
    .message_event(check_valid_reg),
    .background_event(background_check)
);
