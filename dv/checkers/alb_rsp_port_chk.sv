// Response port checker

module alb_rsp_port_chk #(
    parameter int NCLI = 16,
    parameter int CLI_W = 4,
    parameter int PEND_N = 64,
    parameter int PEND_W = 6,
    parameter int CRED_W = 4,
    parameter int CRED_MAX = 15
) (
    input logic clk,
    input logic rst_n,
    input logic [PEND_N-1:0] rp_ready,
    input logic [PEND_N*CLI_W-1:0] rp_client,
    input logic rp_hold,
    input logic rp_pick_valid,
    input logic [PEND_W-1:0] rp_pick_entry,
    input logic [NCLI-1:0] cl_rsp_valid,
    input logic [NCLI-1:0] cl_rsp_credit
);

  logic [NCLI-1:0] chk_send;
  logic [NCLI-1:0] chk_send_q;
  logic [NCLI-1:0] chk_usable;
  int chk_credit[NCLI];

  always_comb begin
    chk_send = '0;
    if (rp_pick_valid) chk_send[rp_client[rp_pick_entry*CLI_W+:CLI_W]] = 1'b1;
  end

  // Count credits at the ports, ignoring a pulse above the maximum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NCLI; c++) chk_credit[c] <= 0;
      chk_usable <= '0;
      chk_send_q <= '0;
    end else begin
      chk_send_q <= chk_send;
      for (int c = 0; c < NCLI; c++) begin
        int next;
        next = chk_credit[c] + int'(cl_rsp_credit[c]) - int'(cl_rsp_valid[c]);
        chk_credit[c] <= (next > CRED_MAX) ? CRED_MAX : next;
        chk_usable[c] <= chk_credit[c] > int'(cl_rsp_valid[c]);
      end
    end
  end

  // Pick only a done entry, and none in a hold cycle
  a_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rp_pick_valid |-> rp_ready[rp_pick_entry])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_pick_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rp_pick_valid |-> !rp_hold)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Send the picked response to its client in the next cycle
  a_send :
  assert property (@(posedge clk) disable iff (!rst_n) cl_rsp_valid == chk_send_q)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Send a response only on a credit held in the cycle before, returned a cycle earlier still
  for (genvar c = 0; c < NCLI; c++) begin : g_client
    a_credit_used :
    assert property (@(posedge clk) disable iff (!rst_n) cl_rsp_valid[c] |-> chk_usable[c])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

endmodule
