// Bind of the record checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_walk_record alb_walk_record_chk #(
    .WALK_N(ALB_WALK_N),
    .WALK_W(ALB_WALK_W),
    .LINE_W(ALB_LINE_W),
    .RP_W(ALB_RP_W),
    .RP_CTX(ALB_RP_CTX),
    .RC_W(ALB_RC_W),
    .POOL_N(SLOT_N - ALB_WALK_N),
    .GROUPS(GROUPS),
    .GROUP_N(GROUP_N)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rec_ctx_valid   (rec_ctx_valid),
    .rec_ctx_walk    (rec_ctx_walk),
    .rec_ctx_line    (rec_ctx_line),
    .rec_alloc_valid (rec_alloc_valid),
    .rec_alloc_walk  (rec_alloc_walk),
    .rec_alloc_line  (rec_alloc_line),
    .rec_alloc_point (rec_alloc_point),
    .rec_alloc_ready (rec_alloc_ready),
    .rec_busy        (rec_busy),
    .rec_need        (rec_need),
    .rec_victim      (rec_victim),
    .rec_free_walks  (rec_free_walks),
    .rec_free_points (rec_free_points),
    .rec_walk_counts (rec_walk_counts),
    .rec_snoop_valid (rec_snoop_valid),
    .rec_snoop_line  (rec_snoop_line),
    .rec_amo_valid   (rec_amo_valid),
    .rec_amo_line    (rec_amo_line),
    .rec_amo_spare   (rec_amo_spare),
    .rec_hit_walks   (rec_hit_walks),
    .rec_hit_points  (rec_hit_points),
    .rec_hit_counts  (rec_hit_counts),
    .rec_hit_line    (rec_hit_line),
    .rec_holds       (rec_holds),
    .slot_valid      (slot_valid),
    .slot_walk       (slot_walk),
    .pool_walk_onehot(pool_walk_onehot),
    .slot_point      (slot_point),
    .pool_ahead      (pool_ahead)
);

`default_nettype wire
