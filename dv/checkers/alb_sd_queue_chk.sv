// Shootdown queue checker

module alb_sd_queue_chk #(
    parameter int NCLI = 16,
    parameter int SCOPE_W = 3,
    parameter int CTXID_W = 16,
    parameter int ASID_W = 16,
    parameter int VMID_W = 14,
    parameter int VA_W = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [NCLI-1:0] client_en,
    input logic sd_arm,
    input logic sd_push,
    input logic [SCOPE_W-1:0] push_scope,
    input logic [CTXID_W-1:0] push_ctxid,
    input logic [ASID_W-1:0] push_asid,
    input logic [VMID_W-1:0] push_vmid,
    input logic [VA_W-1:0] push_va,
    input logic [NCLI-1:0] sd_valid,
    input logic [NCLI-1:0] sd_ready,
    input logic [NCLI*SCOPE_W-1:0] sd_scope,
    input logic [NCLI*CTXID_W-1:0] sd_ctxid,
    input logic [NCLI*ASID_W-1:0] sd_asid,
    input logic [NCLI*VMID_W-1:0] sd_vmid,
    input logic [NCLI*VA_W-1:0] sd_va
);

  localparam int SD_W = SCOPE_W + CTXID_W + ASID_W + VMID_W + VA_W;

  typedef logic [SD_W-1:0] fields_t;

  fields_t chk_q[NCLI][$];
  fields_t chk_front[NCLI];
  fields_t chk_port[NCLI];
  int chk_queued[NCLI];
  logic chk_push_q;
  logic [NCLI-1:0] chk_armed_q;
  logic [NCLI-1:0] chk_hs;

  assign chk_hs = sd_valid & sd_ready;

  always_comb begin
    for (int c = 0; c < NCLI; c++) begin
      chk_port[c] = {
        sd_scope[c*SCOPE_W+:SCOPE_W],
        sd_ctxid[c*CTXID_W+:CTXID_W],
        sd_asid[c*ASID_W+:ASID_W],
        sd_vmid[c*VMID_W+:VMID_W],
        sd_va[c*VA_W+:VA_W]
      };
      chk_front[c] = (chk_q[c].size() != 0) ? chk_q[c][0] : '0;
      chk_queued[c] = chk_q[c].size();
    end
  end

  // Keep every client's INVALs in push order from its first arm after an enable; a disabled
  // client keeps only the one on its port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NCLI; c++) chk_q[c].delete();
      chk_push_q <= 1'b0;
      chk_armed_q <= '0;
    end else begin
      chk_push_q <= sd_push;
      chk_armed_q <= client_en & (chk_armed_q | {NCLI{sd_arm}});
      for (int c = 0; c < NCLI; c++) begin
        if (chk_hs[c] && chk_q[c].size() != 0) void'(chk_q[c].pop_front());
        if (!client_en[c]) begin
          while (chk_q[c].size() > ((sd_valid[c] && !sd_ready[c]) ? 1 : 0)) void'(chk_q[c].pop_back());
        end else if (sd_push && chk_armed_q[c]) begin
          chk_q[c].push_back({push_scope, push_ctxid, push_asid, push_vmid, push_va});
        end
      end
    end
  end

  for (genvar c = 0; c < NCLI; c++) begin : g_client
    // Send every INVAL in push order with its fields unchanged
    a_order :
    assert property (@(posedge clk) disable iff (!rst_n) sd_valid[c] |-> chk_port[c] == chk_front[c])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end

    // Present every INVAL queued for a cycle, so none is lost
    a_present :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_en[c] && chk_queued[c] > int'(chk_push_q) |-> sd_valid[c])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

endmodule
