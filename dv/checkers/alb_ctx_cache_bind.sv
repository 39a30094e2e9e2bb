// Bind of the ctx cache checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_ctx_cache alb_ctx_cache_chk #(
    .CC_N    (ALB_CC_N),
    .FETCH_N (ALB_CC_FETCH_N),
    .CTXID_W (ALB_CTXID_W),
    .PEND_W  (ALB_PEND_W),
    .PA_W    (ALB_PA_W),
    .RD_TAG_W(ALB_RD_TAG_W),
    .CTXB_W  (ALB_CTXB_W)
) u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .pb_cc_lk_valid     (pb_cc_lk_valid),
    .cc_pb_lk_ready     (cc_pb_lk_ready),
    .pb_cc_lk_ctxid     (pb_cc_lk_ctxid),
    .pb_cc_lk_entry     (pb_cc_lk_entry),
    .cc_pb_lk_rsp_valid (cc_pb_lk_rsp_valid),
    .cc_pb_lk_rsp_entry (cc_pb_lk_rsp_entry),
    .cc_pb_lk_rsp_status(cc_pb_lk_rsp_status),
    .cc_pb_fill_valid   (cc_pb_fill_valid),
    .cc_pb_fill_ctxid   (cc_pb_fill_ctxid),
    .cc_pb_fill_fault   (cc_pb_fill_fault),
    .cc_pb_fill_retry   (cc_pb_fill_retry),
    .cc_pb_fill_ctx     (cc_pb_fill_ctx),
    .cc_install         (cc_install),
    .cc_install_data    ({cc_r_beat1, cc_r_beat0}),
    .cc_ax_rd_valid     (cc_ax_rd_valid),
    .ax_cc_rd_ready     (ax_cc_rd_ready),
    .cc_ax_rd_addr      (cc_ax_rd_addr),
    .cc_ax_rd_tag       (cc_ax_rd_tag),
    .ax_cc_r_valid      (ax_cc_r_valid),
    .ax_cc_r_tag        (ax_cc_r_tag),
    .ax_cc_r_last       (ax_cc_r_last),
    .cc_valid           (cc_valid),
    .cc_tag             (cc_tag),
    .cc_slot_state      (cc_slot_state),
    .cc_slot_ctxid      (cc_slot_ctxid),
    .cc_resv_valid_q    (cc_resv_valid_q),
    .cc_resv_ctxid_q    (cc_resv_ctxid_q),
    .cc_needs_slot_s1   (cc_needs_slot_s1),
    .cc_ctxid_s1        (cc_ctxid_s1),
    .cc_free_any        (cc_free_any),
    .cc_alloc_s1        (cc_alloc_s1),
    .cc_r_done          (cc_r_done),
    .cc_r_poisoned      (cc_r_poisoned)
);

`default_nettype wire
