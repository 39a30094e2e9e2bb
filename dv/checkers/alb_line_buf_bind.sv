// Bind of the line buf checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_line_buf alb_line_buf_chk #(
    .WALK_N    (ALB_WALK_N),
    .WALK_W    (ALB_WALK_W),
    .LB_N      (ALB_LB_N),
    .LB_W      (ALB_LB_W),
    .LINE_W    (ALB_LINE_W),
    .PA_W      (ALB_PA_W),
    .LINE_SHIFT(ALB_LINE_SHIFT),
    .TAG_W     (ALB_RD_TAG_W),
    .BEATS     (ALB_BEATS)
) u_chk (.*);

`default_nettype wire
