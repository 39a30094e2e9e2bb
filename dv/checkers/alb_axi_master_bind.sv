// Bind of the axi master checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_axi_master alb_axi_master_chk #(
    .WALK_N(ALB_WALK_N),
    .WALK_W(ALB_WALK_W)
) u_chk (.*);

`default_nettype wire
