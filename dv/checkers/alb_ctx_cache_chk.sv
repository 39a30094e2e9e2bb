// Context cache checker

module alb_ctx_cache_chk #(
    parameter int CC_N = 64,
    parameter int FETCH_N = 4,
    parameter int CTXID_W = 16,
    parameter int PEND_W = 6,
    parameter int PA_W = 56,
    parameter int RD_TAG_W = 5,
    parameter int CTXB_W = 200,
    parameter int MISS_BOUND = 20000,
    parameter int RESV_BOUND = 20000
) (
    input logic clk,
    input logic rst_n,
    input logic pb_cc_lk_valid,
    input logic cc_pb_lk_ready,
    input logic [CTXID_W-1:0] pb_cc_lk_ctxid,
    input logic [PEND_W-1:0] pb_cc_lk_entry,
    input logic cc_pb_lk_rsp_valid,
    input logic [PEND_W-1:0] cc_pb_lk_rsp_entry,
    input logic [1:0] cc_pb_lk_rsp_status,
    input logic cc_pb_fill_valid,
    input logic [CTXID_W-1:0] cc_pb_fill_ctxid,
    input logic cc_pb_fill_fault,
    input logic cc_pb_fill_retry,
    input logic [CTXB_W-1:0] cc_pb_fill_ctx,
    input logic cc_install,
    input logic [CTXB_W-1:0] cc_install_data,
    input logic cc_ax_rd_valid,
    input logic ax_cc_rd_ready,
    input logic [PA_W-1:0] cc_ax_rd_addr,
    input logic [RD_TAG_W-1:0] cc_ax_rd_tag,
    input logic ax_cc_r_valid,
    input logic [RD_TAG_W-1:0] ax_cc_r_tag,
    input logic ax_cc_r_last,
    input logic [CC_N-1:0] cc_valid,
    input logic [CTXID_W-1:0] cc_tag[CC_N],
    input logic [1:0] cc_slot_state[FETCH_N],
    input logic [CTXID_W-1:0] cc_slot_ctxid[FETCH_N],
    input logic cc_resv_valid_q,
    input logic [CTXID_W-1:0] cc_resv_ctxid_q,
    input logic cc_needs_slot_s1,
    input logic [CTXID_W-1:0] cc_ctxid_s1,
    input logic cc_free_any,
    input logic cc_alloc_s1,
    input logic cc_r_done,
    input logic cc_r_poisoned
);

  localparam logic [1:0] ST_MISS = 2'd1;
  localparam logic [1:0] SLOT_IDLE = 2'd0;

  logic lk_fire;
  logic rd_fire;
  logic r_done;
  logic dup_entry;
  logic dup_slot;
  logic dup_read;
  logic read_busy;
  logic miss_slot;
  logic miss_overdue;
  int reads_out;
  bit read_out[1<<RD_TAG_W];
  logic [PA_W-1:0] read_addr[1<<RD_TAG_W];
  logic [CTXID_W-1:0] lk_ctxid_d1;
  logic [CTXID_W-1:0] lk_ctxid_d2;
  longint cycle;
  int resv_age;
  longint miss_time[$];
  logic [CTXID_W-1:0] miss_ctxid[$];

  assign lk_fire = pb_cc_lk_valid && cc_pb_lk_ready;
  assign rd_fire = cc_ax_rd_valid && ax_cc_rd_ready;
  assign r_done  = ax_cc_r_valid && ax_cc_r_last;

  // Find duplicate entries and slots
  always_comb begin
    dup_entry = 1'b0;
    for (int i = 0; i < CC_N; i++) begin
      for (int j = i + 1; j < CC_N; j++) begin
        if (cc_valid[i] && cc_valid[j] && (cc_tag[i] == cc_tag[j])) dup_entry = 1'b1;
      end
    end
    dup_slot = 1'b0;
    for (int i = 0; i < FETCH_N; i++) begin
      for (int j = i + 1; j < FETCH_N; j++) begin
        if ((cc_slot_state[i] != SLOT_IDLE) && (cc_slot_state[j] != SLOT_IDLE) &&
            (cc_slot_ctxid[i] == cc_slot_ctxid[j]))
          dup_slot = 1'b1;
      end
    end
  end

  // Find the fetch that a MISS answer waits for
  always_comb begin
    miss_slot = 1'b0;
    for (int i = 0; i < FETCH_N; i++) begin
      if ((cc_slot_state[i] != SLOT_IDLE) && (cc_slot_ctxid[i] == lk_ctxid_d2)) miss_slot = 1'b1;
    end
  end

  // Compare a new read with the reads outstanding
  always_comb begin
    dup_read  = 1'b0;
    read_busy = read_out[cc_ax_rd_tag];
    for (int t = 0; t < (1 << RD_TAG_W); t++) begin
      if (read_out[t] && (read_addr[t] == cc_ax_rd_addr)) dup_read = 1'b1;
    end
  end

  // Track reads and lookups
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_out <= 0;
      for (int t = 0; t < (1 << RD_TAG_W); t++) read_out[t] <= 1'b0;
      lk_ctxid_d1 <= '0;
      lk_ctxid_d2 <= '0;
      cycle <= 0;
      resv_age <= 0;
      miss_time.delete();
      miss_ctxid.delete();
    end else begin
      cycle <= cycle + 1;
      resv_age <= cc_resv_valid_q ? resv_age + 1 : 0;
      lk_ctxid_d1 <= pb_cc_lk_ctxid;
      lk_ctxid_d2 <= lk_ctxid_d1;
      if (r_done) read_out[ax_cc_r_tag] <= 1'b0;
      if (rd_fire) begin
        read_out[cc_ax_rd_tag]  <= 1'b1;
        read_addr[cc_ax_rd_tag] <= cc_ax_rd_addr;
      end
      reads_out <= reads_out + int'(rd_fire) - int'(r_done);

      // Release every MISS answered before this notice
      if (cc_pb_fill_valid) begin
        for (int k = miss_ctxid.size() - 1; k >= 0; k--) begin
          if (miss_ctxid[k] == cc_pb_fill_ctxid) begin
            miss_ctxid.delete(k);
            miss_time.delete(k);
          end
        end
      end
      if (cc_pb_lk_rsp_valid && (cc_pb_lk_rsp_status == ST_MISS)) begin
        miss_ctxid.push_back(lk_ctxid_d2);
        miss_time.push_back(cycle);
      end
    end
  end

  always_comb begin
    miss_overdue = 1'b0;
    if (miss_time.size() != 0) miss_overdue = (cycle - miss_time[0] > MISS_BOUND);
  end

  // Answer exactly two cycles after the lookup
  a_rsp_after_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    lk_fire |-> ##2 (cc_pb_lk_rsp_valid && (cc_pb_lk_rsp_entry == $past(
      pb_cc_lk_entry, 2
  ))))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  a_rsp_needs_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) cc_pb_lk_rsp_valid |-> $past(lk_fire, 2))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Fetches in flight
  a_fetch_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads_out <= FETCH_N)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  a_fetch_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> !read_busy)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  a_fetch_line_once :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> !dup_read)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  a_fetch_ctxid_once :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_slot)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ax_cc_r_valid |-> read_out[ax_cc_r_tag])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // One valid entry per context ID
  a_entry_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_entry)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Every MISS gets a later fill notice
  a_miss_notice :
  assert property (@(posedge clk) disable iff (!rst_n) !miss_overdue)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  a_miss_has_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cc_pb_lk_rsp_valid && (cc_pb_lk_rsp_status == ST_MISS)) |-> miss_slot)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // The notice of an install carries the installed bundle
  a_fill_bundle :
  assert property (@(posedge clk) disable iff (!rst_n)
    cc_install |=> (cc_pb_fill_valid && !cc_pb_fill_fault && (cc_pb_fill_ctx == $past(
      cc_install_data
  ))))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  a_stable_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cc_ax_rd_valid && !ax_cc_rd_ready) |=> (cc_ax_rd_valid && $stable(
      cc_ax_rd_addr
  ) && $stable(
      cc_ax_rd_tag
  )))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A held reservation lets only its own context allocate
  a_resv_alloc_own :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cc_alloc_s1 && cc_resv_valid_q) |-> (cc_ctxid_s1 == cc_resv_ctxid_q))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  a_resv_served :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cc_needs_slot_s1 && cc_free_any && cc_resv_valid_q && (cc_ctxid_s1 == cc_resv_ctxid_q)) |->
      cc_alloc_s1)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // The reserved context comes back to lookup and clears the reservation
  a_resv_bound :
  assert property (@(posedge clk) disable iff (!rst_n) resv_age < RESV_BOUND)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A poisoned fetch gives its slot up exactly while a reservation is held
  a_give_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cc_r_done && cc_r_poisoned && cc_resv_valid_q) |=> (cc_pb_fill_valid && cc_pb_fill_retry))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  a_retry_notice :
  assert property (@(posedge clk) disable iff (!rst_n)
    cc_pb_fill_retry |-> (cc_pb_fill_valid && !cc_pb_fill_fault && $past(
      cc_resv_valid_q
  ) && $past(
      cc_r_done && cc_r_poisoned
  )))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  final begin
    if (miss_ctxid.size() != 0) begin
      $error("alb_ctx_cache_chk: %0d MISS answers without a fill notice at the end",
             miss_ctxid.size());
    end
  end

endmodule
