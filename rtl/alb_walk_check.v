// Walk engine check stage

module alb_walk_check (
    clk,
    rst_n,
    pb_we_start_va,
    wk_va_flat,
    wk_acc_flat,
    wk_mode_flat,
    wk_s2mode_flat,
    wk_s2root_flat,
    wk_adue,
    wk_s2adue,
    wk_umode,
    wk_s2,
    wk_final,
    wk_gpa_flat,
    wk_s1_level_flat,
    wk_s1_perm_flat,
    wk_tbl_perm2_flat,
    wk_level_flat,
    wk_addr_flat,
    hash_positions,
    arrive_err,
    wk_pte_flat,
    lb_we_take_s0,
    lb_we_beat_data,
    lb_we_beat_err,
    lb_we_rsp_valid,
    lb_we_rsp_walk,
    lb_we_rsp_status,
    lb_we_rsp_data,
    chk_req,
    hash_pass,
    wk_rewalk,
    hash_chk_sel,
    hash_chk_hit,
    hash_chk_entry,
    hash_next,
    hash_to_addr,
    hash_leaf,
    hash_fault,
    hash_update,
    hash_perm,
    hash_ppn,
    hash_size,
    hash_turn_walk,
    rec_alloc_ready,
    step_due,
    lk_due,
    start_mode,
    chk_grant,
    chk_idx,
    chk_fire,
    chk_pte,
    chk_next,
    chk_leaf,
    chk_fault,
    chk_recov,
    chk_update,
    chk_perm,
    chk_ppn,
    chk_size,
    chk_next_level,
    chk_next_addr,
    chk_part,
    chk_direct,
    chk_fast,
    chk_spec,
    chk_spec_lk,
    spec_addr,
    chk_sub_gpa,
    chk_rec_level,
    chk_rec_addr,
    chk_s2,
    chk_final,
    chk_nested,
    chk_sub,
    chk_resume,
    chk_lk,
    chk_rewalk,
    chk_rewalk_bad,
    chk_rewalk_dirty_only,
    chk_gpa,
    chk_gpa_bad,
    chk_issue_addr,
    chk_point,
    start_canon,
    wk_hashed,
    wk_hstep,
    chk_hashed
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ACC_N = 3;
  localparam VPN_PART_W = 9;
  localparam HALF_SEL = 3;

  input wire clk;
  input wire rst_n;

  // Start and join
  input wire [ALB_VA_W-1:0] pb_we_start_va;

  // Walk contexts
  input wire [ALB_WALK_N*ALB_VA_W-1:0] wk_va_flat;
  input wire [ALB_WALK_N*ACC_N-1:0] wk_acc_flat;
  input wire [ALB_WALK_N*ALB_S1MODE_W-1:0] wk_mode_flat;
  input wire [ALB_WALK_N*ALB_S2MODE_W-1:0] wk_s2mode_flat;
  input wire [ALB_WALK_N*ALB_PPN_W-1:0] wk_s2root_flat;
  input wire [ALB_WALK_N-1:0] wk_adue;
  input wire [ALB_WALK_N-1:0] wk_s2adue;
  input wire [ALB_WALK_N-1:0] wk_umode;
  input wire [ALB_WALK_N-1:0] wk_s2;
  input wire [ALB_WALK_N-1:0] wk_final;
  input wire [ALB_WALK_N*ALB_VA_W-1:0] wk_gpa_flat;
  input wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_s1_level_flat;
  input wire [ALB_WALK_N*ALB_PERM_W-1:0] wk_s1_perm_flat;
  input wire [ALB_WALK_N*ALB_PERM_W-1:0] wk_tbl_perm2_flat;
  input wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_level_flat;
  input wire [ALB_WALK_N*ALB_PA_W-1:0] wk_addr_flat;
  input wire [ALB_WALK_N-1:0] arrive_err;
  input wire [ALB_WALK_N*ALB_PTE_W-1:0] wk_pte_flat;
  input wire [ALB_WALK_N-1:0] wk_rewalk;
  input wire [ALB_S1MODE_W-1:0] start_mode;
  output wire [ALB_WALK_N-1:0] wk_hashed;
  output wire [ALB_WALK_N-1:0] wk_hstep;

  // Beats decided by the line buffer a cycle ahead, and the beat of this cycle
  input wire [ALB_WALK_N-1:0] lb_we_take_s0;
  input wire [ALB_AXI_DATA_W-1:0] lb_we_beat_data;
  input wire lb_we_beat_err;

  // Answers of the line buffer
  input wire lb_we_rsp_valid;
  input wire [ALB_WALK_W-1:0] lb_we_rsp_walk;
  input wire [ALB_LB_ST_W-1:0] lb_we_rsp_status;
  input wire [ALB_PTE_W-1:0] lb_we_rsp_data;

  // Check stage
  input wire [ALB_WALK_N-1:0] chk_req;
  output wire [ALB_WALK_N-1:0] chk_grant;
  output wire [ALB_WALK_W-1:0] chk_idx;
  output wire chk_fire;
  output wire [ALB_PTE_W-1:0] chk_pte;
  output wire chk_next;
  output wire chk_leaf;
  output wire [ALB_FAULT_W-1:0] chk_fault;
  output wire chk_recov;
  output wire chk_update;
  output wire [ALB_PERM_W-1:0] chk_perm;
  output wire [ALB_PPN_W-1:0] chk_ppn;
  output wire [ALB_SIZE_W-1:0] chk_size;
  output wire [ALB_LEVEL_W-1:0] chk_next_level;
  output wire [ALB_PA_W-1:0] chk_next_addr;
  output wire [ALB_WC_PART_W-1:0] chk_part;
  output wire chk_direct;
  output wire chk_fast;
  output wire chk_spec;
  output wire chk_spec_lk;
  output wire [ALB_PA_W-1:0] spec_addr;
  output wire [ALB_VA_W-1:0] chk_sub_gpa;
  output wire [ALB_LEVEL_W-1:0] chk_rec_level;
  output wire [ALB_PA_W-1:0] chk_rec_addr;
  output wire chk_s2;
  output wire chk_final;
  output wire chk_nested;
  output wire chk_sub;
  output wire chk_resume;
  output wire chk_lk;
  output wire chk_rewalk;
  output wire chk_rewalk_bad;
  output wire chk_rewalk_dirty_only;
  output wire [ALB_VA_W-1:0] chk_gpa;
  output wire chk_gpa_bad;
  output wire [ALB_PA_W-1:0] chk_issue_addr;
  output wire [ALB_RP_W-1:0] chk_point;
  output wire start_canon;
  output wire chk_hashed;

  // Hashed walks
  input wire [ALB_WALK_N*ALB_HPOS_W-1:0] hash_positions;
  input wire hash_pass;
  input wire [1:0] hash_chk_sel;
  input wire hash_chk_hit;
  input wire [ALB_PTE_W-1:0] hash_chk_entry;
  input wire hash_next;
  input wire [ALB_PA_W-1:0] hash_to_addr;
  input wire hash_leaf;
  input wire [ALB_FAULT_W-1:0] hash_fault;
  input wire hash_update;
  input wire [ALB_PERM_W-1:0] hash_perm;
  input wire [ALB_PPN_W-1:0] hash_ppn;
  input wire [ALB_SIZE_W-1:0] hash_size;
  input wire [ALB_WALK_W-1:0] hash_turn_walk;

  // Issue stage
  input wire rec_alloc_ready;
  input wire step_due;
  input wire lk_due;

  wire [ALB_HPOS_W-1:0] chk_pos;
  wire chk_err;
  wire spec_pointer;
  wire spec_leaf;
  wire [ALB_PPN_W-1:0] spec_page;
  wire [ALB_VA_W-1:0] spec_gpa;
  wire chk_pass;
  wire radix_pass;
  wire [ALB_VA_W-1:0] hash_gpa;
  wire radix_gpa_bad;
  wire hash_gpa_bad;
  wire [ALB_PA_W-1:0] hash_rec_addr;
  wire chk_issue;
  wire chk_cont;
  wire chk_table_read;
  wire chk_resume_read;
  wire [ALB_PA_W-1:0] chk_s2_root_addr;
  wire [ALB_VA_W-1:0] chk_va;
  wire [ACC_N-1:0] chk_acc;
  wire chk_s1_ok;
  wire [ACC_N-1:0] chk_s1_acc;
  wire radix_next;
  wire radix_leaf;
  wire [ALB_FAULT_W-1:0] radix_fault;
  wire radix_recov;
  wire hash_recov;
  wire radix_update;
  wire [ALB_PERM_W-1:0] radix_perm;
  wire [ALB_PPN_W-1:0] radix_ppn;
  wire [ALB_SIZE_W-1:0] radix_size;
  wire [ALB_LEVEL_W-1:0] radix_next_level;
  wire [ALB_VA_W-1:0] wk_va[0:ALB_WALK_N-1];
  wire [ACC_N-1:0] wk_acc[0:ALB_WALK_N-1];
  wire [ALB_S1MODE_W-1:0] wk_mode[0:ALB_WALK_N-1];
  wire [ALB_S2MODE_W-1:0] wk_s2mode[0:ALB_WALK_N-1];
  wire [ALB_PPN_W-1:0] wk_s2root[0:ALB_WALK_N-1];
  wire [ALB_VA_W-1:0] wk_gpa[0:ALB_WALK_N-1];
  wire [ALB_LEVEL_W-1:0] wk_s1_level[0:ALB_WALK_N-1];
  wire [ALB_PERM_W-1:0] wk_s1_perm[0:ALB_WALK_N-1];
  wire [ALB_PERM_W-1:0] wk_tbl_perm2[0:ALB_WALK_N-1];
  wire [ALB_LEVEL_W-1:0] wk_level[0:ALB_WALK_N-1];
  wire [ALB_PA_W-1:0] wk_addr[0:ALB_WALK_N-1];
  wire [ALB_PTE_W-1:0] wk_pte[0:ALB_WALK_N-1];
  wire [ALB_WALK_N-1:0] wk_half;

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
  // Page of a leaf PTE, with the VA bits below a superpage and an Svnapot page
  function [ALB_PPN_W-1:0] leaf_page;
    input [ALB_PTE_W-1:0] pte;
    input [ALB_VA_W-1:0] va;
    input [ALB_LEVEL_W-1:0] level;
    reg [ALB_PPN_W-1:0] ppn;
    begin
      ppn = pte[ALB_PTE_PPN_HI:ALB_PTE_PPN_LO];
      case (level)
        3'd0: leaf_page = (pte[ALB_PTE_N] && (ppn[3:0] == 4'b1000)) ?
            {ppn[ALB_PPN_W-1:4], va[ALB_PAGE_SHIFT+:4]} : ppn;
        3'd1: leaf_page = {ppn[ALB_PPN_W-1:VPN_PART_W], va[ALB_PAGE_SHIFT+:VPN_PART_W]};
        3'd2: leaf_page = {ppn[ALB_PPN_W-1:2*VPN_PART_W], va[ALB_PAGE_SHIFT+:2*VPN_PART_W]};
        default: leaf_page = {ppn[ALB_PPN_W-1:3*VPN_PART_W], va[ALB_PAGE_SHIFT+:3*VPN_PART_W]};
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
  // GPA within the second-stage width
  function gpa_fits;
    input [ALB_VA_W-1:0] gpa;
    input [ALB_S2MODE_W-1:0] mode;
    begin
      case (mode)
        ALB_S2_SV39X4: gpa_fits = (gpa[ALB_VA_W-1:41] == 0);
        ALB_S2_SV48X4: gpa_fits = (gpa[ALB_VA_W-1:50] == 0);
        default: gpa_fits = (gpa[ALB_VA_W-1:59] == 0);
      endcase
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Unpack the per-walk fields
  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_unpack
      assign wk_va[g] = wk_va_flat[g*ALB_VA_W+:ALB_VA_W];
      assign wk_acc[g] = wk_acc_flat[g*ACC_N+:ACC_N];
      assign wk_mode[g] = wk_mode_flat[g*ALB_S1MODE_W+:ALB_S1MODE_W];
      assign wk_s2mode[g] = wk_s2mode_flat[g*ALB_S2MODE_W+:ALB_S2MODE_W];
      assign wk_s2root[g] = wk_s2root_flat[g*ALB_PPN_W+:ALB_PPN_W];
      assign wk_gpa[g] = wk_gpa_flat[g*ALB_VA_W+:ALB_VA_W];
      assign wk_s1_level[g] = wk_s1_level_flat[g*ALB_LEVEL_W+:ALB_LEVEL_W];
      assign wk_s1_perm[g] = wk_s1_perm_flat[g*ALB_PERM_W+:ALB_PERM_W];
      assign wk_tbl_perm2[g] = wk_tbl_perm2_flat[g*ALB_PERM_W+:ALB_PERM_W];
      assign wk_level[g] = wk_level_flat[g*ALB_LEVEL_W+:ALB_LEVEL_W];
      assign wk_addr[g] = wk_addr_flat[g*ALB_PA_W+:ALB_PA_W];
      assign wk_pte[g] = wk_pte_flat[g*ALB_PTE_W+:ALB_PTE_W];
      assign wk_half[g] = wk_addr[g][HALF_SEL];
    end
  endgenerate

  // Pick the walk that the check stage serves in the next cycle, the walks of the next beat
  // first, lowest walk first, then in turn the walks that hold a PTE and are not checked now. A
  // walk whose PTE arrives in this cycle is picked in the next. A walk that loses a beat holds
  // its PTE and is picked in turn. The pick is kept in registers, so that every select of the
  // check cycle starts from flops, and the check fires only for a picked walk that still asks,
  // which drops the pick of a walk restarted or redirected since.
  wire [ALB_WALK_N-1:0] pick_beat;
  wire [ALB_WALK_N-1:0] pick_park;
  reg [ALB_WALK_N-1:0] pick_beat_lower;
  reg [ALB_WALK_W-1:0] pick_beat_idx;
  wire [ALB_WALK_N-1:0] pick_beat_grant;
  reg [ALB_WALK_N-1:0] pick_park_grant;
  reg [ALB_WALK_W-1:0] pick_park_idx;
  wire [ALB_WALK_N-1:0] pick_grant;
  wire [ALB_WALK_W-1:0] pick_idx;
  wire pick_beat_any;
  wire pick_park_any;
  wire pick_any;
  wire pick_from_beat;
  reg [ALB_WALK_N-1:0] chk_pick_q;
  reg [ALB_WALK_W-1:0] chk_pick_idx_q;
  reg chk_pick_any_q;
  reg chk_beat_q;
  reg chk_half_q;

  // Give the parked walks the pick after PARK_WAIT_LAST cycles in a row lost to beats. Beats of
  // walks that keep replaying could otherwise come in every cycle and hold them off without bound.
  // The loss depends on the beat, so it is registered alone and counted a cycle later: the count
  // holds the losses in a row before the registered one, and the pick is due when the registered
  // loss is the last one, which gives the bound of an undelayed count from registers alone.
  localparam PARK_WAIT_W = 3;
  localparam [PARK_WAIT_W-1:0] PARK_WAIT_LAST = 3'd7;
  reg park_lost_q;
  reg [PARK_WAIT_W-1:0] park_wait_q;
  wire park_due;

  assign park_due = park_lost_q && (park_wait_q == PARK_WAIT_LAST - 1'b1);

  assign pick_beat = lb_we_take_s0 & ~wk_hstep;
  assign pick_park = chk_req & ~chk_grant;
  assign pick_beat_any = (pick_beat != {ALB_WALK_N{1'b0}});
  assign pick_park_any = (pick_park != {ALB_WALK_N{1'b0}});
  assign pick_from_beat = pick_beat_any && !park_due;
  assign pick_any = pick_from_beat || pick_park_any;

  integer p;

  // Find the lowest walk of the beat. Each walk looks at every walk below it at once, and the
  // index is an OR of the one-hot, which keeps the late beat off a priority chain.
  always @(*) begin
    for (p = 0; p < ALB_WALK_N; p = p + 1) begin
      pick_beat_lower[p] = |(pick_beat & ({ALB_WALK_N{1'b1}} >> (ALB_WALK_N - p)));
    end
  end

  assign pick_beat_grant = pick_beat & ~pick_beat_lower;

  always @(*) begin
    pick_beat_idx = {ALB_WALK_W{1'b0}};
    for (p = 0; p < ALB_WALK_N; p = p + 1) begin
      pick_beat_idx = pick_beat_idx | ({ALB_WALK_W{pick_beat_grant[p]}} & p[ALB_WALK_W-1:0]);
    end
  end

  // Choose among the parked walks in turn. The pointer moves past the grant only when the parked
  // walks win the pick. That win depends on the beat, so it is registered and the pointer is
  // moved at the start of the next cycle, which keeps the beat off the pointer registers.
  reg [ALB_WALK_N-1:0] park_mask_q;
  reg [ALB_WALK_N-1:0] park_next_q;
  reg park_used_q;
  wire [ALB_WALK_N-1:0] park_mask;
  wire [ALB_WALK_N-1:0] park_masked;

  assign park_mask = park_used_q ? park_next_q : park_mask_q;
  assign park_masked = pick_park & park_mask;

  always @(*) begin
    pick_park_grant = {ALB_WALK_N{1'b0}};
    pick_park_idx = {ALB_WALK_W{1'b0}};
    for (p = ALB_WALK_N - 1; p >= 0; p = p - 1) begin
      if (pick_park[p]) begin
        pick_park_grant = {ALB_WALK_N{1'b0}};
        pick_park_grant[p] = 1'b1;
        pick_park_idx = p[ALB_WALK_W-1:0];
      end
    end
    for (p = ALB_WALK_N - 1; p >= 0; p = p - 1) begin
      if (park_masked[p]) begin
        pick_park_grant = {ALB_WALK_N{1'b0}};
        pick_park_grant[p] = 1'b1;
        pick_park_idx = p[ALB_WALK_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_mask_q <= {ALB_WALK_N{1'b1}};
      park_next_q <= {ALB_WALK_N{1'b1}};
      park_used_q <= 1'b0;
    end else begin
      park_mask_q <= park_mask;
      park_next_q <= ~((pick_park_grant << 1) - 1'b1) & ~pick_park_grant;
      park_used_q <= !pick_from_beat && pick_park_any;
    end
  end

  // Select the beat's walk or the parked walk last, since only the beat arrives late
  assign pick_grant = pick_from_beat ? pick_beat_grant : pick_park_grant;
  assign pick_idx = pick_from_beat ? pick_beat_idx : pick_park_idx;

  // Register each cycle in which a beat won over parked walks, and count the registered losses in
  // a row. A due pick never loses, so the count is cleared after it and stays within its width.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_lost_q <= 1'b0;
      park_wait_q <= {PARK_WAIT_W{1'b0}};
    end else begin
      park_lost_q <= pick_from_beat && pick_park_any;
      park_wait_q <= park_lost_q ? park_wait_q + 1'b1 : {PARK_WAIT_W{1'b0}};
    end
  end

  // Register the pick. The PTE half is used only for a beat's walk, so it is taken from the
  // beat's walk alone and needs no select by the beat decision.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pick_q <= {ALB_WALK_N{1'b0}};
      chk_pick_idx_q <= {ALB_WALK_W{1'b0}};
      chk_pick_any_q <= 1'b0;
      chk_beat_q <= 1'b0;
      chk_half_q <= 1'b0;
    end else begin
      chk_pick_q <= pick_grant;
      chk_pick_idx_q <= pick_idx;
      chk_pick_any_q <= pick_any;
      chk_beat_q <= pick_from_beat;
      chk_half_q <= |(pick_beat_grant & wk_half);
    end
  end

  // Check a HIT answer in its own cycle when nothing was picked, which keeps the line-buffer hit
  // to the check at two cycles; the answer's walk and status are registers of the line buffer
  wire chk_hit_now;
  wire [ALB_WALK_N-1:0] chk_hit_oh;
  wire [ALB_WALK_N-1:0] chk_sel;

  assign chk_hit_now = !chk_pick_any_q && lb_we_rsp_valid && (lb_we_rsp_status == ALB_LB_HIT);
  assign chk_hit_oh = {{(ALB_WALK_N - 1) {1'b0}}, chk_hit_now} << lb_we_rsp_walk;
  assign chk_sel = chk_pick_q | chk_hit_oh;

  // Take the PTE half of the beat, the PTE of the answer or the PTE the walk holds
  assign chk_grant = chk_sel & chk_req;
  assign chk_idx = chk_pick_any_q ? chk_pick_idx_q : lb_we_rsp_walk;
  assign chk_fire = (chk_grant != {ALB_WALK_N{1'b0}});
  assign chk_pte = chk_hit_now ? lb_we_rsp_data : !chk_beat_q ? wk_pte[chk_idx] :
      chk_half_q ? lb_we_beat_data[ALB_AXI_DATA_W-1:ALB_PTE_W] : lb_we_beat_data[ALB_PTE_W-1:0];
  assign chk_err = chk_hit_now ? 1'b0 : chk_beat_q ? lb_we_beat_err : arrive_err[chk_idx];

  // Check the PTE against its stage; a guest table page is checked for a read
  assign chk_s2 = wk_s2[chk_idx];
  assign chk_final = wk_final[chk_idx];
  assign chk_nested = (wk_s2mode[chk_idx] != ALB_S2_BARE);
  assign chk_table_read = chk_s2 && !chk_final;
  assign chk_va = chk_s2 ? wk_gpa[chk_idx] : wk_va[chk_idx];
  assign chk_acc = chk_table_read ? (wk_rewalk[chk_idx] ? 3'b011 : 3'b001) :
                   (chk_s2 && chk_final) ? (wk_acc[chk_idx] & chk_s1_acc) : wk_acc[chk_idx];

  // Carry only the accesses that passed the first-stage leaf into the final sub-walk, so a
  // joined access that the leaf denies sets no second-stage A or D. The pass needs A, D for a
  // write and the context's U, as in the pending buffer's check, because with update off a
  // clear A or D fails there.
  assign chk_s1_ok = wk_s1_perm[chk_idx][ALB_PTE_A] &&
                     (wk_s1_perm[chk_idx][ALB_PTE_U] == wk_umode[chk_idx]);
  assign chk_s1_acc = {wk_s1_perm[chk_idx][ALB_PTE_X] && chk_s1_ok,
                       wk_s1_perm[chk_idx][ALB_PTE_WRITE] && wk_s1_perm[chk_idx][ALB_PTE_D] && chk_s1_ok,
                       wk_s1_perm[chk_idx][ALB_PTE_R] && chk_s1_ok};

  alb_radix_step u_step (
      .rs_pte       (chk_pte),
      .rs_err       (chk_err),
      .rs_level     (wk_level[chk_idx]),
      .rs_va        (chk_va),
      .rs_acc       (chk_acc),
      .rs_umode     (wk_umode[chk_idx]),
      .rs_adue      (chk_s2 ? wk_s2adue[chk_idx] : wk_adue[chk_idx]),
      .rs_stage2    (chk_s2),
      .rs_table     (chk_table_read),
      .rs_next      (radix_next),
      .rs_leaf      (radix_leaf),
      .rs_fault     (radix_fault),
      .rs_update    (radix_update),
      .rs_new_perm  (radix_perm),
      .rs_ppn       (radix_ppn),
      .rs_size      (radix_size),
      .rs_next_level(radix_next_level),
      .rs_next_addr (chk_next_addr),
      .rs_fill_part (chk_part),
      .rs_pass      (radix_pass),
      .rs_recov     (radix_recov),
      .cn_va        (pb_we_start_va),
      .cn_mode      (start_mode),
      .cn_ok        (start_canon)
  );

  // Mark hashed walks
  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_hashed
      assign wk_hashed[g] = (wk_mode[g] == ALB_S1_HASHED);
      assign wk_hstep[g]  = wk_hashed[g] && !wk_s2[g];
    end
  endgenerate
  // A second-stage sub-walk of a hashed walk takes the radix checks
  assign chk_hashed = ((chk_grant & wk_hstep) != 0);

  // Select the radix or hashed outcome at the check stage
  assign chk_next   = chk_hashed ? hash_next : radix_next;
  assign chk_leaf   = chk_hashed ? hash_leaf : radix_leaf;
  assign chk_fault  = chk_hashed ? hash_fault : radix_fault;
  assign chk_update = chk_hashed ? hash_update : radix_update;
  assign chk_perm   = chk_hashed ? hash_perm : radix_perm;
  assign chk_ppn    = chk_hashed ? hash_ppn : radix_ppn;
  assign chk_size   = chk_hashed ? hash_size : radix_size;
  assign chk_next_level = chk_hashed ? wk_level[hash_turn_walk] : radix_next_level;
  assign chk_pass   = chk_hashed ? hash_pass : radix_pass;

  // Mark the recoverable faults; a hashed page fault is recoverable only as a miss, because a
  // hit entry that faults is misformed and a chain fault has its own cause
  assign hash_recov = (hash_fault == ALB_FAULT_PAGE) && !hash_chk_hit;
  assign chk_recov = chk_hashed ? hash_recov : radix_recov;

  // Name the hit entry in a hashed record, the last bucket for a chain fault or a read error,
  // and nothing for a miss
  assign hash_rec_addr = (arrive_err[hash_turn_walk] || (!hash_chk_hit && (hash_fault != ALB_FAULT_PAGE))) ?
                         wk_addr[hash_turn_walk] :
                         hash_chk_hit ? {wk_addr[hash_turn_walk][ALB_PA_W-1:ALB_LINE_SHIFT], hash_chk_sel,
                                         {(ALB_LINE_SHIFT - 2) {1'b0}}} : {ALB_PA_W{1'b0}};
  assign chk_rec_level = chk_hashed ? {ALB_LEVEL_W{1'b0}} : wk_level[chk_idx];
  assign chk_rec_addr = chk_hashed ? hash_rec_addr : wk_addr[chk_idx];

  // Start a sub-walk for the next first-stage table or the final page
  assign chk_sub = chk_fire && !chk_s2 && chk_nested &&
                   (chk_next || (chk_leaf && !chk_update && chk_pass));
  assign chk_gpa = chk_rewalk ? wk_gpa[chk_idx] :
                   chk_next ? {{(ALB_VA_W - ALB_PA_W) {1'b0}}, chk_next_addr} :
                              {{(ALB_VA_W - ALB_PA_W) {1'b0}}, chk_ppn, {ALB_PAGE_SHIFT{1'b0}}};
  // A hashed walk translates its next bucket or its hit entry's page
  assign hash_gpa = hash_next ? {{(ALB_VA_W - ALB_PA_W) {1'b0}}, hash_to_addr} :
                                {{(ALB_VA_W - ALB_PA_W) {1'b0}}, hash_ppn, {ALB_PAGE_SHIFT{1'b0}}};
  assign chk_sub_gpa = chk_hashed ? hash_gpa : chk_gpa;
  assign radix_gpa_bad = chk_sub && !gpa_fits(chk_gpa, wk_s2mode[chk_idx]);
  assign hash_gpa_bad = chk_sub && !gpa_fits(hash_gpa, wk_s2mode[chk_idx]);
  assign chk_gpa_bad = chk_hashed ? hash_gpa_bad : radix_gpa_bad;
  assign chk_s2_root_addr = s2_pte_addr(wk_s2root[chk_idx], chk_gpa, s2_top_of(wk_s2mode[chk_idx]),
                                        1'b1);

  // A first-stage update writes the guest table page, so its second-stage leaf needs W and D.
  // Walk the page again as a write when either is clear. The walk sets D where it may, and
  // otherwise faults on that leaf, whose level and address the record needs and which a
  // guest-table hit does not give.
  assign chk_rewalk = chk_fire && !chk_s2 && chk_nested && chk_leaf && chk_update &&
                    !(wk_tbl_perm2[chk_idx][ALB_PTE_WRITE] && wk_tbl_perm2[chk_idx][ALB_PTE_D]);
  // Note when A is already set, so the update is needed only for the writes
  assign chk_rewalk_dirty_only = chk_hashed ? hash_chk_entry[ALB_HE_A] : chk_pte[ALB_PTE_A];

  // Resume the first stage at the translated table page, or make the first-stage update
  assign chk_resume = chk_fire && chk_table_read && chk_leaf && !chk_update;
  // A hashed walk reads its bucket from the step arbiter, as a bucket request
  assign chk_resume_read = chk_resume && !wk_rewalk[chk_idx] && !wk_hashed[chk_idx];
  assign chk_rewalk_bad = chk_resume && wk_rewalk[chk_idx] &&
                        !(chk_perm[ALB_PTE_WRITE] && chk_perm[ALB_PTE_D]);

  // Issue the next read from the check stage, which holds the R-to-AR budget across stages
  assign chk_issue = chk_next || chk_sub || chk_rewalk || chk_resume_read;
  assign chk_cont = (chk_leaf && chk_update) || (chk_issue && !chk_gpa_bad) ||
                    (chk_resume && !chk_rewalk_bad);
  assign chk_direct = chk_fire && !chk_cont;
  assign chk_fast = chk_spec && chk_issue && !radix_gpa_bad && !chk_rewalk;
  assign chk_lk = chk_fast && chk_sub;
  assign chk_issue_addr = (chk_sub || chk_rewalk) ? chk_s2_root_addr :
                          chk_resume ? {chk_ppn, wk_gpa[chk_idx][ALB_PAGE_SHIFT-1:0]} :
                          chk_next_addr;
  // Point of the read issued from the check: the next level of a sub-walk, the first-stage PTE
  // after its table's sub-walk, or the first read of a new sub-walk or level
  assign chk_pos = hash_positions[chk_idx*ALB_HPOS_W+:ALB_HPOS_W];
  assign chk_point = (chk_s2 && chk_final) ? ALB_RP_FINAL :
                     (chk_s2 && wk_hashed[chk_idx]) ? bucket_point(chk_pos, 1'b0) :
                     (chk_s2 && chk_resume) ? read_point(wk_s1_level[chk_idx]) :
                     chk_s2 ? sub_point(wk_s1_level[chk_idx]) :
                     chk_rewalk ? sub_point(wk_level[chk_idx]) :
                     (chk_sub && !chk_next) ? ALB_RP_FINAL :
                     chk_sub ? sub_point(chk_next_level) : read_point(chk_next_level);

  // Send the read that the PTE names before its check is done, from the PTE's form alone, and
  // keep it in the next cycle only when the check issues exactly that read. This keeps the checks
  // off the line buffer's tag compare. A guest table page walked again as a write is never sent
  // early, because its address comes from the table's GPA and not from the PTE.
  // Send nothing early while a held request pick is due, nor with a lookup while a held lookup
  // pick is due. The walk then asks the issue stage like any walk.
  assign spec_pointer = chk_pte[ALB_PTE_V] && !chk_pte[ALB_PTE_R] && !chk_pte[ALB_PTE_WRITE] &&
                        !chk_pte[ALB_PTE_X];
  assign spec_leaf = chk_pte[ALB_PTE_V] &&
                     (chk_pte[ALB_PTE_R] || chk_pte[ALB_PTE_WRITE] || chk_pte[ALB_PTE_X]);
  assign chk_spec = chk_fire && !chk_hashed && rec_alloc_ready && !chk_err && !step_due &&
                    !(lk_due && !chk_s2 && chk_nested) &&
                    (spec_pointer || (spec_leaf && ((!chk_s2 && chk_nested) ||
                                                    (chk_table_read && !wk_rewalk[chk_idx] &&
                                                     !wk_hashed[chk_idx]))));
  assign chk_spec_lk = chk_spec && !chk_s2 && chk_nested;

  // Form the early address by concatenation: the next table's PTE, the root PTE of the
  // sub-walk of the next table or the final page, or the first-stage PTE in a translated page
  assign spec_page = leaf_page(chk_pte, chk_va, wk_level[chk_idx]);
  assign spec_gpa = spec_pointer ? {{(ALB_VA_W - ALB_PA_W) {1'b0}}, chk_next_addr} :
                                   {{(ALB_VA_W - ALB_PA_W) {1'b0}}, spec_page, {ALB_PAGE_SHIFT{1'b0}}};
  assign spec_addr = (!chk_s2 && chk_nested) ?
      s2_pte_addr(wk_s2root[chk_idx], spec_gpa, s2_top_of(wk_s2mode[chk_idx]), 1'b1) :
      spec_pointer ? chk_next_addr : {spec_page, wk_gpa[chk_idx][ALB_PAGE_SHIFT-1:0]};

endmodule
