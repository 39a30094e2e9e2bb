// Fault queue

module alb_faultq (
    clk,
    rst_n,
    pb_fq_rec_valid,
    pb_fq_rec_client,
    pb_fq_rec_tag,
    pb_fq_rec_ctxid,
    pb_fq_rec_va,
    pb_fq_rec_acc,
    pb_fq_rec_cause,
    pb_fq_rec_level,
    pb_fq_rec_s2,
    pb_fq_rec_gpa,
    pb_fq_rec_addr,
    pb_fq_rec_prq,
    pb_fq_rec_stag,
    pb_fq_prq_ovf,
    fq_pb_prq_room,
    fq_pb_prq_err_valid,
    fq_pb_prq_err_stag,
    rg_fq_base,
    rg_fq_log2,
    rg_fq_head,
    rg_fq_en,
    rg_fq_ring_clr,
    fq_rg_tail,
    fq_rg_ovf,
    fq_rg_err,
    rg_prq_base,
    rg_prq_log2,
    rg_prq_head,
    rg_prq_en,
    rg_prq_ring_clr,
    fq_rg_prq_tail,
    fq_rg_prq_ovf,
    fq_rg_prq_err,
    fq_rg_prq_busy,
    fq_ax_wr_valid,
    ax_fq_wr_ready,
    fq_ax_wr_addr,
    fq_ax_wr_data,
    fq_ax_wr_beats,
    fq_ax_wr_strb,
    ax_fq_wr_done,
    ax_fq_wr_err
);

  // Shared definitions, of which this unit uses a part
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Queue of record writes, from acceptance to the write's B
  // Keep the records in flops, because 16 records of 205 bits are below the RAM threshold.
  localparam FQ_N = 16;
  localparam FQ_W = 4;
  localparam FQ_N_LESS1 = FQ_N - 1;
  localparam FQ_STAG_PAD_W = ALB_FR_VA_LO - ALB_FR_STAG_LO - ALB_STAG_W;

  // Ring index arithmetic, one bit wider to compare occupancy with the ring size
  localparam FQ_IDX_W = ALB_RING_IDX_W;
  localparam FQ_REC_SHIFT = 5;
  localparam FQ_GPA_PAD_W = ALB_FR_GPA_HI - ALB_FR_GPA_LO + 1 - ALB_GPA_W;
  localparam FQ_ADDR_PAD_W = ALB_FR_ADDR_HI - ALB_FR_ADDR_LO + 1 - ALB_PA_W;

  input wire clk;
  input wire rst_n;

  // Records from the response path
  input wire pb_fq_rec_valid;
  input wire [ALB_CLI_W-1:0] pb_fq_rec_client;
  input wire [ALB_TAG_W-1:0] pb_fq_rec_tag;
  input wire [ALB_CTXID_W-1:0] pb_fq_rec_ctxid;
  // The page offset is zero in the record
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_VA_W-1:0] pb_fq_rec_va;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_ACC_W-1:0] pb_fq_rec_acc;
  input wire [ALB_FAULT_W-1:0] pb_fq_rec_cause;
  input wire [ALB_LEVEL_W-1:0] pb_fq_rec_level;
  input wire pb_fq_rec_s2;
  input wire [ALB_GPA_W-1:0] pb_fq_rec_gpa;
  input wire [ALB_PA_W-1:0] pb_fq_rec_addr;
  input wire pb_fq_rec_prq;
  input wire [ALB_STAG_W-1:0] pb_fq_rec_stag;
  input wire pb_fq_prq_ovf;

  // Page-request room and write errors, to the pending buffer
  output wire fq_pb_prq_room;
  output reg fq_pb_prq_err_valid;
  output reg [ALB_STAG_W-1:0] fq_pb_prq_err_stag;

  // Registers
  input wire [ALB_PA_W-1:0] rg_fq_base;
  input wire [ALB_RING_LOG2_W-1:0] rg_fq_log2;
  input wire [FQ_IDX_W-1:0] rg_fq_head;
  input wire rg_fq_en;
  input wire rg_fq_ring_clr;
  output wire [FQ_IDX_W-1:0] fq_rg_tail;
  output reg fq_rg_ovf;
  output reg fq_rg_err;
  input wire [ALB_PA_W-1:0] rg_prq_base;
  input wire [ALB_RING_LOG2_W-1:0] rg_prq_log2;
  input wire [FQ_IDX_W-1:0] rg_prq_head;
  input wire rg_prq_en;
  input wire rg_prq_ring_clr;
  output wire [FQ_IDX_W-1:0] fq_rg_prq_tail;
  output reg fq_rg_prq_ovf;
  output reg fq_rg_prq_err;
  output wire fq_rg_prq_busy;

  // Plain write port of the memory master
  output reg fq_ax_wr_valid;
  input wire ax_fq_wr_ready;
  output reg [ALB_PA_W-1:0] fq_ax_wr_addr;
  output wire [ALB_WR_BEATS_MAX*ALB_AXI_DATA_W-1:0] fq_ax_wr_data;
  output wire fq_ax_wr_beats;
  output wire [ALB_WR_BEATS_MAX*ALB_AXI_STRB_W-1:0] fq_ax_wr_strb;
  input wire ax_fq_wr_done;
  input wire ax_fq_wr_err;

  // Arriving record
  reg in_valid_q;
  reg in_prq_q;
  reg [ALB_STAG_W-1:0] in_stag_q;
  reg [ALB_CLI_W-1:0] in_client_q;
  reg [ALB_TAG_W-1:0] in_tag_q;
  reg [ALB_CTXID_W-1:0] in_ctxid_q;
  reg [ALB_VPN_W-1:0] in_vpn_q;
  reg [ALB_ACC_W-1:0] in_acc_q;
  reg [ALB_FAULT_W-1:0] in_cause_q;
  reg [ALB_LEVEL_W-1:0] in_level_q;
  reg in_s2_q;
  reg [ALB_GPA_W-1:0] in_gpa_q;
  reg [ALB_PA_W-1:0] in_addr_q;

  // Record storage
  reg [ALB_STAG_W-1:0] q_stag[0:FQ_N-1];
  reg [ALB_CLI_W-1:0] q_client[0:FQ_N-1];
  reg [ALB_TAG_W-1:0] q_tag[0:FQ_N-1];
  reg [ALB_CTXID_W-1:0] q_ctxid[0:FQ_N-1];
  reg [ALB_VPN_W-1:0] q_vpn[0:FQ_N-1];
  reg [ALB_ACC_W-1:0] q_acc[0:FQ_N-1];
  reg [ALB_FAULT_W-1:0] q_cause[0:FQ_N-1];
  reg [ALB_LEVEL_W-1:0] q_level[0:FQ_N-1];
  reg q_s2[0:FQ_N-1];
  reg [ALB_GPA_W-1:0] q_gpa[0:FQ_N-1];
  reg [ALB_PA_W-1:0] q_addr[0:FQ_N-1];

  // Place flags: holds a live record, page-request ring, write issued and owed
  reg [FQ_N-1:0] ent_live_q;
  reg [FQ_N-1:0] ent_prq_q;
  reg [FQ_N-1:0] ent_iss_q;
  reg [FQ_N-1:0] ent_live_d;
  reg [FQ_N-1:0] ent_prq_d;
  reg [FQ_N-1:0] ent_iss_d;
  wire [FQ_N-1:0] ent_kill;
  wire [FQ_N-1:0] ent_free;
  wire [FQ_N-1:0] take_mask;
  wire [FQ_N-1:0] load_mask;
  wire [FQ_N-1:0] retire_mask;

  // Age of the places: bit j of row i is set when place j holds an older record
  reg [FQ_N*FQ_N-1:0] ent_age_q;
  reg [FQ_N*FQ_N-1:0] ent_age_d;

  // Places in use, the place for the next record and the oldest record not loaded
  reg [FQ_W:0] places_q;
  reg [FQ_W-1:0] alloc_slot_q;
  reg pick_valid_q;
  reg [FQ_W-1:0] pick_slot_q;
  reg [FQ_W:0] places_d;
  reg [FQ_W-1:0] alloc_slot_d;
  reg pick_valid_d;
  reg [FQ_W-1:0] pick_slot_d;
  reg pick_prq_d;
  reg pick_prq_q;
  reg [FQ_N-1:0] pick_ready;
  reg [FQ_N-1:0] pick_oldest;
  wire q_full;

  // Writes owed a B response, in issue order: place, ring and dropped flag
  reg [FQ_W-1:0] bq_slot[0:FQ_N-1];
  reg [FQ_N-1:0] bq_prq_q;
  reg [FQ_N-1:0] bq_drop_q;
  reg [FQ_N-1:0] bq_drop_d;
  reg [FQ_W:0] bq_wr_q;
  reg [FQ_W:0] bq_rd_q;
  wire [FQ_W:0] bq_wr_d;
  wire [FQ_W:0] bq_rd_d;
  wire [FQ_W:0] bq_count;
  wire [FQ_W-1:0] bq_head;
  wire [FQ_N-1:0] bq_push_mask;

  // B responses owed for writes issued before the page-request ring was turned off
  reg prq_en_q;
  reg [FQ_W:0] drain_q;

  // Fault ring state
  reg [FQ_IDX_W-1:0] tail_q;
  reg [FQ_IDX_W-1:0] idx_q;
  reg [FQ_IDX_W-1:0] tail_d;
  reg [FQ_IDX_W-1:0] idx_d;
  wire [FQ_IDX_W-1:0] ring_mask;
  wire [FQ_IDX_W-1:0] ring_used;
  wire [FQ_W:0] ring_queued;
  wire ring_full;

  // Page-request ring state
  reg [FQ_IDX_W-1:0] prq_tail_q;
  reg [FQ_IDX_W-1:0] prq_idx_q;
  reg [FQ_IDX_W-1:0] prq_tail_d;
  reg [FQ_IDX_W-1:0] prq_idx_d;
  wire [FQ_IDX_W-1:0] prq_mask;
  wire [FQ_IDX_W-1:0] prq_used;
  wire [FQ_W:0] prq_queued;
  wire prq_full;
  wire [FQ_IDX_W:0] prq_claimed;
  wire room_place;
  wire room_slot;

  // Write stage
  reg out_prq_q;
  reg [ALB_STAG_W-1:0] out_stag_q;
  reg [ALB_CLI_W-1:0] out_client_q;
  reg [ALB_TAG_W-1:0] out_tag_q;
  reg [ALB_CTXID_W-1:0] out_ctxid_q;
  reg [ALB_VPN_W-1:0] out_vpn_q;
  reg [ALB_ACC_W-1:0] out_acc_q;
  reg [ALB_FAULT_W-1:0] out_cause_q;
  reg [ALB_LEVEL_W-1:0] out_level_q;
  reg out_s2_q;
  reg [ALB_GPA_W-1:0] out_gpa_q;
  wire out_gpa_is_va;
  wire [FQ_GPA_PAD_W-1:0] out_gpa_hi;
  reg [ALB_PA_W-1:0] out_addr_q;

  // Events of the cycle
  wire prq_off;
  wire in_fq_on;
  wire in_prq_on;
  wire in_take;
  wire in_take_prq;
  wire in_drop;
  wire [FQ_W-1:0] rd_slot;
  wire rd_prq;
  wire rd_drop;
  wire b_own;
  wire b_ok;
  wire b_bad;
  wire load;
  wire [FQ_W-1:0] load_slot;
  wire load_prq;
  wire load_drop;
  wire [ALB_PA_W-1:0] load_addr_fq;
  wire [ALB_PA_W-1:0] load_addr_prq;

  integer i;
  integer j;
  integer n;

  // Count the records of one ring that still need a slot
  function automatic [FQ_W:0] count_ones;
    input [FQ_N-1:0] bits;
    integer k;
    begin
      count_ones = {(FQ_W + 1) {1'b0}};
      for (k = 0; k < FQ_N; k = k + 1) begin
        count_ones = count_ones + {{FQ_W{1'b0}}, bits[k]};
      end
    end
  endfunction

  // Register the arriving record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_prq_q   <= 1'b0;
    end else begin
      in_valid_q <= pb_fq_rec_valid;
      in_prq_q   <= pb_fq_rec_valid && pb_fq_rec_prq;
    end
  end

  always @(posedge clk) begin
    if (pb_fq_rec_valid) begin
      in_stag_q <= pb_fq_rec_prq ? pb_fq_rec_stag : {ALB_STAG_W{1'b0}};
      in_client_q <= pb_fq_rec_client;
      in_tag_q <= pb_fq_rec_tag;
      in_ctxid_q <= pb_fq_rec_ctxid;
      in_vpn_q <= pb_fq_rec_va[ALB_VA_W-1:ALB_PAGE_SHIFT];
      in_acc_q <= pb_fq_rec_acc;
      in_cause_q <= pb_fq_rec_cause;
      in_level_q <= pb_fq_rec_level;
      in_s2_q <= pb_fq_rec_s2;
      in_gpa_q <= pb_fq_rec_s2 ? pb_fq_rec_gpa : {ALB_GPA_W{1'b0}};
      in_addr_q <= pb_fq_rec_addr;
    end
  end

  // Drop records of a disabled or cleared ring
  // A disabled page-request ring loses every record, and a disabled fault ring only the records
  // not yet loaded. A dropped record frees its place at the next edge, even when writes issued
  // ahead of it are still owed their B, and the owed queue marks its own write as dropped.
  assign prq_off = !rg_prq_en || rg_prq_ring_clr;
  assign ent_kill = ent_live_q & ((ent_prq_q & {FQ_N{prq_off}})
      | (~ent_prq_q & {FQ_N{rg_fq_ring_clr}})
      | (~ent_prq_q & ~ent_iss_q & {FQ_N{!rg_fq_en}}));

  // Check the queue and both rings for room
  // Every live record holds a slot of its ring until its write ends, so the rings count them.
  assign q_full = places_q == FQ_N[FQ_W:0];

  assign ring_mask = ~({FQ_IDX_W{1'b1}} << rg_fq_log2);
  assign ring_used = (tail_q - rg_fq_head) & ring_mask;
  assign ring_queued = count_ones(ent_live_q & ~ent_prq_q);
  assign ring_full = ({1'b0, ring_used} + {{(FQ_IDX_W - FQ_W) {1'b0}}, ring_queued}) >=
      {1'b0, ring_mask};

  assign prq_mask = ~({FQ_IDX_W{1'b1}} << rg_prq_log2);
  assign prq_used = (prq_tail_q - rg_prq_head) & prq_mask;
  assign prq_queued = count_ones(ent_live_q & ent_prq_q);
  assign prq_claimed = {1'b0, prq_used} + {{(FQ_IDX_W - FQ_W) {1'b0}}, prq_queued};
  assign prq_full = prq_claimed >= {1'b0, prq_mask};

  // Take or drop the registered record
  assign in_fq_on = !in_prq_q && rg_fq_en && !rg_fq_ring_clr;
  assign in_prq_on = in_prq_q && !prq_off;
  assign in_take_prq = in_valid_q && in_prq_on && !q_full && !prq_full;
  assign in_take = (in_valid_q && in_fq_on && !q_full && !ring_full) || in_take_prq;
  assign in_drop = in_valid_q && in_fq_on && (q_full || ring_full);

  // Report room for a page-request record presented in this cycle
  // The record reaches the queue a cycle later, behind the record now registered, so that one
  // is counted as taken. Places and slots freed in this cycle are not counted. Both outcomes of
  // the registered record are compared ahead, to keep a sum off the end of the path from the
  // ring heads.
  assign room_place = in_take ? (places_q < FQ_N_LESS1[FQ_W:0]) : !q_full;
  assign room_slot = in_take_prq ? ((prq_claimed + {{FQ_IDX_W{1'b0}}, 1'b1}) < {1'b0, prq_mask})
      : !prq_full;
  assign fq_pb_prq_room = !prq_off && room_place && room_slot;

  // Sort the B responses by the oldest owed write
  // The B of a write loaded after a failed one, or of a dropped record, is ignored.
  assign bq_count = bq_wr_q - bq_rd_q;
  assign bq_head = bq_rd_q[FQ_W-1:0];
  assign rd_slot = bq_slot[bq_head];
  assign rd_prq = bq_prq_q[bq_head];
  assign rd_drop = bq_drop_q[bq_head] || (rd_prq ? prq_off : rg_fq_ring_clr);
  assign b_own = ax_fq_wr_done && !rd_drop;
  assign b_ok = b_own && !ax_fq_wr_err;
  assign b_bad = b_own && ax_fq_wr_err;

  // Load the oldest record not yet loaded into the write stage
  // The record was chosen in the previous cycle, so only a drop in this cycle can stop it.
  assign load_slot = pick_slot_q;
  // Take the ring of the picked record from its own flop, to keep the record select off the load
  assign load_prq = pick_prq_q;
  assign load_drop = load_prq ? prq_off : (rg_fq_ring_clr || !rg_fq_en);
  assign load = pick_valid_q && !load_drop && !fq_ax_wr_valid && !b_bad
      && (bq_count != FQ_N[FQ_W:0]);

  // Form the record address of both rings from registers, beside the pick of the ring
  // The adders then run in parallel with the record's select, and only a two-way select follows.
  assign load_addr_fq = rg_fq_base + {{(ALB_PA_W - FQ_IDX_W - FQ_REC_SHIFT) {1'b0}}, idx_q,
      {FQ_REC_SHIFT{1'b0}}};
  assign load_addr_prq = rg_prq_base + {{(ALB_PA_W - FQ_IDX_W - FQ_REC_SHIFT) {1'b0}}, prq_idx_q,
      {FQ_REC_SHIFT{1'b0}}};

  // Store accepted records
  always @(posedge clk) begin
    if (in_take) begin
      q_stag[alloc_slot_q] <= in_stag_q;
      q_client[alloc_slot_q] <= in_client_q;
      q_tag[alloc_slot_q] <= in_tag_q;
      q_ctxid[alloc_slot_q] <= in_ctxid_q;
      q_vpn[alloc_slot_q] <= in_vpn_q;
      q_acc[alloc_slot_q] <= in_acc_q;
      q_cause[alloc_slot_q] <= in_cause_q;
      q_level[alloc_slot_q] <= in_level_q;
      q_s2[alloc_slot_q] <= in_s2_q;
      q_gpa[alloc_slot_q] <= in_gpa_q;
      q_addr[alloc_slot_q] <= in_addr_q;
    end
  end

  // Update the place flags and ages
  assign take_mask = {{(FQ_N - 1) {1'b0}}, in_take} << alloc_slot_q;
  assign load_mask = {{(FQ_N - 1) {1'b0}}, load} << load_slot;
  assign retire_mask = {{(FQ_N - 1) {1'b0}}, b_own} << rd_slot;
  assign ent_free = ent_kill | retire_mask;

  always @(*) begin
    ent_live_d = (ent_live_q & ~ent_free) | take_mask;
    ent_prq_d  = (ent_prq_q & ~take_mask) | (take_mask & {FQ_N{in_prq_q}});
    ent_iss_d  = (ent_iss_q | load_mask) & ~ent_free;

    // Load every record again after a failed write
    if (b_bad) begin
      ent_iss_d = {FQ_N{1'b0}};
    end

    // Make a new record younger than every record that stays
    for (i = 0; i < FQ_N; i = i + 1) begin
      ent_age_d[i*FQ_N+:FQ_N] = take_mask[i] ? (ent_live_q & ~ent_free)
          : (ent_age_q[i*FQ_N+:FQ_N] & ~take_mask);
    end
  end

  // Choose the next place, the next record to load and the count of places a cycle ahead
  always @(*) begin
    pick_ready   = ent_live_d & ~ent_iss_d;
    pick_valid_d = pick_ready != {FQ_N{1'b0}};
    pick_slot_d  = {FQ_W{1'b0}};
    pick_prq_d   = 1'b0;
    alloc_slot_d = {FQ_W{1'b0}};
    for (j = 0; j < FQ_N; j = j + 1) begin
      pick_oldest[j] = pick_ready[j] && ((ent_age_d[j*FQ_N+:FQ_N] & pick_ready) == {FQ_N{1'b0}});
      pick_slot_d = pick_slot_d | (pick_oldest[j] ? j[FQ_W-1:0] : {FQ_W{1'b0}});
      pick_prq_d = pick_prq_d || (pick_oldest[j] && ent_prq_d[j]);
    end
    for (j = FQ_N - 1; j >= 0; j = j - 1) begin
      if (!ent_live_d[j]) begin
        alloc_slot_d = j[FQ_W-1:0];
      end
    end
    places_d = count_ones(ent_live_q & ~ent_free) + {{FQ_W{1'b0}}, in_take};
  end

  // Queue the write of each loaded record until its B
  // Every owed write after a failed one is dropped, because its record is loaded again.
  assign bq_push_mask = {{(FQ_N - 1) {1'b0}}, load} << bq_wr_q[FQ_W-1:0];
  assign bq_wr_d = bq_wr_q + {{FQ_W{1'b0}}, load};
  assign bq_rd_d = bq_rd_q + {{FQ_W{1'b0}}, ax_fq_wr_done};

  always @(*) begin
    bq_drop_d = bq_drop_q | (bq_prq_q & {FQ_N{prq_off}}) | (~bq_prq_q & {FQ_N{rg_fq_ring_clr}});
    if (b_bad) begin
      bq_drop_d = {FQ_N{1'b1}};
    end
    bq_drop_d = bq_drop_d & ~bq_push_mask;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bq_wr_q   <= {(FQ_W + 1) {1'b0}};
      bq_rd_q   <= {(FQ_W + 1) {1'b0}};
      bq_prq_q  <= {FQ_N{1'b0}};
      bq_drop_q <= {FQ_N{1'b0}};
      for (n = 0; n < FQ_N; n = n + 1) begin
        bq_slot[n] <= {FQ_W{1'b0}};
      end
    end else begin
      bq_wr_q   <= bq_wr_d;
      bq_rd_q   <= bq_rd_d;
      bq_prq_q  <= (bq_prq_q & ~bq_push_mask) | (bq_push_mask & {FQ_N{load_prq}});
      bq_drop_q <= bq_drop_d;
      if (load) begin
        bq_slot[bq_wr_q[FQ_W-1:0]] <= load_slot;
      end
    end
  end

  // Advance tails and write indexes
  always @(*) begin
    tail_d = (tail_q + {{(FQ_IDX_W - 1) {1'b0}}, b_ok && !rd_prq}) & ring_mask;
    idx_d = (idx_q + {{(FQ_IDX_W - 1) {1'b0}}, load && !load_prq}) & ring_mask;
    prq_tail_d = (prq_tail_q + {{(FQ_IDX_W - 1) {1'b0}}, b_ok && rd_prq}) & prq_mask;
    prq_idx_d = (prq_idx_q + {{(FQ_IDX_W - 1) {1'b0}}, load && load_prq}) & prq_mask;

    // Lose the failed record and write every later one again from its ring's tail
    // Records of the other ring are written again as well, to the same slots, so that the
    // queue is loaded again in one order.
    if (b_bad) begin
      idx_d = tail_q;
      prq_idx_d = prq_tail_q;
    end

    // Start a cleared ring at slot 0
    if (rg_fq_ring_clr) begin
      tail_d = {FQ_IDX_W{1'b0}};
      idx_d  = {FQ_IDX_W{1'b0}};
    end
    if (rg_prq_ring_clr) begin
      prq_tail_d = {FQ_IDX_W{1'b0}};
      prq_idx_d  = {FQ_IDX_W{1'b0}};
    end else if (!rg_prq_en) begin
      // Point a disabled ring's next write at its tail, past the ignored writes
      prq_idx_d = prq_tail_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= {FQ_IDX_W{1'b0}};
      idx_q <= {FQ_IDX_W{1'b0}};
      prq_tail_q <= {FQ_IDX_W{1'b0}};
      prq_idx_q <= {FQ_IDX_W{1'b0}};
      ent_live_q <= {FQ_N{1'b0}};
      ent_prq_q <= {FQ_N{1'b0}};
      ent_iss_q <= {FQ_N{1'b0}};
      ent_age_q <= {(FQ_N * FQ_N) {1'b0}};
      places_q <= {(FQ_W + 1) {1'b0}};
      alloc_slot_q <= {FQ_W{1'b0}};
      pick_valid_q <= 1'b0;
      pick_slot_q <= {FQ_W{1'b0}};
      pick_prq_q <= 1'b0;
    end else begin
      tail_q <= tail_d;
      idx_q <= idx_d;
      prq_tail_q <= prq_tail_d;
      prq_idx_q <= prq_idx_d;
      ent_live_q <= ent_live_d;
      ent_prq_q <= ent_prq_d;
      ent_iss_q <= ent_iss_d;
      ent_age_q <= ent_age_d;
      places_q <= places_d;
      alloc_slot_q <= alloc_slot_d;
      pick_valid_q <= pick_valid_d;
      pick_slot_q <= pick_slot_d;
      pick_prq_q <= pick_prq_d;
    end
  end

  // Write stage, held until the memory master takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_ax_wr_valid <= 1'b0;
      fq_ax_wr_addr  <= {ALB_PA_W{1'b0}};
    end else if (load) begin
      fq_ax_wr_valid <= 1'b1;
      fq_ax_wr_addr <= load_prq ? load_addr_prq : load_addr_fq;
    end else if (ax_fq_wr_ready) begin
      fq_ax_wr_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_prq_q <= load_prq;
      out_stag_q <= q_stag[load_slot];
      out_client_q <= q_client[load_slot];
      out_tag_q <= q_tag[load_slot];
      out_ctxid_q <= q_ctxid[load_slot];
      out_vpn_q <= q_vpn[load_slot];
      out_acc_q <= q_acc[load_slot];
      out_cause_q <= q_cause[load_slot];
      out_level_q <= q_level[load_slot];
      out_s2_q <= q_s2[load_slot];
      out_gpa_q <= q_gpa[load_slot];
      out_addr_q <= q_addr[load_slot];
    end
  end

  // Take the GPA bits above the second-stage width from the VA when the GPA is the VA. A GPA
  // wider than 59 bits is only ever a VA under a bare first stage, which faults for its width.
  // Every other GPA of a record is below 2^56, while a VA of the other modes with any of bits
  // 63:59 set has bits 58:56 set as well, so no other GPA equals its VA there.
  assign out_gpa_is_va = out_s2_q
      && (out_gpa_q[ALB_GPA_W-1:ALB_PAGE_SHIFT] == out_vpn_q[ALB_GPA_W-ALB_PAGE_SHIFT-1:0]);
  assign out_gpa_hi = out_gpa_is_va ? out_vpn_q[ALB_VA_W-ALB_PAGE_SHIFT-1:ALB_GPA_W-ALB_PAGE_SHIFT]
      : {FQ_GPA_PAD_W{1'b0}};

  // Lay out the record, two beats with every strobe
  assign fq_ax_wr_data = {
    {FQ_ADDR_PAD_W{1'b0}},
    out_addr_q,
    out_gpa_hi,
    out_gpa_q,
    out_vpn_q,
    {ALB_PAGE_SHIFT{1'b0}},
    {FQ_STAG_PAD_W{1'b0}},
    out_stag_q,
    out_ctxid_q,
    {(ALB_FR_CTXID_LO - ALB_FR_TAG_HI - 1) {1'b0}},
    out_tag_q,
    {(ALB_FR_TAG_LO - ALB_FR_LEVEL_HI - 1) {1'b0}},
    out_level_q,
    out_client_q,
    out_prq_q,
    out_s2_q,
    out_acc_q,
    out_cause_q
  };
  assign fq_ax_wr_beats = 1'b1;
  assign fq_ax_wr_strb = {(ALB_WR_BEATS_MAX * ALB_AXI_STRB_W) {1'b1}};

  // Count down the writes issued before the ring was turned off
  // The ring stays busy until their responses are in, so that no write of the old setup is
  // answered after software has moved the ring.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prq_en_q <= 1'b0;
      drain_q  <= {(FQ_W + 1) {1'b0}};
    end else begin
      prq_en_q <= rg_prq_en;
      if (prq_en_q && !rg_prq_en) begin
        drain_q <= bq_wr_d - bq_rd_d;
      end else if (ax_fq_wr_done && (drain_q != {(FQ_W + 1) {1'b0}})) begin
        drain_q <= drain_q - {{FQ_W{1'b0}}, 1'b1};
      end
    end
  end

  // Report the tails, the busy ring and the flag events
  assign fq_rg_tail = tail_q;
  assign fq_rg_prq_tail = prq_tail_q;
  assign fq_rg_prq_busy = ((ent_live_q & ent_prq_q) != {FQ_N{1'b0}}) || in_prq_q
      || (drain_q != {(FQ_W + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_rg_ovf <= 1'b0;
      fq_rg_err <= 1'b0;
      fq_rg_prq_ovf <= 1'b0;
      fq_rg_prq_err <= 1'b0;
      fq_pb_prq_err_valid <= 1'b0;
    end else begin
      fq_rg_ovf <= in_drop;
      fq_rg_err <= b_bad && !rd_prq;
      fq_rg_prq_ovf <= pb_fq_prq_ovf;
      fq_rg_prq_err <= b_bad && rd_prq;
      fq_pb_prq_err_valid <= b_bad && rd_prq;
    end
  end

  // Name the stall tag of a failed page-request write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_pb_prq_err_stag <= {ALB_STAG_W{1'b0}};
    end else if (b_bad && rd_prq) begin
      fq_pb_prq_err_stag <= q_stag[rd_slot];
    end
  end

endmodule
