// Bind of the shootdown queue checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_sd_queue alb_sd_queue_chk #(
    .NCLI   (ALB_NCLI),
    .SCOPE_W(ALB_SCOPE_W),
    .CTXID_W(ALB_CTXID_W),
    .ASID_W (ALB_ASID_W),
    .VMID_W (ALB_VMID_W),
    .VA_W   (ALB_VA_W)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .client_en (rg_cq_client_en),
    .sd_arm    (sd_arm),
    .sd_push   (sd_push),
    .push_scope(sd_push_scope),
    .push_ctxid(sd_push_ctxid),
    .push_asid (sd_push_asid),
    .push_vmid (sd_push_vmid),
    .push_va   (sd_push_va),
    .sd_valid  (cl_sd_valid),
    .sd_ready  (cl_sd_ready),
    .sd_scope  (cl_sd_scope),
    .sd_ctxid  (cl_sd_ctxid),
    .sd_asid   (cl_sd_asid),
    .sd_vmid   (cl_sd_vmid),
    .sd_va     (cl_sd_va)
);

`default_nettype wire
