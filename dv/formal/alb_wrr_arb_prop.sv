// Weighted round-robin arbiter proof properties

module alb_wrr_arb_prop #(
    parameter int N = 4,
    parameter int N_W = 2,
    parameter int WEIGHT_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic [N*WEIGHT_W-1:0] weight,
    input logic advance,
    input logic [N-1:0] grant,
    input logic [N_W-1:0] grant_idx
);

  localparam int WAIT_W = N_W + WEIGHT_W + 1;

  // Start in reset
  logic f_init_q = 1'b1;

  always @(posedge clk) f_init_q <= 1'b0;

  always @(*) begin
    if (f_init_q) assume (!rst_n);
  end

  // The weights are configuration and do not change after reset
  logic [N*WEIGHT_W-1:0] f_weight_q;

  always @(posedge clk) f_weight_q <= weight;

  always @(*) begin
    if (!f_init_q && rst_n) assume (weight == f_weight_q);
  end

  // Count a weight of 0 as 1
  logic [N*WEIGHT_W-1:0] f_turns;
  logic [WAIT_W-1:0] f_turns_all;

  always @(*) begin
    f_turns_all = '0;
    for (int r = 0; r < N; r++) begin
      f_turns[r*WEIGHT_W+:WEIGHT_W] = (weight[r*WEIGHT_W+:WEIGHT_W] == '0) ? 1 :
          weight[r*WEIGHT_W+:WEIGHT_W];
      f_turns_all = f_turns_all + f_turns[r*WEIGHT_W+:WEIGHT_W];
    end
  end

  // Grant exactly one requester while any asks, and name it by its index
  a_grant :
  assert property (@(posedge clk) !rst_n || (req == '0) ||
      (grant == (1 << grant_idx) && req[grant_idx]));

  for (genvar r = 0; r < N; r++) begin : g_requester
    logic f_others;
    logic f_granted;
    logic [WAIT_W-1:0] f_wait_q;
    logic [WEIGHT_W:0] f_run_q;

    assign f_others = (req & ~(N'(1) << r)) != '0;
    assign f_granted = advance && grant[r];

    // Count the advances that pass over a waiting requester, and the grants in a row that
    // it takes while others ask
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        f_wait_q <= '0;
        f_run_q <= '0;
      end else begin
        if (!req[r] || f_granted) f_wait_q <= '0;
        else if (advance) f_wait_q <= f_wait_q + 1'b1;
        if (advance && req != '0 && !grant[r]) f_run_q <= '0;
        else if (f_granted && f_others) f_run_q <= f_run_q + 1'b1;
        else if (f_granted) f_run_q <= '0;
      end
    end

    // Grant a requester that stays asserted before the others have used their weights
    a_wait :
    assert property (@(posedge clk) !rst_n ||
        f_wait_q <= f_turns_all - f_turns[r*WEIGHT_W+:WEIGHT_W]);

    // Keep the grant for at most the weight while others ask
    a_run :
    assert property (@(posedge clk) !rst_n || !(f_granted && f_others) ||
        f_run_q < f_turns[r*WEIGHT_W+:WEIGHT_W]);
  end

endmodule

bind alb_wrr_arb alb_wrr_arb_prop #(
    .N       (N),
    .N_W     (N_W),
    .WEIGHT_W(WEIGHT_W)
) u_prop (
    .clk      (clk),
    .rst_n    (rst_n),
    .req      (req),
    .weight   (weight),
    .advance  (advance),
    .grant    (grant),
    .grant_idx(grant_idx)
);
