// Bind of the snoop descent checker in the walk-cache unit test, whose testbench answers each snoop

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind tb_walk_cache alb_snoop_wc_chk #(
    .WC_N             (ALB_WC_N),
    .WC_W             (ALB_WC_W),
    .WALK_N           (ALB_WALK_N),
    .FRESH_AFTER_SNOOP(1'b1)
) u_snoop_wc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .snoop_valid  (sn_wc_inv_valid),
    .snoop_inv    (1'b1),
    .snoop_line   (sn_wc_inv_line),
    .cr_fire      (snoop_cr),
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
    .wc_valid     (dut.wc_valid),
    .wc_pins      (dut.wc_pins)
);

`default_nettype wire
