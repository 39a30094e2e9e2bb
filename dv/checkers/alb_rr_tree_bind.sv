// Bind of the round-robin tree checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_rr_tree alb_rr_tree_chk #(
    .N  (N),
    .N_W(N_W)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant_valid(grant_valid),
    .grant_idx  (grant_idx)
);

`default_nettype wire
