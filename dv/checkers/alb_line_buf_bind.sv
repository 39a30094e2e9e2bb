// Bind of the line buf checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_line_buf alb_line_buf_chk #(
    .WALK_N(ALB_WALK_N),
    .WALK_W(ALB_WALK_W)
) u_chk (.*);

`default_nettype wire
