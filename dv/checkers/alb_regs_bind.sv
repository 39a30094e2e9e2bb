// Bind of the regs checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_regs alb_regs_chk u_chk (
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
    .irq_error  (irq_error)
);

`default_nettype wire
