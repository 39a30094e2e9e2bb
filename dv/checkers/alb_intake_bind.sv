// Bind of the intake checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_intake alb_intake_chk #(
    .NCLI    (ALB_NCLI),
    .CLI_W   (ALB_CLI_W),
    .CRED_W  (ALB_CRED_W),
    .WEIGHT_W(ALB_WEIGHT_W),
    .TAG_W   (ALB_TAG_W),
    .PEND_N  (ALB_PEND_N),
    .PEND_W  (ALB_PEND_W),
    .SHARED  (ALB_PEND_SHARED)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cl_req_valid  (cl_req_valid),
    .cl_req_ready  (cl_req_ready),
    .cl_req_tag    (cl_req_tag),
    .rg_in_limit   (rg_in_limit),
    .rg_in_weight  (rg_in_weight),
    .in_pb_valid   (in_pb_valid),
    .in_pb_client  (in_pb_client),
    .in_pb_tag     (in_pb_tag),
    .pb_in_full    (pb_in_full),
    .pb_in_rsp_sent(pb_in_rsp_sent),
    .shared_q      (in_shared_q)
);

`default_nettype wire
