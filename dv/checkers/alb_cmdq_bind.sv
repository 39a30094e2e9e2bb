// Bind of the command queue checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_cmdq alb_cmdq_chk #(
    .WALK_N(ALB_WALK_N),
    .WALK_W(ALB_WALK_W)
) u_chk (.*);

`default_nettype wire
