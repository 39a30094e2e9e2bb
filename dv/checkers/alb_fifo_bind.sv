// Bind of the FIFO checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_fifo alb_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .DEPTH_W(DEPTH_W)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);

`default_nettype wire
