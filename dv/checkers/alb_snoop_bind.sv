// Bind of the snoop checker at the top, where the read address port is seen

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_top alb_snoop_chk #(
    .PA_W      (ALB_PA_W),
    .LINE_W    (ALB_LINE_W),
    .LINE_SHIFT(ALB_LINE_SHIFT),
    .HOLD_N    (ALB_SNP_WIN_N),
    .CTXID_W   (ALB_CTXID_W)
) u_snoop_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ac_valid    (snp_ac_valid),
    .ac_ready    (snp_ac_ready),
    .ac_addr     (snp_ac_addr),
    .ac_kind     (snp_ac_kind),
    .cr_valid    (snp_cr_valid),
    .cr_ready    (snp_cr_ready),
    .wc_busy     (wc_busy),
    .inv_valid   (sn_we_inv_valid),
    .inv_line    (sn_we_inv_line),
    .cc_base     (rg_cc_base),
    .pb_inv_valid(sn_pb_inv_valid),
    .pb_inv_ctxid(sn_pb_inv_ctxid),
    .win_valid   (sn_ax_win_valid),
    .win_line    (sn_ax_win_line),
    .ar_valid    (m_axi_arvalid),
    .ar_ready    (m_axi_arready),
    .ar_addr     (m_axi_araddr)
);

`default_nettype wire
