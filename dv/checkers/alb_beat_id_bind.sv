// Bind of the read-ID copy checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_top alb_beat_id_chk #(
    .TAG_W (ALB_RD_TAG_W),
    .LB_W  (ALB_LB_W),
    .BEAT_W(ALB_BEAT_IDX_W)
) u_beat_id_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ax_lb_r_valid(ax_lb_r_valid),
    .ax_lb_r_tag(ax_lb_r_tag),
    .ax_lb_r_beat(ax_lb_r_beat),
    .ax_lb_r_err(ax_lb_r_err),
    .lb_r_valid_s0(u_line_buf.lb_r_valid_s0),
    .lb_r_line_q(u_line_buf.lb_r_line_q),
    .lb_r_beat_q(u_line_buf.lb_r_beat_q),
    .lb_r_err_q(u_line_buf.lb_r_err_q)
);

`default_nettype wire
