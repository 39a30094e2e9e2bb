// Request intake checker

module alb_intake_chk #(
    parameter int NCLI   = 16,
    parameter int CLI_W  = 4,
    parameter int CRED_W = 4,
    parameter int TAG_W  = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NCLI-1:0] cl_req_valid,
    input logic [NCLI-1:0] cl_req_ready,
    input logic [NCLI*TAG_W-1:0] cl_req_tag,
    input logic [NCLI*CRED_W-1:0] rg_in_limit,
    input logic in_pb_valid,
    input logic [CLI_W-1:0] in_pb_client,
    input logic [TAG_W-1:0] in_pb_tag,
    input logic pb_in_full,
    input logic [NCLI-1:0] pb_in_rsp_sent
);

  logic [NCLI-1:0] chk_accept;
  logic [NCLI-1:0] chk_accept_q;
  logic [TAG_W-1:0] chk_tag_q;
  int chk_out[NCLI];

  assign chk_accept = cl_req_valid & cl_req_ready;

  // Count outstanding requests per client, from the ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NCLI; c++) chk_out[c] <= 0;
      chk_accept_q <= '0;
      chk_tag_q <= '0;
    end else begin
      chk_accept_q <= chk_accept;
      for (int c = 0; c < NCLI; c++) begin
        if (chk_accept[c]) chk_tag_q <= cl_req_tag[c*TAG_W+:TAG_W];
      end
      for (int c = 0; c < NCLI; c++) begin
        chk_out[c] <= chk_out[c] + int'(chk_accept[c]) - int'(pb_in_rsp_sent[c]);
      end
    end
  end

  // One acceptance a cycle, never while full
  a_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chk_accept))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) pb_in_full |-> chk_accept == '0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // The accepted request appears registered
  a_reg_valid :
  assert property (@(posedge clk) disable iff (!rst_n) in_pb_valid == $past(|chk_accept))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_reg_client :
  assert property (@(posedge clk) disable iff (!rst_n) in_pb_valid |-> chk_accept_q[in_pb_client])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_reg_tag :
  assert property (@(posedge clk) disable iff (!rst_n) in_pb_valid |-> in_pb_tag == chk_tag_q)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Take a request in every cycle in which some client may send one, from the second edge
  // after reset
  logic chk_live_q;
  logic [NCLI-1:0] chk_eligible;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  always_comb begin
    for (int c = 0; c < NCLI; c++) begin
      chk_eligible[c] = cl_req_valid[c] && chk_out[c] < int'(rg_in_limit[c*CRED_W+:CRED_W]);
    end
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_live_q && !pb_in_full && chk_eligible != '0 |-> chk_accept != '0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Outstanding requests stay within limits
  for (genvar c = 0; c < NCLI; c++) begin : g_client
    a_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_accept[c] |-> chk_out[c] < int'(rg_in_limit[c*CRED_W+:CRED_W]))
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
    a_sent :
    assert property (@(posedge clk) disable iff (!rst_n) pb_in_rsp_sent[c] |-> chk_out[c] > 0)
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

endmodule
