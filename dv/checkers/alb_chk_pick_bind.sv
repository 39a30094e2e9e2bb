// Bind of the check-stage pick checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_walk_engine alb_chk_pick_chk #(
    .WALK_N(ALB_WALK_N),
    .WALK_W(ALB_WALK_W),
    .SLOT_N(REC_SLOTS)
) u_pick_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lb_we_take_s0(lb_we_take_s0),
    .lb_we_beat_walks(lb_we_beat_walks),
    .pick_beat(u_check.pick_beat),
    .pick_park(u_check.pick_park),
    .park_due(u_check.park_due),
    .pick_grant(u_check.pick_grant),
    .pick_any(u_check.pick_any),
    .chk_pick_q(u_check.chk_pick_q),
    .chk_sel(u_check.chk_sel),
    .chk_hit_now(u_check.chk_hit_now),
    .chk_beat_q(u_check.chk_beat_q),
    .chk_req(chk_req),
    .chk_grant(chk_grant),
    .chk_fire(chk_fire),
    .chk_idx(chk_idx),
    .wk_rs_valid(wk_rs_valid),
    .step_held(u_issue.step_held),
    .lk_held(u_issue.lk_held),
    .step_fire(step_fire),
    .chk_spec(chk_spec),
    .step_req(step_req),
    .step_grant(step_grant),
    .rec_alloc_valid(u_issue.rec_alloc_valid),
    .alloc_onehot(u_issue.u_record.alloc_onehot),
    .slot_valid(u_issue.u_record.slot_valid),
    .last_valid_q(u_issue.u_record.last_valid_q),
    .last_onehot_q(u_issue.u_record.last_onehot_q)
);

`default_nettype wire
