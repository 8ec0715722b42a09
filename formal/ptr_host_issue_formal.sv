// Host op grants of ptr_ord

bind ptr_ord ptr_ord_issue_props u_ptr_ord_issue_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .issue_valid (issue_valid),
    .issue_op    (issue_op),
    .host_issue  (host_issue),
    .expire_issue(expire_issue)
);
