// Bind of the response port checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_rsp_port alb_rsp_port_chk #(
    .NCLI    (ALB_NCLI),
    .CLI_W   (ALB_CLI_W),
    .PEND_N  (ALB_PEND_N),
    .PEND_W  (ALB_PEND_W),
    .CRED_W  (ALB_CRED_W),
    .CRED_MAX(ALB_RSP_CRED_MAX)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rp_ready     (rp_ready),
    .rp_client    (rp_client),
    .rp_hold      (rp_hold),
    .rp_pick_valid(rp_pick_valid),
    .rp_pick_entry(rp_pick_entry),
    .cl_rsp_valid (cl_rsp_valid),
    .cl_rsp_credit(cl_rsp_credit)
);

`default_nettype wire
