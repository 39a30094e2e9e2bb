// Bind of the regs checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_regs alb_regs_chk #(
    .ADDR_W (ALB_APB_ADDR_W),
    .NCLI   (ALB_NCLI),
    .PA_W   (ALB_PA_W),
    .LOG2_W (ALB_RING_LOG2_W),
    .IDX_W  (ALB_RING_IDX_W),
    .LIMIT_W(ALB_PRQ_LIMIT_W),
    .NUM_W  (ALB_CTX_NUM_W)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_paddr  (apb_paddr),
    .apb_pready (apb_pready),
    .apb_pslverr(apb_pslverr),
    .irq_cmd    (irq_cmd),
    .irq_fault  (irq_fault),
    .irq_error  (irq_error),
    .irq_prq    (irq_prq),
    .rg_prq_base(rg_prq_base),
    .rg_prq_log2(rg_prq_log2),
    .rg_prq_head(rg_prq_head),
    .fq_rg_prq_tail(fq_rg_prq_tail),
    .rg_prq_en  (rg_prq_en),
    .rg_prq_ring_clr(rg_prq_ring_clr),
    .rg_pb_prq_limit(rg_pb_prq_limit),
    .rg_cc_num  (rg_cc_num),
    .fq_rg_prq_busy(fq_rg_prq_busy)
);

`default_nettype wire
