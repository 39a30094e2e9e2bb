// Bind of the line-buffer beat checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_line_buf alb_lb_beat_chk #(
    .WALK_N(ALB_WALK_N)
) u_beat_chk (.*);

`default_nettype wire
