// Round-robin tree checker

module alb_rr_tree_chk #(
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

  int chk_wait[N];

  // Count the advances that pass over each waiting requester
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < N; r++) chk_wait[r] <= 0;
    end else begin
      for (int r = 0; r < N; r++) begin
        if (!req[r] || (advance && grant_valid && int'(grant_idx) == r)) chk_wait[r] <= 0;
        else if (advance) chk_wait[r] <= chk_wait[r] + 1;
      end
    end
  end

  // Grant exactly while some requester asks, and only a requester
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (req != '0))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_requester :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> req[grant_idx])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Grant a requester that stays asserted within N - 1 advances of others
  for (genvar r = 0; r < N; r++) begin : g_requester
    a_wait :
    assert property (@(posedge clk) disable iff (!rst_n) chk_wait[r] < N)
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

endmodule
