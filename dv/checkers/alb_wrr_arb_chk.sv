// Weighted round-robin arbiter checker

module alb_wrr_arb_chk #(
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

  int chk_turns[N];
  int chk_turns_all;
  int chk_wait[N];
  int chk_run[N];
  logic [N*WEIGHT_W-1:0] chk_weight_q;

  // Count a weight of 0 as 1
  always_comb begin
    chk_turns_all = 0;
    for (int r = 0; r < N; r++) begin
      chk_turns[r] = (weight[r*WEIGHT_W+:WEIGHT_W] == '0) ? 1 : int'(weight[r*WEIGHT_W+:WEIGHT_W]);
      chk_turns_all += chk_turns[r];
    end
  end

  // Count the advances that pass over a waiting requester, and the grants in a row that it
  // takes while others ask, from the last change of the weights
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < N; r++) begin
        chk_wait[r] <= 0;
        chk_run[r]  <= 0;
      end
      chk_weight_q <= weight;
    end else begin
      chk_weight_q <= weight;
      for (int r = 0; r < N; r++) begin
        logic others;
        others = (req & ~(N'(1) << r)) != '0;
        if (weight != chk_weight_q || !req[r] || (advance && grant[r])) chk_wait[r] <= 0;
        else if (advance) chk_wait[r] <= chk_wait[r] + 1;
        if (weight != chk_weight_q || (advance && req != '0 && !grant[r])) chk_run[r] <= 0;
        else if (advance && grant[r] && others) chk_run[r] <= chk_run[r] + 1;
        else if (advance && grant[r]) chk_run[r] <= 0;
      end
    end
  end

  // Grant exactly one requester while any asks, and name it by its index
  a_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      req != '0 |-> grant == (N'(1) << grant_idx) && req[grant_idx])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  for (genvar r = 0; r < N; r++) begin : g_requester
    // Grant a requester that stays asserted before the others have used their weights
    a_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_wait[r] <= chk_turns_all - chk_turns[r])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end

    // Keep the grant for at most the weight while others ask
    a_run :
    assert property (@(posedge clk) disable iff (!rst_n)
        advance && grant[r] && (req & ~(N'(1) << r)) != '0 |-> chk_run[r] < chk_turns[r])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

endmodule
