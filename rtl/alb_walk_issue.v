// Walk engine issue stage

module alb_walk_issue (
    clk,
    rst_n,
    pb_we_start_valid,
    pb_we_start_walk,
    pb_we_start_va,
    pb_we_start_ctx,
    pb_we_start_ctx_line,
    sn_we_inv_valid,
    sn_we_inv_line,
    wk_va_flat,
    wk_mode_flat,
    wk_asid_flat,
    wk_vmid_flat,
    wk_root_flat,
    wk_s2mode_flat,
    wk_s2root_flat,
    wk_s2,
    wk_final,
    wk_gpa_flat,
    wk_s1_level_flat,
    wk_level_flat,
    wk_table_flat,
    younger_flat,
    wk_rs_valid,
    wk_count,
    hash_positions,
    st_free,
    amo_inv_valid_q,
    amo_inv_line_q,
    amo_inv_spare,
    chk_idx,
    chk_fire,
    step_req,
    step_cand,
    lk_req,
    chk_next,
    chk_fast,
    chk_spec,
    chk_spec_lk,
    spec_addr,
    chk_lk,
    wk_rewalk,
    chk_gpa,
    chk_point,
    wk_hashed,
    wk_hstep,
    hash_step_addr,
    start_lookup,
    rec_free_walks,
    rec_free_points,
    start_mode,
    start_s2mode,
    start_vmid,
    start_s2root,
    we_lb_req_valid,
    we_lb_req_walk,
    we_lb_req_addr,
    we_lb_req_bucket,
    we_lb_req_keep,
    we_wc_lk_valid,
    we_wc_lk_walk,
    we_wc_lk_stage,
    we_wc_lk_mode,
    we_wc_lk_asid,
    we_wc_lk_vmid,
    we_wc_lk_root,
    we_wc_lk_s2mode,
    we_wc_lk_s2root,
    we_wc_lk_addr,
    we_wc_lk_gt_ok,
    victim,
    step_grant,
    step_idx,
    step_fire,
    step_due,
    lk_grant,
    lk_fire,
    lk_due,
    step_addr,
    rec_alloc_ready,
    rec_hit_walks,
    rec_hit_points,
    rec_hit_counts,
    rec_hit_line
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter REC_SLOTS = ALB_REC_N;
  parameter REC_SLOT_W = ALB_REC_W;

  localparam VPN_PART_W = 9;

  input wire clk;
  input wire rst_n;

  // Start and join
  input wire pb_we_start_valid;
  input wire [ALB_WALK_W-1:0] pb_we_start_walk;
  input wire [ALB_VA_W-1:0] pb_we_start_va;
  // The start bundle is taken whole, its ASID and root by the lookup
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_CTXB_W-1:0] pb_we_start_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_LINE_W-1:0] pb_we_start_ctx_line;

  // Line buffer
  output wire we_lb_req_valid;
  output wire [ALB_WALK_W-1:0] we_lb_req_walk;
  output wire [ALB_PA_W-1:0] we_lb_req_addr;
  output wire we_lb_req_bucket;
  output wire we_lb_req_keep;

  // Walk-cache lookup
  output wire we_wc_lk_valid;
  output wire [ALB_WALK_W-1:0] we_wc_lk_walk;
  output wire we_wc_lk_stage;
  output wire [ALB_S1MODE_W-1:0] we_wc_lk_mode;
  output wire [ALB_ASID_W-1:0] we_wc_lk_asid;
  output wire [ALB_VMID_W-1:0] we_wc_lk_vmid;
  output wire [ALB_PPN_W-1:0] we_wc_lk_root;
  output wire [ALB_S2MODE_W-1:0] we_wc_lk_s2mode;
  output wire [ALB_PPN_W-1:0] we_wc_lk_s2root;
  output wire [ALB_VA_W-1:0] we_wc_lk_addr;
  output wire we_wc_lk_gt_ok;

  // INVAL and snoop
  input wire sn_we_inv_valid;
  input wire [ALB_LINE_W-1:0] sn_we_inv_line;

  // Walk contexts
  input wire [ALB_WALK_N*ALB_VA_W-1:0] wk_va_flat;
  input wire [ALB_WALK_N*ALB_S1MODE_W-1:0] wk_mode_flat;
  input wire [ALB_WALK_N*ALB_ASID_W-1:0] wk_asid_flat;
  input wire [ALB_WALK_N*ALB_VMID_W-1:0] wk_vmid_flat;
  input wire [ALB_WALK_N*ALB_PPN_W-1:0] wk_root_flat;
  input wire [ALB_WALK_N*ALB_S2MODE_W-1:0] wk_s2mode_flat;
  input wire [ALB_WALK_N*ALB_PPN_W-1:0] wk_s2root_flat;
  input wire [ALB_WALK_N-1:0] wk_s2;
  input wire [ALB_WALK_N-1:0] wk_final;
  input wire [ALB_WALK_N*ALB_VA_W-1:0] wk_gpa_flat;
  input wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_s1_level_flat;
  input wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_level_flat;
  input wire [ALB_WALK_N*ALB_PPN_W-1:0] wk_table_flat;
  input wire [ALB_WALK_N*ALB_WALK_N-1:0] younger_flat;
  input wire [ALB_WALK_N-1:0] wk_rs_valid;
  input wire [ALB_WALK_N*ALB_RC_W-1:0] wk_count;
  input wire [ALB_WALK_N-1:0] st_free;
  input wire [ALB_WALK_N-1:0] wk_rewalk;
  input wire [ALB_WALK_N-1:0] wk_hashed;
  input wire [ALB_WALK_N-1:0] wk_hstep;
  input wire start_lookup;
  input wire [ALB_S1MODE_W-1:0] start_mode;
  input wire [ALB_S2MODE_W-1:0] start_s2mode;
  input wire [ALB_VMID_W-1:0] start_vmid;
  input wire [ALB_PPN_W-1:0] start_s2root;

  // Check stage
  input wire [ALB_WALK_W-1:0] chk_idx;
  input wire chk_fire;
  input wire chk_next;
  input wire chk_fast;
  input wire chk_spec;
  input wire chk_spec_lk;
  input wire [ALB_PA_W-1:0] spec_addr;
  input wire chk_lk;
  input wire [ALB_VA_W-1:0] chk_gpa;
  input wire [ALB_RP_W-1:0] chk_point;

  // Hashed walks
  input wire [ALB_WALK_N*ALB_HPOS_W-1:0] hash_positions;
  input wire [ALB_PA_W-1:0] hash_step_addr;

  // Issue stage
  input wire [ALB_WALK_N-1:0] step_req;
  input wire [ALB_WALK_N-1:0] step_cand;
  input wire [ALB_WALK_N-1:0] lk_req;
  input wire [ALB_WALK_N-1:0] rec_free_walks;
  input wire [ALB_WALK_N*ALB_RP_W-1:0] rec_free_points;
  output wire [ALB_WALK_N-1:0] victim;
  output wire [ALB_WALK_N-1:0] step_grant;
  output wire [ALB_WALK_W-1:0] step_idx;
  output wire step_fire;
  output wire step_due;
  output wire [ALB_WALK_N-1:0] lk_grant;
  output wire lk_fire;
  output wire lk_due;
  output wire [ALB_PA_W-1:0] step_addr;
  output wire rec_alloc_ready;
  output wire [ALB_WALK_N-1:0] rec_hit_walks;
  output wire [ALB_WALK_N*ALB_RP_W-1:0] rec_hit_points;
  output wire [ALB_WALK_N*ALB_RC_W-1:0] rec_hit_counts;
  output wire [ALB_LINE_W-1:0] rec_hit_line;

  // AtomicCompare stage
  input wire amo_inv_valid_q;
  input wire [ALB_LINE_W-1:0] amo_inv_line_q;
  input wire [ALB_WALK_N-1:0] amo_inv_spare;

  wire [ALB_HPOS_W-1:0] step_pos;
  wire [ALB_WALK_N-1:0] rr_step_grant;
  wire [ALB_WALK_W-1:0] rr_step_idx;
  wire [ALB_WALK_N-1:0] oldest;
  reg [ALB_WALK_N-1:0] oldest_q;
  reg [ALB_WALK_W-1:0] oldest_idx_q;
  reg [ALB_WALK_W-1:0] oldest_idx;
  wire oldest_step;
  wire [ALB_WALK_W-1:0] lk_idx;
  reg req_keep_q;
  wire [ALB_RP_W-1:0] step_point;
  wire [ALB_RP_W-1:0] issue_point;
  wire rec_alloc_valid;
  wire need_slot;
  wire [ALB_VA_W-1:0] wk_va[0:ALB_WALK_N-1];
  wire [ALB_S1MODE_W-1:0] wk_mode[0:ALB_WALK_N-1];
  wire [ALB_ASID_W-1:0] wk_asid[0:ALB_WALK_N-1];
  wire [ALB_VMID_W-1:0] wk_vmid[0:ALB_WALK_N-1];
  wire [ALB_PPN_W-1:0] wk_root[0:ALB_WALK_N-1];
  wire [ALB_S2MODE_W-1:0] wk_s2mode[0:ALB_WALK_N-1];
  wire [ALB_PPN_W-1:0] wk_s2root[0:ALB_WALK_N-1];
  wire [ALB_VA_W-1:0] wk_gpa[0:ALB_WALK_N-1];
  wire [ALB_LEVEL_W-1:0] wk_s1_level[0:ALB_WALK_N-1];
  wire [ALB_LEVEL_W-1:0] wk_level[0:ALB_WALK_N-1];
  wire [ALB_PPN_W-1:0] wk_table[0:ALB_WALK_N-1];

  // Cycles that a held pick waits for the check stage or a start before they give way to it
  localparam PICK_WAIT_W = 3;
  localparam [PICK_WAIT_W-1:0] PICK_WAIT_LAST = 3'd7;

  integer i;
  genvar g;

  // Functions take whole fields and use the bits they need
  /* verilator lint_off UNUSEDSIGNAL */

  // Restart points of the sub-walk that translates a first-stage table, and of its read
  function [ALB_RP_W-1:0] sub_point;
    input [ALB_LEVEL_W-1:0] level;
    begin
      sub_point = ALB_RP_FIRST + {{(ALB_RP_W - ALB_LEVEL_W - 1) {1'b0}}, 3'd4 - level, 1'b0};
    end
  endfunction
  function [ALB_RP_W-1:0] read_point;
    input [ALB_LEVEL_W-1:0] level;
    begin
      read_point = sub_point(level) + 1'b1;
    end
  endfunction
  // Restart points of a hashed bucket's page sub-walk and of its read
  function [ALB_RP_W-1:0] bucket_point;
    input [ALB_HPOS_W-1:0] pos;
    input read;
    begin
      bucket_point = ALB_RP_FIRST + {pos, read};
    end
  endfunction
  // VPN slice of a level
  function [VPN_PART_W-1:0] vpn_at;
    input [ALB_VA_W-1:0] va;
    input [ALB_LEVEL_W-1:0] level;
    begin
      case (level)
        3'd0: vpn_at = va[ALB_PAGE_SHIFT+:VPN_PART_W];
        3'd1: vpn_at = va[ALB_PAGE_SHIFT+VPN_PART_W+:VPN_PART_W];
        3'd2: vpn_at = va[ALB_PAGE_SHIFT+2*VPN_PART_W+:VPN_PART_W];
        3'd3: vpn_at = va[ALB_PAGE_SHIFT+3*VPN_PART_W+:VPN_PART_W];
        default: vpn_at = va[ALB_PAGE_SHIFT+4*VPN_PART_W+:VPN_PART_W];
      endcase
    end
  endfunction
  // Second-stage PTE address; the 16 KiB root takes two more index bits
  function [ALB_PA_W-1:0] s2_pte_addr;
    input [ALB_PPN_W-1:0] table_ppn;
    input [ALB_VA_W-1:0] gpa;
    input [ALB_LEVEL_W-1:0] level;
    input is_root;
    reg [1:0] index_hi;
    begin
      case (level)
        3'd2: index_hi = gpa[39+:2];
        3'd3: index_hi = gpa[48+:2];
        default: index_hi = gpa[57+:2];
      endcase
      s2_pte_addr = {table_ppn[ALB_PPN_W-1:2], is_root ? index_hi : table_ppn[1:0],
                     vpn_at(gpa, level), 3'b000};
    end
  endfunction
  // Top table level of a second-stage mode
  function [ALB_LEVEL_W-1:0] s2_top_of;
    input [ALB_S2MODE_W-1:0] mode;
    begin
      s2_top_of = (mode == ALB_S2_SV39X4) ? 3'd2 : ((mode == ALB_S2_SV48X4) ? 3'd3 : 3'd4);
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Unpack the per-walk fields
  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_unpack
      assign wk_va[g] = wk_va_flat[g*ALB_VA_W+:ALB_VA_W];
      assign wk_mode[g] = wk_mode_flat[g*ALB_S1MODE_W+:ALB_S1MODE_W];
      assign wk_asid[g] = wk_asid_flat[g*ALB_ASID_W+:ALB_ASID_W];
      assign wk_vmid[g] = wk_vmid_flat[g*ALB_VMID_W+:ALB_VMID_W];
      assign wk_root[g] = wk_root_flat[g*ALB_PPN_W+:ALB_PPN_W];
      assign wk_s2mode[g] = wk_s2mode_flat[g*ALB_S2MODE_W+:ALB_S2MODE_W];
      assign wk_s2root[g] = wk_s2root_flat[g*ALB_PPN_W+:ALB_PPN_W];
      assign wk_gpa[g] = wk_gpa_flat[g*ALB_VA_W+:ALB_VA_W];
      assign wk_s1_level[g] = wk_s1_level_flat[g*ALB_LEVEL_W+:ALB_LEVEL_W];
      assign wk_level[g] = wk_level_flat[g*ALB_LEVEL_W+:ALB_LEVEL_W];
      assign wk_table[g] = wk_table_flat[g*ALB_PPN_W+:ALB_PPN_W];
    end
  endgenerate

  // Find the oldest walk in flight
  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_age
      assign oldest[g] = !st_free[g] &&
          ((younger_flat[g*ALB_WALK_N+:ALB_WALK_N] | st_free | (1 << g)) == {ALB_WALK_N{1'b1}});
    end
  endgenerate

  // Ask the record for a victim while a walk needs a slot
  assign need_slot = (chk_fire && chk_next) || (step_req != 0);

  // Keep the request once the check has issued it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_keep_q <= 1'b0;
    end else begin
      req_keep_q <= chk_fast || step_fire;
    end
  end

  // Register the oldest walk in flight
  always @(*) begin
    oldest_idx = {ALB_WALK_W{1'b0}};
    for (i = 0; i < ALB_WALK_N; i = i + 1) begin
      if (oldest[i]) begin
        oldest_idx = oldest_idx | i[ALB_WALK_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_q <= {ALB_WALK_N{1'b0}};
      oldest_idx_q <= {ALB_WALK_W{1'b0}};
    end else begin
      oldest_q <= oldest;
      oldest_idx_q <= oldest_idx;
    end
  end

  // Pick the walk-cache lookup of the next cycle from registered requests. A pick that a start
  // or the check stage's lookup preempts is held and waits, for at most PICK_WAIT_LAST cycles.
  wire [ALB_WALK_N-1:0] lk_cand;
  wire [ALB_WALK_N-1:0] lk_rr_grant;
  wire [ALB_WALK_W-1:0] lk_rr_idx;
  wire lk_asks;
  wire lk_held;
  wire [ALB_WALK_N-1:0] lk_next;
  wire [ALB_WALK_W-1:0] lk_next_idx;
  reg [ALB_WALK_N-1:0] lk_pick_q;
  reg [ALB_WALK_W-1:0] lk_pick_idx_q;

  // Leave the pick out of the candidates whether it fires or is held, to keep the start off the
  // round-robin. A held pick does not move the pointer, and the round-robin's grant is unused.
  assign lk_asks = (lk_req & lk_pick_q) != {ALB_WALK_N{1'b0}};
  assign lk_cand = lk_req & ~lk_pick_q;
  assign lk_held = lk_asks && (chk_spec_lk || start_lookup);

  alb_rr_arb #(
      .N  (ALB_WALK_N),
      .N_W(ALB_WALK_W)
  ) u_lk_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (lk_cand),
      .advance  (!lk_held),
      .grant    (lk_rr_grant),
      .grant_idx(lk_rr_idx)
  );

  assign lk_next = lk_held ? lk_pick_q :
      ((lk_cand != {ALB_WALK_N{1'b0}}) ? lk_rr_grant : {ALB_WALK_N{1'b0}});
  assign lk_next_idx = lk_held ? lk_pick_idx_q : lk_rr_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_pick_q <= {ALB_WALK_N{1'b0}};
      lk_pick_idx_q <= {ALB_WALK_W{1'b0}};
    end else begin
      lk_pick_q <= lk_next;
      lk_pick_idx_q <= lk_next_idx;
    end
  end

  assign lk_grant = lk_pick_q;
  assign lk_idx = lk_pick_idx_q;
  assign lk_fire = lk_asks && !chk_spec_lk && !start_lookup;

  // Count the cycles that the held lookup pick has waited, and flag the last one a cycle ahead.
  // While the flag is set the check stage sends no early read that takes the lookup port, and a
  // start asks through the lookup pick, because either could otherwise take the port every cycle.
  reg [PICK_WAIT_W-1:0] lk_wait_q;
  reg lk_due_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_wait_q <= {PICK_WAIT_W{1'b0}};
      lk_due_q  <= 1'b0;
    end else if (lk_held) begin
      lk_wait_q <= lk_due_q ? PICK_WAIT_LAST : lk_wait_q + 1'b1;
      lk_due_q  <= lk_due_q || (lk_wait_q == PICK_WAIT_LAST - 1'b1);
    end else begin
      lk_wait_q <= {PICK_WAIT_W{1'b0}};
      lk_due_q  <= 1'b0;
    end
  end

  assign lk_due = lk_due_q;

  // Pick the line-buffer request of the next cycle from registered requests, the oldest walk
  // first, then in turn. A sub-walk is a candidate with the lookup picked for it, so that its
  // first probe leaves in the cycle of its lookup. A pick that the check stage's request
  // preempts is held and waits, for at most PICK_WAIT_LAST cycles. Snoops that keep replaying
  // every walk would otherwise hold them all in step, so that none ends between two rewrites of
  // lines they share.
  wire [ALB_WALK_N-1:0] step_next_cand;
  wire step_held;
  wire [ALB_WALK_N-1:0] step_next;
  wire [ALB_WALK_W-1:0] step_next_idx;
  reg [ALB_WALK_N-1:0] step_pick_q;
  reg [ALB_WALK_W-1:0] step_pick_idx_q;
  reg oldest_last_q;

  assign step_next_cand = (step_cand & ~(step_fire ? step_grant : {ALB_WALK_N{1'b0}})) |
      (lk_next & wk_s2);
  assign step_held = ((step_req & step_pick_q) != {ALB_WALK_N{1'b0}}) && !step_fire &&
      ((step_pick_q & lk_grant) == {ALB_WALK_N{1'b0}});

  // Give the pick after an oldest-first pick to the round-robin. A pick that leaves takes its
  // walk out of the next pick anyway, so this costs the oldest walk nothing, but an oldest
  // sub-walk whose held lookup drops each of its picks would otherwise win every pick.
  assign oldest_step = ((step_next_cand & oldest_q) != {ALB_WALK_N{1'b0}}) && !oldest_last_q;

  alb_rr_arb #(
      .N  (ALB_WALK_N),
      .N_W(ALB_WALK_W)
  ) u_step_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (step_next_cand),
      .advance  (!step_held && !oldest_step),
      .grant    (rr_step_grant),
      .grant_idx(rr_step_idx)
  );

  assign step_next = step_held ? step_pick_q : oldest_step ? oldest_q :
      ((step_next_cand != {ALB_WALK_N{1'b0}}) ? rr_step_grant : {ALB_WALK_N{1'b0}});
  assign step_next_idx = step_held ? step_pick_idx_q : oldest_step ? oldest_idx_q : rr_step_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_pick_q <= {ALB_WALK_N{1'b0}};
      step_pick_idx_q <= {ALB_WALK_W{1'b0}};
      oldest_last_q <= 1'b0;
    end else begin
      step_pick_q <= step_next;
      step_pick_idx_q <= step_next_idx;
      if (!step_held) begin
        oldest_last_q <= oldest_step;
      end
    end
  end

  // Count the cycles that the held request pick has waited, and flag the last one a cycle
  // ahead. While the flag is set the check stage sends no early read.
  reg [PICK_WAIT_W-1:0] step_wait_q;
  reg step_due_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_wait_q <= {PICK_WAIT_W{1'b0}};
      step_due_q  <= 1'b0;
    end else if (step_held) begin
      step_wait_q <= step_due_q ? PICK_WAIT_LAST : step_wait_q + 1'b1;
      step_due_q  <= step_due_q || (step_wait_q == PICK_WAIT_LAST - 1'b1);
    end else begin
      step_wait_q <= {PICK_WAIT_W{1'b0}};
      step_due_q  <= 1'b0;
    end
  end

  assign step_due = step_due_q;

  assign step_grant = step_pick_q;
  assign step_idx = step_pick_idx_q;
  assign step_fire = !chk_spec && rec_alloc_ready && ((step_req & step_pick_q) != {ALB_WALK_N{1'b0}});
  assign step_addr = wk_hstep[step_idx] ?
      ((wk_s2mode[step_idx] == ALB_S2_BARE) ? hash_step_addr :
                                              {wk_table[step_idx], hash_step_addr[ALB_PAGE_SHIFT-1:0]}) :
                     wk_s2[step_idx] ?
      s2_pte_addr(wk_table[step_idx], wk_gpa[step_idx], wk_level[step_idx],
                  wk_level[step_idx] == s2_top_of(wk_s2mode[step_idx])) :
      {wk_table[step_idx], vpn_at(wk_va[step_idx], wk_level[step_idx]), 3'b000};
  assign step_pos = hash_positions[step_idx*ALB_HPOS_W+:ALB_HPOS_W];
  assign step_point = (wk_s2[step_idx] && wk_final[step_idx]) ? ALB_RP_FINAL :
                      wk_hashed[step_idx] ? bucket_point(step_pos, !wk_s2[step_idx]) :
                      !wk_s2[step_idx] ? read_point(wk_level[step_idx]) : sub_point(wk_s1_level[step_idx]);
  assign issue_point = chk_spec ? chk_point : step_point;

  assign we_lb_req_valid = chk_spec || step_fire;
  assign we_lb_req_walk = chk_spec ? chk_idx : step_idx;
  assign we_lb_req_addr = chk_spec ? spec_addr : step_addr;
  assign we_lb_req_bucket = !chk_spec && wk_hstep[step_idx];
  assign we_lb_req_keep = req_keep_q;

  assign we_wc_lk_valid = chk_lk || start_lookup || lk_fire;
  assign we_wc_lk_walk = chk_lk ? chk_idx : start_lookup ? pb_we_start_walk : lk_idx;
  assign we_wc_lk_stage = chk_lk || (!start_lookup && wk_s2[lk_idx]);
  assign we_wc_lk_mode = chk_lk ? {1'b0, wk_s2mode[chk_idx]} :
                         start_lookup ? start_mode :
                         wk_s2[lk_idx] ? {1'b0, wk_s2mode[lk_idx]} : wk_mode[lk_idx];
  assign we_wc_lk_asid = start_lookup ? pb_we_start_ctx[ALB_CTX_ASID_HI:ALB_CTX_ASID_LO] :
                                        wk_asid[lk_idx];
  assign we_wc_lk_vmid = chk_lk ? wk_vmid[chk_idx] : start_lookup ? start_vmid : wk_vmid[lk_idx];
  assign we_wc_lk_root = start_lookup ? pb_we_start_ctx[ALB_CTX_S1ROOT_HI:ALB_CTX_S1ROOT_LO] :
                                        wk_root[lk_idx];
  assign we_wc_lk_s2mode = chk_lk ? wk_s2mode[chk_idx] : start_lookup ? start_s2mode : wk_s2mode[lk_idx];
  assign we_wc_lk_s2root = chk_lk ? wk_s2root[chk_idx] : start_lookup ? start_s2root : wk_s2root[lk_idx];
  assign we_wc_lk_addr = chk_lk ? chk_gpa : start_lookup ? pb_we_start_va :
                         wk_s2[lk_idx] ? wk_gpa[lk_idx] : wk_va[lk_idx];
  assign we_wc_lk_gt_ok = chk_lk ? chk_next :
                          (!start_lookup && wk_s2[lk_idx] && !wk_final[lk_idx] && !wk_rewalk[lk_idx]);

  // Record consumed lines
  // A walk redirected with a restart pending reads without a slot. It will not check that read,
  // and a slot taken after the restart's release would stay and could later replay the walk
  // from a point that it has not reached again.
  assign rec_alloc_valid = (chk_fast || step_fire) && !wk_rs_valid[we_lb_req_walk];

  alb_walk_record #(
      .SLOT_N(REC_SLOTS),
      .SLOT_W(REC_SLOT_W)
  ) u_record (
      .clk            (clk),
      .rst_n          (rst_n),
      .rec_ctx_valid  (pb_we_start_valid),
      .rec_ctx_walk   (pb_we_start_walk),
      .rec_ctx_line   (pb_we_start_ctx_line),
      .rec_alloc_valid(rec_alloc_valid),
      .rec_alloc_walk (we_lb_req_walk),
      .rec_alloc_line (we_lb_req_addr[ALB_PA_W-1:ALB_LINE_SHIFT]),
      .rec_alloc_point(issue_point),
      .rec_alloc_ready(rec_alloc_ready),
      .rec_busy       (~st_free),
      .rec_need       (need_slot),
      .rec_victim     (victim),
      .rec_free_walks (rec_free_walks),
      .rec_free_points(rec_free_points),
      .rec_walk_counts(wk_count),
      .rec_snoop_valid(sn_we_inv_valid),
      .rec_snoop_line (sn_we_inv_line),
      .rec_amo_valid  (amo_inv_valid_q),
      .rec_amo_line   (amo_inv_line_q),
      .rec_amo_spare  (amo_inv_spare),
      .rec_hit_walks  (rec_hit_walks),
      .rec_hit_points (rec_hit_points),
      .rec_hit_counts (rec_hit_counts),
      .rec_hit_line   (rec_hit_line)
  );

endmodule
