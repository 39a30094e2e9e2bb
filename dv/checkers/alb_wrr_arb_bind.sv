// Bind of the weighted round-robin arbiter checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_wrr_arb alb_wrr_arb_chk #(
    .N       (N),
    .N_W     (N_W),
    .WEIGHT_W(WEIGHT_W)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req      (req),
    .weight   (weight),
    .advance  (advance),
    .grant    (grant),
    .grant_idx(grant_idx)
);

`default_nettype wire
