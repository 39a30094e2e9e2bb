// Bind of the issue-stage pick bound checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_walk_engine alb_pick_bound_chk #(
    .WALK_N(ALB_WALK_N)
) u_pick_bound_chk (
    .clk(clk),
    .rst_n(rst_n),
    .step_req(step_req),
    .step_grant(step_grant),
    .step_fire(step_fire),
    .step_held(u_issue.step_held),
    .step_due(step_due),
    .oldest_step(u_issue.oldest_step),
    .oldest_last(u_issue.oldest_last_q),
    .lk_req(lk_req),
    .lk_grant(lk_grant),
    .lk_fire(lk_fire),
    .lk_held(u_issue.lk_held),
    .lk_due(lk_due),
    .rec_alloc_ready(rec_alloc_ready),
    .chk_spec(chk_spec),
    .chk_spec_lk(chk_spec_lk),
    .start_lookup(start_lookup)
);

`default_nettype wire
