// Round-robin tree proof properties

module alb_rr_tree_prop #(
    parameter int N = 64,
    parameter int N_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic advance,
    input logic grant_valid,
    input logic [N_W-1:0] grant_idx
);

  // Start in reset
  logic f_init_q = 1'b1;

  always @(posedge clk) f_init_q <= 1'b0;

  always @(*) begin
    if (f_init_q) assume (!rst_n);
  end

  // Grant exactly while some requester asks, and only a requester
  a_valid :
  assert property (@(posedge clk) !rst_n || (grant_valid == (req != '0)));
  a_requester :
  assert property (@(posedge clk) !rst_n || !grant_valid || req[grant_idx]);

  // Count the advances that pass over each waiting requester
  for (genvar r = 0; r < N; r++) begin : g_requester
    logic f_granted;
    logic [N_W:0] f_wait_q;

    assign f_granted = grant_valid && (grant_idx == r);

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        f_wait_q <= '0;
      end else if (!req[r] || (advance && f_granted)) begin
        f_wait_q <= '0;
      end else if (advance) begin
        f_wait_q <= f_wait_q + 1'b1;
      end
    end

    // Grant a requester that stays asserted within N - 1 advances of others
    a_wait :
    assert property (@(posedge clk) !rst_n || f_wait_q < N);
  end

endmodule

bind alb_rr_tree alb_rr_tree_prop #(
    .N  (N),
    .N_W(N_W)
) u_prop (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant_valid(grant_valid),
    .grant_idx  (grant_idx)
);
