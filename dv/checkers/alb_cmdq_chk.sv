// Command queue checker

module alb_cmdq_chk #(
    parameter int NCLI    = 16,
    parameter int SD_Q_N  = 4,
    parameter int AHEAD   = 2,
    parameter int WALK_N  = 16,
    parameter int WALK_W  = 4,
    parameter int PA_W    = 56,
    parameter int IDX_W   = 16,
    parameter int LOG2_W  = 5,
    parameter int DATA_W  = 128,
    parameter int CASCADE_CYCLES = 11,
    parameter int STRB_W  = 16,
    parameter int SCOPE_W = 3,
    parameter int CTXID_W = 16,
    parameter int ASID_W  = 16,
    parameter int VMID_W  = 14,
    parameter int VA_W    = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [PA_W-1:0] rg_cq_base,
    input logic [LOG2_W-1:0] rg_cq_log2,
    input logic [NCLI-1:0] rg_cq_client_en,
    input logic cq_ax_rd_valid,
    input logic ax_cq_rd_ready,
    input logic [PA_W-1:0] cq_ax_rd_addr,
    input logic ax_cq_r_valid,
    input logic ax_cq_r_last,
    input logic cq_ax_wr_valid,
    input logic ax_cq_wr_ready,
    input logic [PA_W-1:0] cq_ax_wr_addr,
    input logic cq_ax_wr_beats,
    input logic [2*STRB_W-1:0] cq_ax_wr_strb,
    input logic ax_cq_wr_done,
    input logic we_cq_amo_new,
    input logic [WALK_W-1:0] we_cq_amo_new_walk,
    input logic ax_cq_amo_done,
    input logic [WALK_W-1:0] ax_cq_amo_done_walk,
    input logic cq_inv_valid,
    input logic wc_busy,
    input logic cq_sd_arm,
    input logic cq_sd_push,
    input logic cq_sd_room,
    input logic cq_sd_idle,
    input logic cq_sync_ready,
    input logic cq_sync_wr,
    input logic cq_rg_cmd_irq,
    input logic [NCLI-1:0] cl_sd_valid,
    input logic [NCLI-1:0] cl_sd_ready,
    input logic [NCLI*SCOPE_W-1:0] cl_sd_scope,
    input logic [NCLI*CTXID_W-1:0] cl_sd_ctxid,
    input logic [NCLI*ASID_W-1:0] cl_sd_asid,
    input logic [NCLI*VMID_W-1:0] cl_sd_vmid,
    input logic [NCLI*VA_W-1:0] cl_sd_va,
    input logic [NCLI-1:0] cl_sd_ack,
    input logic [2:0] cq_state_q,
    input logic cq_pb_rel_valid,
    input logic [1:0] cq_pb_rel_kind
);

  // Model each client's queued shootdowns and owed acks from the ports
  // A client owes an ack for every shootdown whose handshake completed, whatever CLIENT_EN
  // does later. Disabling it drops only the shootdowns not yet on its port.
  int chk_queued[NCLI];
  int chk_owed[NCLI];
  logic [NCLI-1:0] chk_armed;
  logic [NCLI-1:0] chk_hs;
  logic [NCLI-1:0] chk_idle;
  logic [NCLI-1:0] chk_room;
  int chk_reads;
  logic [WALK_N-1:0] chk_amo_out;
  logic [WALK_N-1:0] chk_amo_owed;
  logic chk_applying;
  int unsigned chk_apply_age;
  logic chk_wr_owed;

  assign chk_hs = cl_sd_valid & cl_sd_ready;

  // Remember a shootdown held on its port, and the enables, from the cycle before
  logic [NCLI-1:0] chk_held_q;
  logic [NCLI-1:0] chk_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_held_q <= '0;
      chk_en_q   <= '0;
    end else begin
      chk_held_q <= cl_sd_valid & ~cl_sd_ready;
      chk_en_q   <= rg_cq_client_en;
    end
  end

  always_comb begin
    for (int c = 0; c < NCLI; c++) begin
      chk_idle[c] = !rg_cq_client_en[c] || (chk_queued[c] == 0 && chk_owed[c] == 0);
      chk_room[c] = !rg_cq_client_en[c] || (chk_queued[c] + chk_owed[c] < SD_Q_N);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_armed <= '0;
      for (int c = 0; c < NCLI; c++) begin
        chk_queued[c] <= 0;
        chk_owed[c]   <= 0;
      end
    end else begin
      for (int c = 0; c < NCLI; c++) begin
        if (!rg_cq_client_en[c]) begin
          chk_armed[c]  <= 1'b0;
          chk_queued[c] <= (cl_sd_valid[c] && !cl_sd_ready[c]) ? 1 : 0;
        end else begin
          if (cq_sd_arm) chk_armed[c] <= 1'b1;
          chk_queued[c] <= chk_queued[c] + int'(cq_sd_push && chk_armed[c]) - int'(chk_hs[c]);
        end
        chk_owed[c] <= chk_owed[c] + int'(chk_hs[c]) - int'(cl_sd_ack[c] && chk_owed[c] > 0);
      end
    end
  end

  // Count command reads in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reads <= 0;
    end else begin
      chk_reads <= chk_reads + int'(cq_ax_rd_valid && ax_cq_rd_ready) -
          int'(ax_cq_r_valid && ax_cq_r_last);
    end
  end

  // Collect the AtomicCompares created before each INVAL was applied
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_amo_out  <= '0;
      chk_amo_owed <= '0;
      chk_applying <= 1'b0;
      chk_apply_age <= 0;
    end else begin
      logic [WALK_N-1:0] set;
      logic [WALK_N-1:0] clr;
      set = we_cq_amo_new ? (WALK_N'(1) << we_cq_amo_new_walk) : '0;
      clr = ax_cq_amo_done ? (WALK_N'(1) << ax_cq_amo_done_walk) : '0;
      chk_amo_out <= (chk_amo_out & ~clr) | set;
      chk_amo_owed <= (chk_amo_owed & ~clr) | ((cq_inv_valid || chk_applying) ? set : '0) |
          ((cq_inv_valid || chk_applying) ? (chk_amo_out & ~clr) : '0);
      if (cq_inv_valid) chk_applying <= 1'b1;
      else if (cq_sd_push) chk_applying <= 1'b0;
      if (cq_inv_valid) chk_apply_age <= 1;
      else if (chk_applying) chk_apply_age <= chk_apply_age + 1;
    end
  end

  // Remember that a SYNC with a write owes its write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_wr_owed <= 1'b0;
    else if (cq_sync_ready && cq_sync_wr) chk_wr_owed <= 1'b1;
    else if (cq_ax_wr_valid && ax_cq_wr_ready) chk_wr_owed <= 1'b0;
  end

  for (genvar c = 0; c < NCLI; c++) begin : g_client
    // Hold valid and the shootdown fields until the handshake
    a_sd_stable :
    assert property (@(posedge clk) disable iff (!rst_n) (cl_sd_valid[c] && !cl_sd_ready[c]) |=>
        (cl_sd_valid[c] && $stable(
        cl_sd_scope[c*SCOPE_W+:SCOPE_W]
    ) && $stable(
        cl_sd_ctxid[c*CTXID_W+:CTXID_W]
    ) && $stable(
        cl_sd_asid[c*ASID_W+:ASID_W]
    ) && $stable(
        cl_sd_vmid[c*VMID_W+:VMID_W]
    ) && $stable(
        cl_sd_va[c*VA_W+:VA_W]
    )))
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end

    // At most four shootdowns queued or awaiting an ack, also across a disable
    a_sd_depth :
    assert property (@(posedge clk) disable iff (!rst_n) (chk_queued[c] + chk_owed[c] <= SD_Q_N))
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end

    // A shootdown is sent only for a queued INVAL
    a_sd_queued :
    assert property (@(posedge clk) disable iff (!rst_n) cl_sd_valid[c] |-> chk_queued[c] > 0)
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end

    // Present a new shootdown only to a client enabled in the cycle before
    a_sd_new_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        (cl_sd_valid[c] && !chk_held_q[c]) |-> chk_en_q[c])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end

    // Complete no SYNC while an enabled client owes an ack, also one from before a disable
    a_sync_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        (cq_sync_ready && rg_cq_client_en[c]) |-> chk_owed[c] == 0)
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

  // Broadcast an INVAL for one cycle; the walk cache reports its cascade from the next
  a_inv_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cq_inv_valid |=> !cq_inv_valid)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_inv_wc_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cq_inv_valid |=> wc_busy)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Queue shootdowns only once the INVAL is applied, the cascade included, which the walk cache
  // reports or which has ended by CASCADE_CYCLES after the application
  a_push_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_sd_push |-> (chk_applying && !cq_inv_valid && (!wc_busy || chk_apply_age >= CASCADE_CYCLES)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Apply an INVAL within CASCADE_CYCLES, however busy other invalidations keep the walk cache
  a_apply_bound :
  assert property (@(posedge clk) disable iff (!rst_n) chk_applying |-> chk_apply_age <= CASCADE_CYCLES)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Count exactly the shootdowns sent and the acks taken, so an ack with none outstanding is ignored
  a_sd_idle_count :
  assert property (@(posedge clk) disable iff (!rst_n) cq_sd_idle == (&chk_idle))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_sd_room_count :
  assert property (@(posedge clk) disable iff (!rst_n) cq_sd_room == (&chk_room))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Complete a SYNC only after every ack and every owed AtomicCompare
  a_sync_acks :
  assert property (@(posedge clk) disable iff (!rst_n) cq_sync_ready |-> (&chk_idle))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  // One AtomicCompare per walk, from its creation to its response
  a_amo_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      we_cq_amo_new |-> !chk_amo_out[we_cq_amo_new_walk] ||
      (ax_cq_amo_done && (ax_cq_amo_done_walk == we_cq_amo_new_walk)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_amo_done_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      ax_cq_amo_done |-> chk_amo_out[ax_cq_amo_done_walk])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  a_sync_amo :
  assert property (@(posedge clk) disable iff (!rst_n) cq_sync_ready |-> chk_amo_owed == '0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_sync_order :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(cq_ax_wr_valid) |-> chk_wr_owed)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_irq_after_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_rg_cmd_irq |-> (ax_cq_wr_done || (cq_sync_ready && !cq_sync_wr)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Fetch whole lines of the ring, at most two at a time
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (cq_ax_rd_valid && !ax_cq_rd_ready) |=>
      (cq_ax_rd_valid && $stable(
      cq_ax_rd_addr
  )))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_rd_line :
  assert property (@(posedge clk) disable iff (!rst_n) cq_ax_rd_valid |->
      (cq_ax_rd_addr[5:0] == 6'd0 && cq_ax_rd_addr >= rg_cq_base &&
       cq_ax_rd_addr < rg_cq_base + (PA_W'(16) << rg_cq_log2)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_rd_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) chk_reads <= AHEAD)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Write one beat with the four strobes of the completion word
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (cq_ax_wr_valid && !ax_cq_wr_ready) |=>
      (cq_ax_wr_valid && $stable(
      cq_ax_wr_addr
  )))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_wr_shape :
  assert property (@(posedge clk) disable iff (!rst_n) cq_ax_wr_valid |->
      (!cq_ax_wr_beats && cq_ax_wr_strb[2*STRB_W-1:STRB_W] == '0 &&
       cq_ax_wr_strb[STRB_W-1:0] == (STRB_W'(4'hF) << (4 * cq_ax_wr_addr[3:2]))))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Outputs quiet in reset, from the second edge on, since the first may see the state before it
  logic in_reset_q = 1'b0;

  always_ff @(posedge clk) in_reset_q <= !rst_n;

  a_reset_quiet :
  assert property (@(posedge clk) (!rst_n && in_reset_q) |->
      (cl_sd_valid == '0 && !cq_ax_rd_valid && !cq_ax_wr_valid && !cq_inv_valid &&
       !cq_pb_rel_valid))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Release a stalled entry with a one-cycle pulse of a known kind, and send no shootdown for it
  a_rel_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cq_pb_rel_valid |=> !cq_pb_rel_valid)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_rel_kind :
  assert property (@(posedge clk) disable iff (!rst_n) cq_pb_rel_valid |-> (cq_pb_rel_kind <= 2'd2))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_rel_no_inval :
  assert property (@(posedge clk) disable iff (!rst_n) cq_pb_rel_valid |->
      (!cq_inv_valid && !cq_sd_arm && !cq_sd_push))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Releases of each kind
  c_rel_retry :
  cover property (@(posedge clk) disable iff (!rst_n) cq_pb_rel_valid && cq_pb_rel_kind == 2'd0);
  c_rel_abort :
  cover property (@(posedge clk) disable iff (!rst_n) cq_pb_rel_valid && cq_pb_rel_kind == 2'd1);
  c_rel_term :
  cover property (@(posedge clk) disable iff (!rst_n) cq_pb_rel_valid && cq_pb_rel_kind == 2'd2);

  // SYNC waiting while a client holds off a shootdown
  localparam logic [2:0] CQ_SYNC_WAIT = 3'd3;

  c_sync_client_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
    cq_state_q == CQ_SYNC_WAIT && (cl_sd_valid & ~cl_sd_ready & rg_cq_client_en) != '0);

endmodule
