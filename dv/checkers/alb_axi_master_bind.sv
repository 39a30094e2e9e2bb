// Bind of the axi master checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_axi_master alb_axi_master_chk #(
    .ID_W      (ALB_AXI_ID_W),
    .ADDR_W    (ALB_AXI_ADDR_W),
    .DATA_W    (ALB_AXI_DATA_W),
    .STRB_W    (ALB_AXI_STRB_W),
    .LINE_W    (ALB_LINE_W),
    .LINE_SHIFT(ALB_LINE_SHIFT),
    .WALK_N    (ALB_WALK_N),
    .WALK_W    (ALB_WALK_W),
    .RD_IDS    (ALB_RD_IDS),
    .WALK_IDS  (ALB_RD_IDS - ALB_RD_IDS_KEPT),
    .WR_ID     (ALB_WR_ID),
    .WIN_N     (ALB_SNP_WIN_N)
) u_chk (.*);

`default_nettype wire
