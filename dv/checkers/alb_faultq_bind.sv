// Bind of the fault queue checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_faultq alb_faultq_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .rg_fq_log2    (rg_fq_log2),
    .rg_fq_head    (rg_fq_head),
    .rg_fq_en      (rg_fq_en),
    .rg_fq_ring_clr(rg_fq_ring_clr),
    .fq_rg_tail    (fq_rg_tail),
    .fq_rg_ovf     (fq_rg_ovf),
    .fq_rg_err     (fq_rg_err),
    .fq_ax_wr_valid(fq_ax_wr_valid),
    .ax_fq_wr_ready(ax_fq_wr_ready),
    .fq_ax_wr_addr (fq_ax_wr_addr),
    .fq_ax_wr_data (fq_ax_wr_data),
    .fq_ax_wr_beats(fq_ax_wr_beats),
    .fq_ax_wr_strb (fq_ax_wr_strb),
    .ax_fq_wr_done (ax_fq_wr_done),
    .ax_fq_wr_err  (ax_fq_wr_err),
    .in_valid      (in_valid_q),
    .in_take       (in_take),
    .q_live        (q_live),
    .stale         (stale_q)
);

`default_nettype wire
