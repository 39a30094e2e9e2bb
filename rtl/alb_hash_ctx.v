// Hashed walk state

module alb_hash_ctx (
    clk,
    rst_n,
    hx_start_valid,
    hx_start_walk,
    hx_start_va,
    hx_start_ctxid,
    hx_start_ctx,
    hx_rewind_valid,
    hx_rewind_walk,
    hx_restore,
    hx_restore_pos,
    hx_cmp_valid,
    hx_cmp_walk,
    hx_cmp_hit,
    hx_cmp_sel,
    hx_cmp_entry,
    hx_cmp_rsvd,
    hx_cmp_next_v,
    hx_cmp_next_index,
    hx_cmp_size,
    hx_chk_valid,
    hx_chk_walk,
    hx_chk_new_probe,
    hx_chk_index,
    hx_chk_addr,
    hx_chk_hit,
    hx_chk_sel,
    hx_chk_entry,
    hx_chk_rsvd,
    hx_chk_next_v,
    hx_chk_next_index,
    hx_chk_cur_index,
    hx_chk_seen,
    hx_chk_count,
    hx_chk_probe,
    hx_chk_hbase,
    hx_chk_hrun,
    hx_chk_hlog2,
    hx_chk_hbound,
    hx_chk_hnprobe,
    hx_chk_horder,
    hx_step_walk,
    hx_step_addr,
    hx_amo_walk,
    hx_amo_sel,
    hx_amo_entry,
    hx_hit_walks,
    hx_first_addrs,
    hx_restore_addrs,
    hx_positions,
    hx_ready,
    hx_younger,
    hx_turn_used,
    hx_turn_valid,
    hx_turn_walk
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SEEN_N = ALB_HASH_BOUND_MAX - 1;
  localparam COUNT_W = 4;
  localparam PROBE_W = 3;
  localparam LOG2_W = ALB_CTX_HLOG2_HI - ALB_CTX_HLOG2_LO + 1;
  localparam HORDER_W = ALB_CTX_HORDER_HI - ALB_CTX_HORDER_LO + 1;
  localparam ORDER_PAD_W = (1 << PROBE_W) * ALB_SIZE_W;
  localparam PLACE_W = ALB_HPOS_W - PROBE_W;
  localparam CHAIN_N = ALB_HASH_PROBE_MAX * ALB_HASH_BOUND_MAX;
  localparam CHAIN_PAD_N = 1 << ALB_HPOS_W;

  input wire clk;
  input wire rst_n;

  // Walk start and rewind to the first probe
  input wire hx_start_valid;
  input wire [ALB_WALK_W-1:0] hx_start_walk;
  input wire [ALB_VA_W-1:0] hx_start_va;
  input wire [ALB_CTXID_W-1:0] hx_start_ctxid;
  // Only the hashed fields of beat 1 are kept
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_CTXB_W-1:0] hx_start_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire hx_rewind_valid;
  input wire [ALB_WALK_W-1:0] hx_rewind_walk;

  // Replay from a bucket
  input wire [ALB_WALK_N-1:0] hx_restore;
  input wire [ALB_WALK_N*ALB_HPOS_W-1:0] hx_restore_pos;

  // Bucket compare
  input wire hx_cmp_valid;
  input wire [ALB_WALK_W-1:0] hx_cmp_walk;
  input wire hx_cmp_hit;
  input wire [1:0] hx_cmp_sel;
  input wire [ALB_PTE_W-1:0] hx_cmp_entry;
  input wire hx_cmp_rsvd;
  input wire hx_cmp_next_v;
  input wire [ALB_HASH_IDX_W-1:0] hx_cmp_next_index;
  output wire [ALB_SIZE_W-1:0] hx_cmp_size;

  // Check stage
  input wire hx_chk_valid;
  input wire [ALB_WALK_W-1:0] hx_chk_walk;
  input wire hx_chk_new_probe;
  input wire [ALB_HASH_IDX_W-1:0] hx_chk_index;
  input wire [ALB_PA_W-1:0] hx_chk_addr;
  output reg hx_chk_hit;
  output reg [1:0] hx_chk_sel;
  output reg [ALB_PTE_W-1:0] hx_chk_entry;
  output reg hx_chk_rsvd;
  output reg hx_chk_next_v;
  output reg [ALB_HASH_IDX_W-1:0] hx_chk_next_index;
  output reg [ALB_HASH_IDX_W-1:0] hx_chk_cur_index;
  output reg [SEEN_N*ALB_HASH_IDX_W-1:0] hx_chk_seen;
  output reg [COUNT_W-1:0] hx_chk_count;
  output reg [PROBE_W-1:0] hx_chk_probe;
  output reg [ALB_PPN_W-1:0] hx_chk_hbase;
  output reg [ALB_PPN_W-ALB_HASH_IDX_W+5:0] hx_chk_hrun;
  output reg [LOG2_W-1:0] hx_chk_hlog2;
  output reg [COUNT_W-1:0] hx_chk_hbound;
  output reg [PROBE_W-1:0] hx_chk_hnprobe;
  output reg [HORDER_W-1:0] hx_chk_horder;

  // Line-buffer request and AtomicCompare
  input wire [ALB_WALK_W-1:0] hx_step_walk;
  output wire [ALB_PA_W-1:0] hx_step_addr;
  input wire [ALB_WALK_W-1:0] hx_amo_walk;
  output wire [1:0] hx_amo_sel;
  output wire [ALB_PTE_W-1:0] hx_amo_entry;
  output wire [ALB_WALK_N-1:0] hx_hit_walks;
  output wire [ALB_WALK_N*ALB_PA_W-1:0] hx_first_addrs;
  output wire [ALB_WALK_N*ALB_PA_W-1:0] hx_restore_addrs;
  output wire [ALB_WALK_N*ALB_HPOS_W-1:0] hx_positions;

  // Turn at the check stage
  input wire [ALB_WALK_N-1:0] hx_ready;
  input wire [ALB_WALK_N*ALB_WALK_N-1:0] hx_younger;
  input wire hx_turn_used;
  output reg hx_turn_valid;
  output reg [ALB_WALK_W-1:0] hx_turn_walk;

  // Table fields per walk
  reg [ALB_PPN_W-1:0] hx_hbase[0:ALB_WALK_N-1];
  reg [LOG2_W-1:0] hx_hlog2[0:ALB_WALK_N-1];
  reg [COUNT_W-1:0] hx_hbound[0:ALB_WALK_N-1];
  reg [PROBE_W-1:0] hx_hnprobe[0:ALB_WALK_N-1];
  reg [HORDER_W-1:0] hx_horder[0:ALB_WALK_N-1];

  // Probe progress per walk
  reg [ALB_HASH_IDX_W-1:0] hx_first_index[0:ALB_WALK_N-1];
  reg [ALB_PA_W-1:0] hx_first_addr[0:ALB_WALK_N-1];
  reg [PROBE_W-1:0] hx_probe[0:ALB_WALK_N-1];
  reg [COUNT_W-1:0] hx_count[0:ALB_WALK_N-1];
  reg [ALB_HASH_IDX_W-1:0] hx_index[0:ALB_WALK_N-1];
  reg [ALB_PA_W-1:0] hx_addr[0:ALB_WALK_N-1];
  reg [SEEN_N*ALB_HASH_IDX_W-1:0] hx_seen[0:ALB_WALK_N-1];

  // Index of every bucket read, by probe and place, to restore a replayed chain
  reg [CHAIN_N*ALB_HASH_IDX_W-1:0] hx_chain[0:ALB_WALK_N-1];
  wire [ALB_WALK_N*ALB_HASH_IDX_W-1:0] rs_index;
  wire [ALB_WALK_N*SEEN_N*ALB_HASH_IDX_W-1:0] rs_seen;

  // Compare outcome per walk
  reg [ALB_WALK_N-1:0] hx_hit;
  reg [1:0] hx_sel[0:ALB_WALK_N-1];
  reg [ALB_PTE_W-1:0] hx_entry[0:ALB_WALK_N-1];
  reg [ALB_WALK_N-1:0] hx_rsvd;
  reg [ALB_WALK_N-1:0] hx_next_v;
  reg [ALB_HASH_IDX_W-1:0] hx_next_index[0:ALB_WALK_N-1];

  // Start pipeline
  reg sp_valid_q;
  reg [ALB_WALK_W-1:0] sp_walk_q;
  reg [ALB_VA_W-1:0] sp_va_q;
  reg [ALB_CTXID_W-1:0] sp_ctxid_q;
  reg [LOG2_W-1:0] sp_hlog2_q;
  reg [ALB_SIZE_W-1:0] sp_size_q;
  reg [ALB_PPN_W-1:0] sp_hbase_q;
  wire [ALB_HASH_IDX_W-1:0] sp_index;
  wire [ALB_PA_W-1:0] sp_addr;
  wire [ORDER_PAD_W-1:0] cmp_order;

  integer w;
  integer r;
  genvar g;

  // Address of a bucket, guest-physical under a second stage. The index adds to the low 18 bits
  // of the base, and its carry flips each upper bit of the base whose lower upper bits are all
  // set. Those runs of set bits are kept in registers beside the base, written with it at the
  // start, so that a late index reaches each upper bit through one gate, where a run formed from
  // the base becomes a carry chain from the index once synthesis shares its terms.
  localparam IDX_HI_W = ALB_HASH_IDX_W - 6;
  localparam BASE_HI_W = ALB_PPN_W - IDX_HI_W;

  function [BASE_HI_W-1:0] base_run;
    input [ALB_PPN_W-1:0] hbase;
    integer b;
    begin
      base_run[0] = 1'b1;
      for (b = 1; b < BASE_HI_W; b = b + 1) begin
        base_run[b] = base_run[b-1] && hbase[IDX_HI_W+b-1];
      end
    end
  endfunction

  function [ALB_PA_W-1:0] bucket_addr;
    input [ALB_PPN_W-1:0] hbase;
    input [BASE_HI_W-1:0] hrun;
    input [ALB_HASH_IDX_W-1:0] index;
    reg [IDX_HI_W:0] low;
    begin
      low = {1'b0, hbase[IDX_HI_W-1:0]} + {1'b0, index[ALB_HASH_IDX_W-1:6]};
      bucket_addr = {hbase[ALB_PPN_W-1:IDX_HI_W] ^ (hrun & {BASE_HI_W{low[IDX_HI_W]}}),
                     low[IDX_HI_W-1:0], index[5:0], 6'd0};
    end
  endfunction

  // Runs of the table base of each walk and of the start
  wire [BASE_HI_W-1:0] start_hrun;
  reg [BASE_HI_W-1:0] hx_hrun[0:ALB_WALK_N-1];
  reg [BASE_HI_W-1:0] sp_hrun_q;

  assign start_hrun = base_run(hx_start_ctx[ALB_CTXB_B1+ALB_CTX_HBASE_LO+:ALB_PPN_W]);

  // Give the turn at the check stage from registered state only, so that the hashed checks read
  // their walk's state through a registered select. Most turns go to the oldest waiting walk,
  // which lets it finish while snoops keep replaying the others, where a fair turn would spread
  // the checks so thin that no walk ends between two rewrites of its chain. Every TURN_RR_EVERY-th
  // turn goes round-robin instead, so that older walks that keep replaying cannot hold a younger
  // one from its check: a waiting walk gets the turn before ALB_WALK_N * TURN_RR_EVERY others.
  localparam TURN_RR_EVERY = 8;
  localparam TURN_COUNT_W = 3;
  localparam integer TURN_RR_LAST = TURN_RR_EVERY - 1;

  reg [ALB_WALK_N-1:0] turn_pick;
  reg [ALB_WALK_N-1:0] turn_older;
  reg [ALB_WALK_W-1:0] turn_pick_idx;
  wire [ALB_WALK_N-1:0] turn_cand;
  wire turn_take;
  wire turn_grant;
  wire turn_rr;
  wire [ALB_WALK_N-1:0] turn_rr_pick;
  wire [ALB_WALK_W-1:0] turn_rr_idx;
  wire [ALB_WALK_N-1:0] turn_next;
  wire [ALB_WALK_W-1:0] turn_next_idx;
  reg [TURN_COUNT_W-1:0] turn_count_q;
  integer h;

  // Keep the turn decoded in registers of this unit, apart from the turn outputs
  // The check reads every per-walk field through the turn, so a decoded select here keeps that
  // load off the turn outputs, whose decode in each walk context starts the check request.
  reg [ALB_WALK_N-1:0] turn_sel_q;
  reg [ALB_WALK_N-1:0] turn_own_q;

  assign turn_cand = hx_ready & ~turn_own_q;
  assign turn_take = hx_turn_used || ((hx_ready & turn_own_q) == {ALB_WALK_N{1'b0}});
  assign turn_grant = turn_take && (turn_cand != {ALB_WALK_N{1'b0}});
  assign turn_rr = (turn_count_q == TURN_RR_LAST[TURN_COUNT_W-1:0]);

  // Pick the oldest candidate
  always @(*) begin
    turn_pick_idx = {ALB_WALK_W{1'b0}};
    for (w = 0; w < ALB_WALK_N; w = w + 1) begin
      for (h = 0; h < ALB_WALK_N; h = h + 1) begin
        turn_older[h] = hx_younger[h*ALB_WALK_N+w];
      end
      turn_pick[w] = turn_cand[w] && ((turn_cand & turn_older) == {ALB_WALK_N{1'b0}});
      if (turn_pick[w]) begin
        turn_pick_idx = turn_pick_idx | w[ALB_WALK_W-1:0];
      end
    end
  end

  // Pick the next candidate in turn for the round-robin turns
  alb_rr_arb #(
      .N  (ALB_WALK_N),
      .N_W(ALB_WALK_W)
  ) u_turn_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (turn_cand),
      .advance  (turn_take && turn_rr),
      .grant    (turn_rr_pick),
      .grant_idx(turn_rr_idx)
  );

  assign turn_next = turn_rr ? turn_rr_pick : turn_pick;
  assign turn_next_idx = turn_rr ? turn_rr_idx : turn_pick_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hx_turn_valid <= 1'b0;
      hx_turn_walk  <= {ALB_WALK_W{1'b0}};
      turn_sel_q    <= {{(ALB_WALK_N - 1) {1'b0}}, 1'b1};
      turn_own_q    <= {ALB_WALK_N{1'b0}};
      turn_count_q  <= {TURN_COUNT_W{1'b0}};
    end else if (turn_take) begin
      hx_turn_valid <= turn_grant;
      hx_turn_walk <= turn_next_idx;
      turn_sel_q <= turn_next;
      turn_own_q <= turn_next;
      // Count the turns given, round-robin every TURN_RR_EVERY-th
      if (turn_grant) begin
        turn_count_q <= turn_rr ? {TURN_COUNT_W{1'b0}} : turn_count_q + 1'b1;
      end
    end
  end

  // Register the start, then fold the first probe in the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_valid_q <= 1'b0;
      sp_walk_q  <= {ALB_WALK_W{1'b0}};
      sp_va_q    <= {ALB_VA_W{1'b0}};
      sp_ctxid_q <= {ALB_CTXID_W{1'b0}};
      sp_hlog2_q <= {LOG2_W{1'b0}};
      sp_size_q  <= ALB_SIZE_4K;
      sp_hbase_q <= {ALB_PPN_W{1'b0}};
      sp_hrun_q  <= {{(BASE_HI_W - 1) {1'b0}}, 1'b1};
    end else begin
      sp_valid_q <= hx_start_valid;
      if (hx_start_valid) begin
        sp_walk_q  <= hx_start_walk;
        sp_va_q    <= hx_start_va;
        sp_ctxid_q <= hx_start_ctxid;
        sp_hlog2_q <= hx_start_ctx[ALB_CTXB_B1+ALB_CTX_HLOG2_LO+:LOG2_W];
        sp_size_q  <= hx_start_ctx[ALB_CTXB_B1+ALB_CTX_HORDER_LO+:ALB_SIZE_W];
        sp_hbase_q <= hx_start_ctx[ALB_CTXB_B1+ALB_CTX_HBASE_LO+:ALB_PPN_W];
        sp_hrun_q  <= start_hrun;
      end
    end
  end

  alb_hash_fold u_fold (
      .hf_va   (sp_va_q),
      .hf_size (sp_size_q),
      .hf_ctxid(sp_ctxid_q),
      .hf_log2 (sp_hlog2_q),
      .hf_index(sp_index)
  );

  assign sp_addr = bucket_addr(sp_hbase_q, sp_hrun_q, sp_index);

  // Read the index of the bucket to go back to, the current one not yet being in the chain
  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_restore
      wire [PROBE_W-1:0] probe;
      wire [PLACE_W-1:0] place;
      wire [CHAIN_PAD_N*ALB_HASH_IDX_W-1:0] chain;
      assign probe = hx_restore_pos[g*ALB_HPOS_W+PLACE_W+:PROBE_W];
      assign place = hx_restore_pos[g*ALB_HPOS_W+:PLACE_W];
      // Pad the chain to every position that the index can name, so that no read leaves it
      assign chain = {{((CHAIN_PAD_N - CHAIN_N) * ALB_HASH_IDX_W) {1'b0}}, hx_chain[g]};
      assign rs_index[g*ALB_HASH_IDX_W+:ALB_HASH_IDX_W] =
          ((probe == hx_probe[g]) && ({1'b0, place} == hx_count[g])) ? hx_index[g] :
          chain[{probe, place}*ALB_HASH_IDX_W+:ALB_HASH_IDX_W];
      assign rs_seen[g*SEEN_N*ALB_HASH_IDX_W+:SEEN_N*ALB_HASH_IDX_W] =
          chain[probe*ALB_HASH_BOUND_MAX*ALB_HASH_IDX_W+:SEEN_N*ALB_HASH_IDX_W];
    end
  endgenerate

  // Update the walks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hx_hit <= {ALB_WALK_N{1'b0}};
      hx_rsvd <= {ALB_WALK_N{1'b0}};
      hx_next_v <= {ALB_WALK_N{1'b0}};
      for (w = 0; w < ALB_WALK_N; w = w + 1) begin
        hx_hbase[w] <= {ALB_PPN_W{1'b0}};
        hx_hrun[w] <= {{(BASE_HI_W - 1) {1'b0}}, 1'b1};
        hx_hlog2[w] <= {LOG2_W{1'b0}};
        hx_hbound[w] <= {COUNT_W{1'b0}};
        hx_hnprobe[w] <= {PROBE_W{1'b0}};
        hx_horder[w] <= {HORDER_W{1'b0}};
        hx_first_index[w] <= {ALB_HASH_IDX_W{1'b0}};
        hx_first_addr[w] <= {ALB_PA_W{1'b0}};
        hx_probe[w] <= {PROBE_W{1'b0}};
        hx_count[w] <= {COUNT_W{1'b0}};
        hx_index[w] <= {ALB_HASH_IDX_W{1'b0}};
        hx_addr[w] <= {ALB_PA_W{1'b0}};
        hx_seen[w] <= {(SEEN_N * ALB_HASH_IDX_W) {1'b0}};
        hx_chain[w] <= {(CHAIN_N * ALB_HASH_IDX_W) {1'b0}};
        hx_sel[w] <= 2'd0;
        hx_entry[w] <= {ALB_PTE_W{1'b0}};
        hx_next_index[w] <= {ALB_HASH_IDX_W{1'b0}};
      end
    end else begin
      for (w = 0; w < ALB_WALK_N; w = w + 1) begin
        // Keep the table fields of a new walk
        if (hx_start_valid && (hx_start_walk == w[ALB_WALK_W-1:0])) begin
          hx_hbase[w] <= hx_start_ctx[ALB_CTXB_B1+ALB_CTX_HBASE_LO+:ALB_PPN_W];
          hx_hrun[w] <= start_hrun;
          hx_hlog2[w] <= hx_start_ctx[ALB_CTXB_B1+ALB_CTX_HLOG2_LO+:LOG2_W];
          hx_hbound[w] <= hx_start_ctx[ALB_CTXB_B1+ALB_CTX_HBOUND_LO+:COUNT_W];
          hx_hnprobe[w] <= hx_start_ctx[ALB_CTXB_B1+ALB_CTX_HNPROBE_LO+:PROBE_W];
          hx_horder[w] <= hx_start_ctx[ALB_CTXB_B1+ALB_CTX_HORDER_LO+:HORDER_W];
        end

        // Set the first bucket when the fold is done, and go back to it at a rewind
        if (sp_valid_q && (sp_walk_q == w[ALB_WALK_W-1:0])) begin
          hx_first_index[w] <= sp_index;
          hx_first_addr[w] <= sp_addr;
          hx_probe[w] <= {PROBE_W{1'b0}};
          hx_count[w] <= {COUNT_W{1'b0}};
          hx_index[w] <= sp_index;
          hx_addr[w] <= sp_addr;
        end else if (hx_rewind_valid && (hx_rewind_walk == w[ALB_WALK_W-1:0])) begin
          hx_probe[w] <= {PROBE_W{1'b0}};
          hx_count[w] <= {COUNT_W{1'b0}};
          hx_index[w] <= hx_first_index[w];
          hx_addr[w] <= hx_first_addr[w];
        end else if (hx_restore[w]) begin
          // Go back to a bucket read before, with the chain visited up to it
          hx_probe[w] <= hx_restore_pos[w*ALB_HPOS_W+PLACE_W+:PROBE_W];
          hx_count[w] <= {1'b0, hx_restore_pos[w*ALB_HPOS_W+:PLACE_W]};
          hx_index[w] <= rs_index[w*ALB_HASH_IDX_W+:ALB_HASH_IDX_W];
          hx_addr[w]  <= bucket_addr(hx_hbase[w], hx_hrun[w],
                                     rs_index[w*ALB_HASH_IDX_W+:ALB_HASH_IDX_W]);
          hx_seen[w]  <= rs_seen[w*SEEN_N*ALB_HASH_IDX_W+:SEEN_N*ALB_HASH_IDX_W];
        end else if (hx_chk_valid && (hx_chk_walk == w[ALB_WALK_W-1:0])) begin
          hx_chain[w][{hx_probe[w], hx_count[w][PLACE_W-1:0]}*ALB_HASH_IDX_W+:ALB_HASH_IDX_W] <=
              hx_index[w];
          if (hx_chk_new_probe) begin
            hx_probe[w] <= hx_probe[w] + 1'b1;
            hx_count[w] <= {COUNT_W{1'b0}};
          end else begin
            hx_seen[w][hx_count[w][PROBE_W-1:0]*ALB_HASH_IDX_W+:ALB_HASH_IDX_W] <= hx_index[w];
            hx_count[w] <= hx_count[w] + 1'b1;
          end
          hx_index[w] <= hx_chk_index;
          hx_addr[w]  <= hx_chk_addr;
        end

        // Keep the compare outcome of the bucket just read
        if (hx_cmp_valid && (hx_cmp_walk == w[ALB_WALK_W-1:0])) begin
          hx_hit[w] <= hx_cmp_hit;
          hx_sel[w] <= hx_cmp_sel;
          hx_entry[w] <= hx_cmp_entry;
          hx_rsvd[w] <= hx_cmp_rsvd;
          hx_next_v[w] <= hx_cmp_next_v;
          hx_next_index[w] <= hx_cmp_next_index;
        end
      end
    end
  end

  // Read out for the compare, the check stage, the request and the AtomicCompare
  // Pad the order to every probe code, so no read passes its end
  assign cmp_order = {{(ORDER_PAD_W - HORDER_W) {1'b0}}, hx_horder[hx_cmp_walk]};
  assign hx_cmp_size = cmp_order[hx_probe[hx_cmp_walk]*ALB_SIZE_W+:ALB_SIZE_W];

  // Read the walk holding the turn, which is the walk that the check names
  always @(*) begin
    hx_chk_hit = 1'b0;
    hx_chk_sel = 2'd0;
    hx_chk_entry = {ALB_PTE_W{1'b0}};
    hx_chk_rsvd = 1'b0;
    hx_chk_next_v = 1'b0;
    hx_chk_next_index = {ALB_HASH_IDX_W{1'b0}};
    hx_chk_cur_index = {ALB_HASH_IDX_W{1'b0}};
    hx_chk_seen = {(SEEN_N * ALB_HASH_IDX_W) {1'b0}};
    hx_chk_count = {COUNT_W{1'b0}};
    hx_chk_probe = {PROBE_W{1'b0}};
    hx_chk_hbase = {ALB_PPN_W{1'b0}};
    hx_chk_hrun = {BASE_HI_W{1'b0}};
    hx_chk_hlog2 = {LOG2_W{1'b0}};
    hx_chk_hbound = {COUNT_W{1'b0}};
    hx_chk_hnprobe = {PROBE_W{1'b0}};
    hx_chk_horder = {HORDER_W{1'b0}};
    for (r = 0; r < ALB_WALK_N; r = r + 1) begin
      hx_chk_hit = hx_chk_hit | (turn_sel_q[r] & hx_hit[r]);
      hx_chk_sel = hx_chk_sel | ({2{turn_sel_q[r]}} & hx_sel[r]);
      hx_chk_entry = hx_chk_entry | ({ALB_PTE_W{turn_sel_q[r]}} & hx_entry[r]);
      hx_chk_rsvd = hx_chk_rsvd | (turn_sel_q[r] & hx_rsvd[r]);
      hx_chk_next_v = hx_chk_next_v | (turn_sel_q[r] & hx_next_v[r]);
      hx_chk_next_index = hx_chk_next_index | ({ALB_HASH_IDX_W{turn_sel_q[r]}} & hx_next_index[r]);
      hx_chk_cur_index = hx_chk_cur_index | ({ALB_HASH_IDX_W{turn_sel_q[r]}} & hx_index[r]);
      hx_chk_seen = hx_chk_seen | ({(SEEN_N * ALB_HASH_IDX_W) {turn_sel_q[r]}} & hx_seen[r]);
      hx_chk_count = hx_chk_count | ({COUNT_W{turn_sel_q[r]}} & hx_count[r]);
      hx_chk_probe = hx_chk_probe | ({PROBE_W{turn_sel_q[r]}} & hx_probe[r]);
      hx_chk_hbase = hx_chk_hbase | ({ALB_PPN_W{turn_sel_q[r]}} & hx_hbase[r]);
      hx_chk_hrun = hx_chk_hrun | ({BASE_HI_W{turn_sel_q[r]}} & hx_hrun[r]);
      hx_chk_hlog2 = hx_chk_hlog2 | ({LOG2_W{turn_sel_q[r]}} & hx_hlog2[r]);
      hx_chk_hbound = hx_chk_hbound | ({COUNT_W{turn_sel_q[r]}} & hx_hbound[r]);
      hx_chk_hnprobe = hx_chk_hnprobe | ({PROBE_W{turn_sel_q[r]}} & hx_hnprobe[r]);
      hx_chk_horder = hx_chk_horder | ({HORDER_W{turn_sel_q[r]}} & hx_horder[r]);
    end
  end

  assign hx_step_addr = hx_addr[hx_step_walk];
  assign hx_amo_sel = hx_sel[hx_amo_walk];
  assign hx_amo_entry = hx_entry[hx_amo_walk];
  assign hx_hit_walks = hx_hit;

  // First bucket of each walk, guest-physical under a second stage
  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_first
      assign hx_first_addrs[g*ALB_PA_W+:ALB_PA_W] = hx_first_addr[g];
      assign hx_restore_addrs[g*ALB_PA_W+:ALB_PA_W] = bucket_addr(
          hx_hbase[g], hx_hrun[g], rs_index[g*ALB_HASH_IDX_W+:ALB_HASH_IDX_W]
      );
      assign hx_positions[g*ALB_HPOS_W+:ALB_HPOS_W] = {hx_probe[g], hx_count[g][PLACE_W-1:0]};
    end
  endgenerate

endmodule
