// Request intake checker

module alb_intake_chk #(
    parameter int NCLI     = 16,
    parameter int CLI_W    = 4,
    parameter int CRED_W   = 4,
    parameter int WEIGHT_W = 4,
    parameter int TAG_W    = 8,
    parameter int PEND_N   = 64,
    parameter int PEND_W   = 6,
    parameter int SHARED   = 48
) (
    input logic clk,
    input logic rst_n,
    input logic [NCLI-1:0] cl_req_valid,
    input logic [NCLI-1:0] cl_req_ready,
    input logic [NCLI*TAG_W-1:0] cl_req_tag,
    input logic [NCLI*CRED_W-1:0] rg_in_limit,
    input logic [NCLI*WEIGHT_W-1:0] rg_in_weight,
    input logic in_pb_valid,
    input logic [CLI_W-1:0] in_pb_client,
    input logic [TAG_W-1:0] in_pb_tag,
    input logic pb_in_full,
    input logic [NCLI-1:0] pb_in_rsp_sent,
    input logic [PEND_W-1:0] shared_q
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

  // Count the requests outstanding, those beyond each client's first, and the entries held
  int chk_total;
  int chk_shared;
  int chk_shared_freed;
  int chk_held;

  always_comb begin
    chk_total = 0;
    chk_shared = 0;
    chk_shared_freed = 0;
    chk_held = -int'(in_pb_valid);
    for (int c = 0; c < NCLI; c++) begin
      chk_total += chk_out[c];
      if (chk_out[c] > 1) chk_shared += chk_out[c] - 1;
      if (chk_out[c] > 1 && pb_in_rsp_sent[c]) chk_shared_freed++;
      chk_held += chk_out[c] - int'(pb_in_rsp_sent[c]);
    end
  end

  // One acceptance a cycle, and never more outstanding than the pending buffer holds
  a_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chk_accept))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) chk_total <= PEND_N)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // The full flag rises only with at most one entry free, which ties the entries counted here
  // to those of the pending buffer
  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) pb_in_full |-> chk_held >= PEND_N - 1)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Count the requests beyond each client's first, at most the shared entries
  a_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(shared_q) == chk_shared && chk_shared <= SHARED)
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

  // A request takes a shared entry unless its client has none outstanding after this cycle's
  // response
  always_comb begin
    for (int c = 0; c < NCLI; c++) begin
      logic takes_shared;
      takes_shared = chk_out[c] > 1 || (chk_out[c] == 1 && !pb_in_rsp_sent[c]);
      chk_eligible[c] = cl_req_valid[c] && chk_out[c] < int'(rg_in_limit[c*CRED_W+:CRED_W])
          && (!takes_shared || chk_shared - chk_shared_freed < SHARED);
    end
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_live_q && chk_eligible != '0 |-> chk_accept != '0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Count the turns of the weighted round-robin, a weight of 0 counting as 1
  int chk_turns[NCLI];
  int chk_turns_all;
  int chk_first_wait[NCLI];
  logic [NCLI*WEIGHT_W-1:0] chk_weight_q;

  always_comb begin
    chk_turns_all = 0;
    for (int c = 0; c < NCLI; c++) begin
      chk_turns[c] = (rg_in_weight[c*WEIGHT_W+:WEIGHT_W] == '0) ? 1
          : int'(rg_in_weight[c*WEIGHT_W+:WEIGHT_W]);
      chk_turns_all += chk_turns[c];
    end
  end

  // Count the cycles that a first request waits, from the last change of the weights
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NCLI; c++) chk_first_wait[c] <= 0;
      chk_weight_q <= rg_in_weight;
    end else begin
      chk_weight_q <= rg_in_weight;
      for (int c = 0; c < NCLI; c++) begin
        if (rg_in_weight != chk_weight_q || !chk_live_q || !cl_req_valid[c] || chk_out[c] != 0
            || rg_in_limit[c*CRED_W+:CRED_W] == '0 || chk_accept[c]) begin
          chk_first_wait[c] <= 0;
        end else begin
          chk_first_wait[c] <= chk_first_wait[c] + 1;
        end
      end
    end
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

    // A client with none outstanding finds an entry free, and loses only to another client's
    // acceptance, for at most the other clients' turns
    a_first_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        cl_req_valid[c] && chk_out[c] == 0 && rg_in_limit[c*CRED_W+:CRED_W] != '0
        |-> chk_total < PEND_N)
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
    a_first_refused :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_live_q && cl_req_valid[c] && chk_out[c] == 0 && rg_in_limit[c*CRED_W+:CRED_W] != '0
        && !chk_accept[c] |-> chk_accept != '0)
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
    a_first_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_first_wait[c] <= chk_turns_all - chk_turns[c])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

endmodule
