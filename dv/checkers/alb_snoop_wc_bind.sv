// Bind of the snoop descent checker at the top, where both the CR and the walk cache are seen

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_top alb_snoop_wc_chk #(
    .WC_N  (ALB_WC_N),
    .WC_W  (ALB_WC_W),
    .WALK_N(ALB_WALK_N)
) u_snoop_wc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .snoop_valid  (snp_ac_valid && snp_ac_ready),
    .snoop_inv    (snp_ac_kind),
    .snoop_line   (snp_ac_addr[55:6]),
    .cr_fire      (snp_cr_valid && snp_cr_ready),
    .fill_valid   (we_wc_fill_valid),
    .fill_line    (we_wc_fill_line),
    .fill_parent_v(we_wc_fill_parent_v),
    .fill_parent  (we_wc_fill_parent),
    .fill_gt_v    (we_wc_fill_gt_v),
    .fill_gt      (we_wc_fill_gt),
    .fill_done    (wc_we_fill_done),
    .fill_ok      (wc_we_fill_ok),
    .fill_index   (wc_we_fill_index),
    .replay       (wc_we_replay),
    .wc_valid     (u_walk_cache.wc_valid),
    .wc_pins      (u_walk_cache.wc_pins)
);

`default_nettype wire
