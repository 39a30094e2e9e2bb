// Bind of the walk engine checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_walk_engine alb_walk_engine_chk #(
    .WALK_N(ALB_WALK_N),
    .WALK_W(ALB_WALK_W),
    .SLOT_N(REC_SLOTS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pb_we_start_valid(pb_we_start_valid),
    .pb_we_start_walk(pb_we_start_walk),
    .pb_we_start_alone(pb_we_start_alone),
    .we_pb_free(we_pb_free),
    .pb_we_join_valid(pb_we_join_valid),
    .pb_we_join_walk(pb_we_join_walk),
    .we_pb_join_ok(we_pb_join_ok),
    .we_pb_res_valid(we_pb_res_valid),
    .we_pb_res_walk(we_pb_res_walk),
    .we_pb_res_fault(we_pb_res_fault),
    .we_pb_res_ppn(we_pb_res_ppn),
    .we_pb_res_perm(we_pb_res_perm),
    .we_lb_req_valid(we_lb_req_valid),
    .we_lb_req_addr(we_lb_req_addr),
    .we_lb_req_keep(we_lb_req_keep),
    .lb_we_rsp_valid(lb_we_rsp_valid),
    .lb_we_rsp_walk(lb_we_rsp_walk),
    .lb_we_beat_valid(lb_we_beat_valid),
    .lb_we_beat_walks(lb_we_beat_walks),
    .wc_we_lk_valid(wc_we_lk_valid),
    .wc_we_lk_walk(wc_we_lk_walk),
    .wc_we_fill_done(wc_we_fill_done),
    .wc_we_fill_walk(wc_we_fill_walk),
    .ax_we_amo_done(ax_we_amo_done),
    .ax_we_amo_done_walk(ax_we_amo_done_walk),
    .we_ax_amo_valid(we_ax_amo_valid),
    .ax_we_amo_ready(ax_we_amo_ready),
    .we_ax_amo_walk(we_ax_amo_walk),
    .we_ax_amo_addr(we_ax_amo_addr),
    .amo_inv_spare(amo_inv_spare),
    .sn_we_inv_valid(sn_we_inv_valid),
    .we_pb_open(we_pb_open),
    .wk_state_flat(wk_state_flat),
    .wk_fill_count_flat(wk_fill_count_flat),
    .ev_rsp(ev_rsp),
    .chk_grant(chk_grant),
    .chk_fire(chk_fire),
    .chk_leaf(chk_leaf),
    .chk_next(chk_next),
    .chk_direct(chk_direct),
    .chk_issue(u_check.chk_issue),
    .chk_gpa_bad(chk_gpa_bad),
    .chk_lk(chk_lk),
    .chk_fast(chk_fast),
    .chk_spec(chk_spec),
    .chk_rewalk(chk_rewalk),
    .chk_fault(chk_fault),
    .chk_issue_addr(chk_issue_addr),
    .chk_table_read(u_check.chk_table_read),
    .wk_s2lk_pend(u_bank.wk_s2lk_pend),
    .we_wc_lk_valid(we_wc_lk_valid),
    .we_wc_lk_walk(we_wc_lk_walk),
    .chk_idx(chk_idx),
    .rec_alloc_ready(rec_alloc_ready),
    .step_due(step_due),
    .lk_due(lk_due),
    .chk_sub(chk_sub),
    .we_lb_req_walk(we_lb_req_walk),
    .slot_valid(u_issue.u_record.slot_valid),
    .slot_walk(u_issue.u_record.slot_walk),
    .chk_hashed(chk_hashed),
    .lb_we_line_valid(lb_we_line_valid),
    .lb_we_line_walk(lb_we_line_walk),
    .wk_mode_flat(wk_mode_flat),
    .wk_s2mode_flat(wk_s2mode_flat),
    .victim(victim),
    .ax_we_amo_done_ok(ax_we_amo_done_ok),
    .ax_we_amo_done_err(ax_we_amo_done_err),
    .rec_hit_walks(rec_hit_walks),
    .rec_hit_points(rec_hit_points),
    .wk_addr_flat(wk_addr_flat),
    .we_cq_amo_new(we_cq_amo_new),
    .we_cq_amo_new_walk(we_cq_amo_new_walk),
    .we_lb_leave(we_lb_leave),
    .lb_we_wait_poison(lb_we_wait_poison)
);

bind alb_walk_restart alb_walk_restart_chk #(
    .RP_W  (ALB_RP_W),
    .RP_CTX(ALB_RP_CTX)
) u_restart_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .starve       (starve),
    .inv_hit      (inv_hit),
    .beat_poison  (beat_poison),
    .apply        (apply),
    .st_beat      (st_beat),
    .rq_new       (rq_new),
    .rq_ctx       (rq_ctx),
    .wk_rs_valid  (wk_rs_valid),
    .wk_rs_point  (wk_rs_point),
    .wk_free_slots(wk_free_slots),
    .wk_free_point(wk_free_point)
);

bind alb_walk_ctx alb_walk_ctx_amo_chk #(
    .RP_W(ALB_RP_W)
) u_amo_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .snoop_hit  (snoop_hit),
    .snoop_amo  (snoop_amo),
    .close_ok   (u_restart.close_ok),
    .start_valid(start_valid),
    .wk_open    (wk_open),
    .snoop_take (u_restart.snoop_take),
    .wk_close   (u_restart.wk_close),
    .close_hold (close_hold),
    .close_point(u_restart.close_point),
    .rq_new     (u_restart.rq_new),
    .wk_rs_valid(wk_rs_valid),
    .wk_rs_point(wk_rs_point),
    .wk_ending  (wk_ending),
    .wk_chk_req (wk_chk_req),
    .wk_amo_req (wk_amo_req),
    .wk_out_req (wk_out_req)
);

bind alb_hash_ctx alb_hash_turn_chk #(
    .WALK_N(ALB_WALK_N),
    .WALK_W(ALB_WALK_W),
    .BOUND (ALB_WALK_N * TURN_RR_EVERY - 1)
) u_turn_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .hx_ready     (hx_ready),
    .hx_turn_valid(hx_turn_valid),
    .hx_turn_walk (hx_turn_walk)
);

`default_nettype wire
