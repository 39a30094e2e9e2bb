// Bind of the walk cache checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_walk_cache alb_walk_cache_chk #(
    .WC_N  (ALB_WC_N),
    .WC_W  (ALB_WC_W),
    .WALK_N(ALB_WALK_N),
    .WALK_W(ALB_WALK_W),
    .PART_W(ALB_WC_PART_W),
    .SET_W (ALB_WC_SET_W),
    .WAY_W (ALB_WC_WAY_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .we_wc_lk_valid(we_wc_lk_valid),
    .we_wc_lk_walk(we_wc_lk_walk),
    .wc_we_lk_valid(wc_we_lk_valid),
    .wc_we_lk_walk(wc_we_lk_walk),
    .wc_we_lk_hit(wc_we_lk_hit),
    .we_wc_fill_valid(we_wc_fill_valid),
    .we_wc_fill_walk(we_wc_fill_walk),
    .we_wc_fill_part(we_wc_fill_part),
    .we_wc_fill_level(we_wc_fill_level),
    .wc_we_fill_done(wc_we_fill_done),
    .wc_we_fill_walk(wc_we_fill_walk),
    .wc_we_fill_ok(wc_we_fill_ok),
    .we_wc_rel_valid(we_wc_rel_valid),
    .we_wc_rel_walk(we_wc_rel_walk),
    .wc_we_replay(wc_we_replay),
    .wc_busy(wc_busy),
    .wc_fl1_valid(wc_fl1_valid),
    .wc_fill_match(wc_fill_match),
    .wc_lk_match(wc_lk_match),
    .wc_depth3(wc_depth3),
    .wc_lk1_valid(wc_lk1_valid),
    .wc_lk1_walk(wc_lk1_walk),
    .wc_lk_pin(wc_lk_pin),
    .wc_fl_replace(wc_fl_replace),
    .wc_fl_idx(wc_fl_idx),
    .wc_valid(wc_valid),
    .wc_parent_v(wc_parent_v),
    .wc_gt_v(wc_gt_v),
    .wc_parent(wc_parent),
    .wc_gt(wc_gt),
    .wc_kill(wc_kill),
    .wc_pins(wc_pins),
    .wc_tag(wc_tag)
);

`default_nettype wire
