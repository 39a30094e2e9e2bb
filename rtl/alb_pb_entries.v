// Pending-buffer entries

module alb_pb_entries (
    clk,
    rst_n,
    in_pb_valid,
    in_pb_client,
    in_pb_ctxid,
    in_pb_va,
    in_pb_acc,
    in_pb_tag,
    pb_alloc_entry,
    rg_pb_en,
    dq_push_return,
    rt_entry,
    lk_accept,
    dq_head,
    ctx_flush,
    lk2_valid_q,
    lk2_entry_q,
    lk2_drop,
    cc_pb_lk_rsp_valid,
    lk_hit,
    lk_miss,
    lk_fault,
    lk_fill_same,
    cc_pb_fill_valid,
    cc_pb_fill_ctxid,
    cc_pb_fill_fault,
    fl_try,
    fl_insert,
    fl_entry,
    c_valid,
    c_drop,
    c_entry,
    c_vpn,
    c_umode,
    c_asid,
    c_vmid,
    c_inv_size,
    c_disabled,
    c_bare,
    c_finish,
    c_joined,
    c_started,
    c_walk,
    c_fault,
    c_bare_perm,
    c_stall,
    we_pb_res_valid,
    we_pb_res_walk,
    we_pb_res_kind,
    we_pb_res_fault,
    we_pb_res_recov,
    we_pb_res_ppn,
    we_pb_res_size,
    we_pb_res_span,
    we_pb_res_perm,
    we_pb_res_perm2,
    we_pb_res_gpa,
    we_pb_res_level,
    we_pb_res_s2,
    we_pb_res_addr,
    we_pb_res_leaf_level,
    we_pb_res_leaf_addr,
    we_pb_res_write_only,
    cq_inv_valid,
    cq_inv_scope,
    cq_inv_ctxid,
    cq_inv_asid,
    cq_inv_vmid,
    cq_inv_va,
    rp_pick_valid,
    rp_pick_entry,
    cq_pb_rel_ctxid,
    sd_busy,
    sd_stall,
    sd_refuse,
    sd_entry,
    rl_retry,
    rl_answer,
    rl_suppress,
    st_cand,
    st_stalled,
    rl_ctx_match,
    pb_is_free,
    rt_req,
    fl_match,
    rp_ready,
    head_ctxid,
    head_vpn,
    head_acc,
    head_solo,
    fill_vpn,
    fill_acc,
    fill_solo,
    pb_client_q,
    pick_tag,
    pick_fault,
    pick_ppn,
    pick_size,
    pick_span,
    pick_perm,
    pick_ctxid,
    pick_vpn,
    pick_acc,
    pick_level,
    pick_s2,
    pick_gpa,
    pick_addr,
    stall_client,
    stall_tag,
    stall_fault,
    stall_ctxid,
    stall_vpn,
    stall_acc,
    stall_level,
    stall_s2,
    stall_gpa,
    stall_addr
);

  // Shared definitions, of which this unit uses a part
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Entry states
  localparam PB_ST_W = 4;
  localparam PB_ST_FREE = 4'd0;
  localparam PB_ST_QUEUED = 4'd1;
  localparam PB_ST_LOOKUP = 4'd2;
  localparam PB_ST_CTXQ = 4'd3;
  localparam PB_ST_PARKED = 4'd4;
  localparam PB_ST_WALK = 4'd5;
  localparam PB_ST_DONE = 4'd6;
  localparam PB_ST_RETURN = 4'd7;
  localparam PB_ST_STALLED = 4'd8;

  // Result kinds
  localparam PB_RES_DONE = 1'b0;
  localparam PB_RES_REDO = 1'b1;

  // Page number of a bare context's answer
  localparam PB_PPN_VPN_W = ALB_PPN_W;

  // VPN bit where each page size starts
  localparam PB_VPN_64K = 4;
  localparam PB_VPN_2M = 9;
  localparam PB_VPN_1G = 18;
  localparam PB_VPN_512G = 27;

  input wire clk;
  input wire rst_n;

  // Intake
  input wire in_pb_valid;
  input wire [ALB_CLI_W-1:0] in_pb_client;
  input wire [ALB_CTXID_W-1:0] in_pb_ctxid;
  // The page offset is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_VA_W-1:0] in_pb_va;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_ACC_W-1:0] in_pb_acc;
  input wire [ALB_TAG_W-1:0] in_pb_tag;
  input wire [ALB_PEND_W-1:0] pb_alloc_entry;
  input wire rg_pb_en;

  // Queue and lookup events
  input wire dq_push_return;
  input wire [ALB_PEND_W-1:0] rt_entry;
  input wire lk_accept;
  input wire [ALB_PEND_W-1:0] dq_head;
  input wire ctx_flush;
  input wire lk2_valid_q;
  input wire [ALB_PEND_W-1:0] lk2_entry_q;
  input wire lk2_drop;
  input wire cc_pb_lk_rsp_valid;
  input wire lk_hit;
  input wire lk_miss;
  input wire lk_fault;
  input wire lk_fill_same;
  input wire cc_pb_fill_valid;
  input wire [ALB_CTXID_W-1:0] cc_pb_fill_ctxid;
  input wire cc_pb_fill_fault;
  input wire fl_try;
  input wire fl_insert;
  input wire [ALB_PEND_W-1:0] fl_entry;

  // Dispatch decision
  input wire c_valid;
  input wire c_drop;
  input wire [ALB_PEND_W-1:0] c_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_VPN_W-1:0] c_vpn;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire c_umode;
  input wire [ALB_ASID_W-1:0] c_asid;
  input wire [ALB_VMID_W-1:0] c_vmid;
  input wire [ALB_SIZE_W-1:0] c_inv_size;
  input wire c_disabled;
  input wire c_bare;
  input wire c_finish;
  input wire c_joined;
  input wire c_started;
  input wire [ALB_WALK_W-1:0] c_walk;
  input wire [ALB_FAULT_W-1:0] c_fault;
  input wire [ALB_PERM_W-1:0] c_bare_perm;
  input wire c_stall;

  // Walk results
  input wire we_pb_res_valid;
  input wire [ALB_WALK_W-1:0] we_pb_res_walk;
  input wire we_pb_res_kind;
  input wire [ALB_FAULT_W-1:0] we_pb_res_fault;
  input wire we_pb_res_recov;
  input wire [ALB_PPN_W-1:0] we_pb_res_ppn;
  input wire [ALB_SIZE_W-1:0] we_pb_res_size;
  input wire [ALB_SIZE_W-1:0] we_pb_res_span;
  input wire [ALB_PERM_W-1:0] we_pb_res_perm;
  input wire [ALB_PERM_W-1:0] we_pb_res_perm2;
  input wire [ALB_GPA_W-1:0] we_pb_res_gpa;
  input wire [ALB_LEVEL_W-1:0] we_pb_res_level;
  input wire we_pb_res_s2;
  input wire [ALB_PA_W-1:0] we_pb_res_addr;
  input wire [ALB_LEVEL_W-1:0] we_pb_res_leaf_level;
  input wire [ALB_PA_W-1:0] we_pb_res_leaf_addr;
  input wire we_pb_res_write_only;

  // Invalidation
  input wire cq_inv_valid;
  input wire [ALB_SCOPE_W-1:0] cq_inv_scope;
  input wire [ALB_CTXID_W-1:0] cq_inv_ctxid;
  input wire [ALB_ASID_W-1:0] cq_inv_asid;
  input wire [ALB_VMID_W-1:0] cq_inv_vmid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_VA_W-1:0] cq_inv_va;
  /* verilator lint_on UNUSEDSIGNAL */

  // Response pick
  input wire rp_pick_valid;
  input wire [ALB_PEND_W-1:0] rp_pick_entry;

  // Stall decision and releases
  input wire [ALB_CTXID_W-1:0] cq_pb_rel_ctxid;
  input wire sd_busy;
  input wire sd_stall;
  input wire sd_refuse;
  input wire [ALB_PEND_W-1:0] sd_entry;
  input wire [ALB_PEND_N-1:0] rl_retry;
  input wire [ALB_PEND_N-1:0] rl_answer;
  input wire [ALB_PEND_N-1:0] rl_suppress;
  output wire [ALB_PEND_N-1:0] st_cand;
  output wire [ALB_PEND_N-1:0] st_stalled;
  output wire [ALB_PEND_N-1:0] rl_ctx_match;

  // Entry requests
  output wire [ALB_PEND_N-1:0] pb_is_free;
  output wire [ALB_PEND_N-1:0] rt_req;
  output wire [ALB_PEND_N-1:0] fl_match;
  output wire [ALB_PEND_N-1:0] rp_ready;

  // Fields of the queue head and of the fill bypass
  output wire [ALB_CTXID_W-1:0] head_ctxid;
  output wire [ALB_VPN_W-1:0] head_vpn;
  output wire [ALB_ACC_W-1:0] head_acc;
  output wire head_solo;
  output wire [ALB_VPN_W-1:0] fill_vpn;
  output wire [ALB_ACC_W-1:0] fill_acc;
  output wire fill_solo;

  // Fields of the picked response
  output reg [ALB_PEND_N*ALB_CLI_W-1:0] pb_client_q;
  output wire [ALB_TAG_W-1:0] pick_tag;
  output wire [ALB_FAULT_W-1:0] pick_fault;
  output wire [ALB_PPN_W-1:0] pick_ppn;
  output wire [ALB_SIZE_W-1:0] pick_size;
  output wire [ALB_SIZE_W-1:0] pick_span;
  output wire [ALB_PERM_W-1:0] pick_perm;
  output wire [ALB_CTXID_W-1:0] pick_ctxid;
  output wire [ALB_VPN_W-1:0] pick_vpn;
  output wire [ALB_ACC_W-1:0] pick_acc;
  output wire [ALB_LEVEL_W-1:0] pick_level;
  output wire pick_s2;
  output wire [ALB_GPA_W-1:0] pick_gpa;
  output wire [ALB_PA_W-1:0] pick_addr;

  // Fields of the entry under stall decision
  output wire [ALB_CLI_W-1:0] stall_client;
  output wire [ALB_TAG_W-1:0] stall_tag;
  output wire [ALB_FAULT_W-1:0] stall_fault;
  output wire [ALB_CTXID_W-1:0] stall_ctxid;
  output wire [ALB_VPN_W-1:0] stall_vpn;
  output wire [ALB_ACC_W-1:0] stall_acc;
  output wire [ALB_LEVEL_W-1:0] stall_level;
  output wire stall_s2;
  output wire [ALB_GPA_W-1:0] stall_gpa;
  output wire [ALB_PA_W-1:0] stall_addr;

  // Entry state, matched in parallel
  reg [PB_ST_W-1:0] pb_state_q[0:ALB_PEND_N-1];
  reg [ALB_CTXID_W-1:0] pb_ctxid_q[0:ALB_PEND_N-1];
  reg [ALB_VPN_W-1:0] pb_vpn_q[0:ALB_PEND_N-1];
  reg [ALB_ASID_W-1:0] pb_asid_q[0:ALB_PEND_N-1];
  reg [ALB_VMID_W-1:0] pb_vmid_q[0:ALB_PEND_N-1];
  reg [ALB_SIZE_W-1:0] pb_inv_size_q[0:ALB_PEND_N-1];
  reg [ALB_PEND_N-1:0] pb_known_q;
  reg [ALB_PEND_N-1:0] pb_umode_q;
  reg [ALB_WALK_W-1:0] pb_walk_q[0:ALB_PEND_N-1];

  // Entry payload
  reg [ALB_ACC_W-1:0] pb_acc_q[0:ALB_PEND_N-1];
  reg [ALB_TAG_W-1:0] pb_tag_q[0:ALB_PEND_N-1];
  reg [ALB_FAULT_W-1:0] pb_fault_q[0:ALB_PEND_N-1];
  reg [ALB_PPN_W-1:0] pb_ppn_q[0:ALB_PEND_N-1];
  reg [ALB_SIZE_W-1:0] pb_size_q[0:ALB_PEND_N-1];
  reg [ALB_SIZE_W-1:0] pb_span_q[0:ALB_PEND_N-1];
  reg [ALB_PERM_W-1:0] pb_perm_q[0:ALB_PEND_N-1];

  // Fault details of the entry's walk
  reg [ALB_LEVEL_W-1:0] pb_flevel_q[0:ALB_PEND_N-1];
  reg [ALB_PEND_N-1:0] pb_fs2_q;
  reg [ALB_GPA_W-1:0] pb_fgpa_q[0:ALB_PEND_N-1];
  reg [ALB_PA_W-1:0] pb_faddr_q[0:ALB_PEND_N-1];

  // Stall state: context STALL bit, fault awaiting its stall decision, stalling suppressed,
  // and answered by ABORT or STALL_TERM
  reg [ALB_PEND_N-1:0] pb_stall_ctx_q;
  reg [ALB_PEND_N-1:0] pb_cand_q;
  reg [ALB_PEND_N-1:0] pb_nostall_q;
  reg [ALB_PEND_N-1:0] pb_abort_q;

  // Fault that writes a record when sent, kept apart from the payload array for the response pick
  reg [ALB_PEND_N-1:0] pb_frec_q;

  // Request sent back by a fault for the writes only, which from then on walks alone
  reg [ALB_PEND_N-1:0] pb_solo_q;

  // Results
  wire res_back;
  wire res_done;
  wire res_ok_r1;
  wire res_ok_w1;
  wire res_ok_x1;
  wire res_ok_r2;
  wire res_ok_w2;
  wire res_ok_x2;
  wire res_allow_r2;
  wire res_allow_w2;
  wire res_allow_x2;
  wire [ALB_PERM_W-1:0] res_perm;

  // Invalidation match
  wire [ALB_VPN_W-1:0] inv_vpn;

  genvar e;

  // Write the request fields at allocation
  always @(posedge clk) begin
    if (in_pb_valid) begin
      pb_ctxid_q[pb_alloc_entry] <= in_pb_ctxid;
      pb_vpn_q[pb_alloc_entry]   <= in_pb_va[ALB_VA_W-1:ALB_PAGE_SHIFT];
      pb_acc_q[pb_alloc_entry]   <= in_pb_acc;
      pb_tag_q[pb_alloc_entry]   <= in_pb_tag;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_client_q <= {(ALB_PEND_N * ALB_CLI_W) {1'b0}};
    end else if (in_pb_valid) begin
      pb_client_q[pb_alloc_entry*ALB_CLI_W+:ALB_CLI_W] <= in_pb_client;
    end
  end

  // Read the queue head, the fill bypass and the picked response
  assign head_ctxid = pb_ctxid_q[dq_head];
  assign head_vpn = pb_vpn_q[dq_head];
  assign head_acc = pb_acc_q[dq_head];
  assign head_solo = pb_solo_q[dq_head];
  assign fill_vpn = pb_vpn_q[fl_entry];
  assign fill_acc = pb_acc_q[fl_entry];
  assign fill_solo = pb_solo_q[fl_entry];
  assign pick_tag = pb_tag_q[rp_pick_entry];
  assign pick_fault = pb_fault_q[rp_pick_entry];
  assign pick_ppn = pb_ppn_q[rp_pick_entry];
  assign pick_size = pb_size_q[rp_pick_entry];
  assign pick_span = pb_span_q[rp_pick_entry];
  assign pick_perm = pb_perm_q[rp_pick_entry];
  assign pick_ctxid = pb_ctxid_q[rp_pick_entry];
  assign pick_vpn = pb_vpn_q[rp_pick_entry];
  assign pick_acc = pb_acc_q[rp_pick_entry];
  assign pick_level = pb_flevel_q[rp_pick_entry];
  assign pick_s2 = pb_fs2_q[rp_pick_entry];
  assign pick_gpa = pb_fgpa_q[rp_pick_entry];
  assign pick_addr = pb_faddr_q[rp_pick_entry];
  assign stall_client = pb_client_q[sd_entry*ALB_CLI_W+:ALB_CLI_W];
  assign stall_tag = pb_tag_q[sd_entry];
  assign stall_fault = pb_fault_q[sd_entry];
  assign stall_ctxid = pb_ctxid_q[sd_entry];
  assign stall_vpn = pb_vpn_q[sd_entry];
  assign stall_acc = pb_acc_q[sd_entry];
  assign stall_level = pb_flevel_q[sd_entry];
  assign stall_s2 = pb_fs2_q[sd_entry];
  assign stall_gpa = pb_fgpa_q[sd_entry];
  assign stall_addr = pb_faddr_q[sd_entry];

  // Walk results, checked per attached request

  assign res_back = we_pb_res_valid && ((we_pb_res_kind == PB_RES_REDO) || cq_inv_valid);
  assign res_done = we_pb_res_valid && (we_pb_res_kind == PB_RES_DONE) && !cq_inv_valid;

  assign res_ok_r1 = we_pb_res_perm[ALB_PTE_R] && we_pb_res_perm[ALB_PTE_A];
  assign res_ok_w1 = we_pb_res_perm[ALB_PTE_WRITE] && we_pb_res_perm[ALB_PTE_A] && we_pb_res_perm[ALB_PTE_D];
  assign res_ok_x1 = we_pb_res_perm[ALB_PTE_X] && we_pb_res_perm[ALB_PTE_A];
  assign res_ok_r2 = we_pb_res_perm2[ALB_PTE_R] && we_pb_res_perm2[ALB_PTE_A] && we_pb_res_perm2[ALB_PTE_U];
  assign res_ok_w2 = we_pb_res_perm2[ALB_PTE_WRITE] && we_pb_res_perm2[ALB_PTE_A]
      && we_pb_res_perm2[ALB_PTE_D] && we_pb_res_perm2[ALB_PTE_U];
  assign res_ok_x2 = we_pb_res_perm2[ALB_PTE_X] && we_pb_res_perm2[ALB_PTE_A] && we_pb_res_perm2[ALB_PTE_U];
  assign res_allow_r2 = we_pb_res_perm2[ALB_PTE_R] && we_pb_res_perm2[ALB_PTE_U];
  assign res_allow_w2 = we_pb_res_perm2[ALB_PTE_WRITE] && we_pb_res_perm2[ALB_PTE_U];
  assign res_allow_x2 = we_pb_res_perm2[ALB_PTE_X] && we_pb_res_perm2[ALB_PTE_U];

  // Merge both stages into the response permissions
  assign res_perm = {
    we_pb_res_perm[ALB_PTE_D] & we_pb_res_perm2[ALB_PTE_D],
    1'b1,
    we_pb_res_perm[ALB_PTE_G],
    we_pb_res_perm[ALB_PTE_U],
    we_pb_res_perm[ALB_PTE_X] & we_pb_res_perm2[ALB_PTE_X],
    we_pb_res_perm[ALB_PTE_WRITE] & we_pb_res_perm2[ALB_PTE_WRITE],
    we_pb_res_perm[ALB_PTE_R] & we_pb_res_perm2[ALB_PTE_R],
    1'b1
  };

  assign inv_vpn = cq_inv_va[ALB_VA_W-1:ALB_PAGE_SHIFT];

  // Entry state machines

  generate
    for (e = 0; e < ALB_PEND_N; e = e + 1) begin : g_entry
      wire [PB_ST_W-1:0] st;
      wire alloc_here;
      wire pop_here;
      wire answer_here;
      wire c_head_here;
      wire c_here;
      wire c_leave;
      wire parked_fill;
      wire attached;
      wire write_only_back;
      wire acc_ok1;
      wire acc_ok2;
      wire acc_allow2;
      wire umode_ok;
      wire [ALB_FAULT_W-1:0] res_fault_e;
      wire res_s1_fail;
      wire res_s2_fail;
      wire [ALB_VPN_W-1:0] va_diff;
      wire [ALB_SIZE_W-1:0] isz;
      wire va_in_page;
      wire asid_eq;
      wire vmid_eq;
      wire inv_scope_hit;
      wire inv_hit;
      wire res_recov_e;
      wire stallable;
      wire c_frec;
      wire res_frec;
      wire sd_here;
      reg [PB_ST_W-1:0] st_d;

      assign st = pb_state_q[e];
      assign pb_is_free[e] = st == PB_ST_FREE;
      // Send released entries straight to the queue, unless a fill may bypass the lookup
      assign rt_req[e] = (st == PB_ST_RETURN)
          || ((st == PB_ST_PARKED) && parked_fill && !cc_pb_fill_fault && !fl_try);
      assign fl_match[e] = (st == PB_ST_PARKED) && parked_fill;
      // Hold a fault awaiting its stall decision, and while a decision waits, every response
      // that would take the record path in the next cycle
      assign rp_ready[e] = (st == PB_ST_DONE) && !pb_cand_q[e] && !(sd_busy && pb_frec_q[e]);
      assign st_cand[e] = (st == PB_ST_DONE) && pb_cand_q[e];
      assign st_stalled[e] = st == PB_ST_STALLED;
      assign rl_ctx_match[e] = pb_ctxid_q[e] == cq_pb_rel_ctxid;
      assign sd_here = (sd_stall || sd_refuse) && (sd_entry == e);

      assign alloc_here = in_pb_valid && (pb_alloc_entry == e);
      assign pop_here = lk_accept && (dq_head == e);
      assign answer_here = lk2_valid_q && (lk2_entry_q == e);
      assign c_head_here = c_entry == e;
      assign c_here = c_valid && c_head_here;
      // Take the dispatch from the head alone, not from the next state, to keep the fill notice
      // off the field enables
      assign c_leave = (st == PB_ST_CTXQ) && c_here && (c_finish || c_joined || c_started);
      assign parked_fill = cc_pb_fill_valid && (cc_pb_fill_ctxid == pb_ctxid_q[e]);
      assign attached = we_pb_res_valid && (pb_walk_q[e] == we_pb_res_walk);
      // Send a read or execute request back to walk alone when the fault is for the writes only
      assign write_only_back = we_pb_res_write_only && (pb_acc_q[e] != ALB_ACC_WRITE);

      // Check the access against both stages
      // Check the reserved access code as a read
      assign acc_ok1 = (pb_acc_q[e] == ALB_ACC_WRITE) ? res_ok_w1
          : (pb_acc_q[e] == ALB_ACC_EXEC) ? res_ok_x1 : res_ok_r1;
      assign acc_ok2 = (pb_acc_q[e] == ALB_ACC_WRITE) ? res_ok_w2
          : (pb_acc_q[e] == ALB_ACC_EXEC) ? res_ok_x2 : res_ok_r2;
      assign acc_allow2 = (pb_acc_q[e] == ALB_ACC_WRITE) ? res_allow_w2
          : (pb_acc_q[e] == ALB_ACC_EXEC) ? res_allow_x2 : res_allow_r2;
      assign umode_ok = pb_umode_q[e] == we_pb_res_perm[ALB_PTE_U];

      // A walk fault that carries the first-stage leaf goes only to requests passing its check
      assign res_s1_fail = we_pb_res_perm[ALB_PTE_V] && !(acc_ok1 && umode_ok);
      // A walk fault that carries the final second-stage leaf came from that leaf's update, so
      // it goes only to requests that the leaf allows. A and D are left out, because the
      // update sets them for every allowed request.
      assign res_s2_fail = we_pb_res_perm2[ALB_PTE_V] && acc_ok1 && umode_ok && !acc_allow2;
      assign res_fault_e = ((we_pb_res_fault != ALB_FAULT_NONE) && !res_s1_fail && !res_s2_fail) ?
          we_pb_res_fault
          : !(acc_ok1 && umode_ok) ? ALB_FAULT_PAGE
          : !acc_ok2 ? ALB_FAULT_GUEST_PAGE : ALB_FAULT_NONE;

      // Classify the request's own fault: the walk's mark, or recoverable when its own
      // permission, privilege or A/D check failed
      assign res_recov_e = ((we_pb_res_fault != ALB_FAULT_NONE) && !res_s1_fail && !res_s2_fail) ?
          we_pb_res_recov : (res_fault_e != ALB_FAULT_NONE);
      assign stallable = res_recov_e && pb_stall_ctx_q[e] && !pb_nostall_q[e];
      assign c_frec = (c_fault != ALB_FAULT_NONE) && (c_fault != ALB_FAULT_DISABLED);
      assign res_frec = res_fault_e != ALB_FAULT_NONE;

      // Match the INVAL scope, by VA within the entry's page
      assign va_diff = pb_vpn_q[e] ^ inv_vpn;
      assign isz = pb_inv_size_q[e];
      assign va_in_page = !(|va_diff[ALB_VPN_W-1:PB_VPN_512G])
          && ((isz >= ALB_SIZE_512G) || !(|va_diff[PB_VPN_512G-1:PB_VPN_1G]))
          && ((isz >= ALB_SIZE_1G) || !(|va_diff[PB_VPN_1G-1:PB_VPN_2M]))
          && ((isz >= ALB_SIZE_2M) || !(|va_diff[PB_VPN_2M-1:PB_VPN_64K]))
          && ((isz >= ALB_SIZE_64K) || !(|va_diff[PB_VPN_64K-1:0]));
      assign asid_eq = pb_asid_q[e] == cq_inv_asid;
      assign vmid_eq = pb_vmid_q[e] == cq_inv_vmid;
      assign inv_scope_hit = (cq_inv_scope == ALB_SCOPE_VA) ? (pb_known_q[e] && asid_eq && vmid_eq && va_in_page)
          : (cq_inv_scope == ALB_SCOPE_ASID) ? (pb_known_q[e] && asid_eq && vmid_eq)
          : (cq_inv_scope == ALB_SCOPE_VMID) ? (pb_known_q[e] && vmid_eq)
          : (cq_inv_scope == ALB_SCOPE_CTX) ? (pb_ctxid_q[e] == cq_inv_ctxid)
          : 1'b1;
      // An answer that software chose by ABORT or STALL_TERM is sent as it stands
      assign inv_hit = cq_inv_valid && inv_scope_hit && !pb_abort_q[e];

      // Next state
      always @(*) begin
        st_d = st;
        case (st)
          PB_ST_FREE: begin
            if (alloc_here) begin
              st_d = PB_ST_QUEUED;
            end
          end
          PB_ST_QUEUED: begin
            if (pop_here) begin
              st_d = ctx_flush ? PB_ST_RETURN : PB_ST_LOOKUP;
            end
          end
          PB_ST_LOOKUP: begin
            if (ctx_flush) begin
              st_d = PB_ST_RETURN;
            end else if (answer_here) begin
              if (!cc_pb_lk_rsp_valid || lk2_drop) begin
                st_d = PB_ST_RETURN;
              end else if (lk_hit) begin
                st_d = PB_ST_CTXQ;
              end else if (lk_fault) begin
                st_d = PB_ST_DONE;
              end else if (lk_miss && !lk_fill_same) begin
                st_d = PB_ST_PARKED;
              end else if (lk_miss && cc_pb_fill_fault) begin
                st_d = PB_ST_DONE;
              end else begin
                // RETRY, or a fill notice racing the MISS
                st_d = PB_ST_RETURN;
              end
            end
          end
          PB_ST_CTXQ: begin
            if (ctx_flush || (c_drop && c_head_here)) begin
              st_d = PB_ST_RETURN;
            end else if (c_here && c_finish) begin
              st_d = PB_ST_DONE;
            end else if (c_here && (c_joined || c_started)) begin
              st_d = PB_ST_WALK;
            end
          end
          PB_ST_PARKED: begin
            if (parked_fill && cc_pb_fill_fault) begin
              st_d = PB_ST_DONE;
            end else if (parked_fill && fl_insert && (fl_entry == e)) begin
              st_d = PB_ST_CTXQ;
            end else if (parked_fill) begin
              st_d = (dq_push_return && (rt_entry == e)) ? PB_ST_QUEUED : PB_ST_RETURN;
            end
          end
          PB_ST_WALK: begin
            if (attached && (res_back || (res_done && write_only_back))) begin
              st_d = PB_ST_RETURN;
            end else if (attached && res_done) begin
              st_d = PB_ST_DONE;
            end
          end
          PB_ST_DONE: begin
            if (inv_hit) begin
              st_d = PB_ST_RETURN;
            end else if (sd_stall && (sd_entry == e)) begin
              st_d = PB_ST_STALLED;
            end else if (rp_pick_valid && (rp_pick_entry == e)) begin
              st_d = PB_ST_FREE;
            end
          end
          PB_ST_STALLED: begin
            if (rl_answer[e]) begin
              st_d = PB_ST_DONE;
            end else if (rl_retry[e] || rl_suppress[e]) begin
              st_d = PB_ST_RETURN;
            end
          end
          default: begin
            if (dq_push_return && (rt_entry == e)) begin
              st_d = PB_ST_QUEUED;
            end
          end
        endcase
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pb_state_q[e] <= PB_ST_FREE;
          pb_known_q[e] <= 1'b0;
          pb_umode_q[e] <= 1'b0;
          pb_stall_ctx_q[e] <= 1'b0;
          pb_cand_q[e] <= 1'b0;
          pb_nostall_q[e] <= 1'b0;
          pb_abort_q[e] <= 1'b0;
          pb_frec_q[e] <= 1'b0;
          pb_solo_q[e] <= 1'b0;
        end else begin
          pb_state_q[e] <= st_d;

          // Follow the fault written below
          if (c_leave) begin
            pb_frec_q[e] <= c_frec;
          end else if (((st == PB_ST_LOOKUP) || (st == PB_ST_PARKED)) && (st_d == PB_ST_DONE)) begin
            pb_frec_q[e] <= rg_pb_en;
          end else if ((st == PB_ST_WALK) && (st_d == PB_ST_DONE)) begin
            pb_frec_q[e] <= res_frec;
          end

          // Await the stall decision of a stallable walk fault
          if ((st != PB_ST_DONE) && (st_d == PB_ST_DONE)) begin
            pb_cand_q[e] <= (st == PB_ST_WALK) && stallable;
          end else if (sd_here) begin
            pb_cand_q[e] <= 1'b0;
          end

          // Walk alone after a fault for the writes only, until freed
          // Joined again, the request could meet another write's walk that ends the same way.
          if (st_d == PB_ST_FREE) begin
            pb_solo_q[e] <= 1'b0;
          end else if ((st == PB_ST_WALK) && attached && res_done && write_only_back) begin
            pb_solo_q[e] <= 1'b1;
          end

          // Suppress stalling after a release that software did not ask for, until freed
          if (st_d == PB_ST_FREE) begin
            pb_nostall_q[e] <= 1'b0;
            pb_abort_q[e]   <= 1'b0;
          end else if ((st == PB_ST_STALLED) && rl_answer[e]) begin
            pb_abort_q[e] <= 1'b1;
          end else if ((st == PB_ST_STALLED) && rl_suppress[e]) begin
            pb_nostall_q[e] <= 1'b1;
          end

          if ((st == PB_ST_LOOKUP) && (st_d == PB_ST_DONE)) begin
            pb_known_q[e] <= 1'b0;
          end else if ((st == PB_ST_PARKED) && (st_d == PB_ST_DONE)) begin
            pb_known_q[e] <= 1'b0;
          end else if (c_leave) begin
            pb_known_q[e] <= !c_disabled;
            pb_umode_q[e] <= c_umode;
            pb_stall_ctx_q[e] <= c_stall;
          end
        end
      end

      // Context fields and results
      always @(posedge clk) begin
        if (c_leave) begin
          pb_asid_q[e] <= c_asid;
          pb_vmid_q[e] <= c_vmid;
          pb_inv_size_q[e] <= c_bare ? ALB_SIZE_4K : c_inv_size;
          pb_walk_q[e] <= c_walk;
          pb_fault_q[e] <= c_fault;
          pb_ppn_q[e] <= c_vpn[PB_PPN_VPN_W-1:0];
          pb_size_q[e] <= ALB_SIZE_4K;
          pb_span_q[e] <= ALB_SIZE_4K;
          pb_perm_q[e] <= c_bare_perm;
        end else if (((st == PB_ST_LOOKUP) || (st == PB_ST_PARKED)) && (st_d == PB_ST_DONE)) begin
          // Report a disabled block ahead of a context fault
          pb_fault_q[e] <= rg_pb_en ? ALB_FAULT_CONTEXT : ALB_FAULT_DISABLED;
        end else if ((st == PB_ST_WALK) && (st_d == PB_ST_DONE)) begin
          pb_fault_q[e] <= res_fault_e;
          pb_ppn_q[e]   <= we_pb_res_ppn;
          pb_size_q[e]  <= we_pb_res_size;
          pb_span_q[e]  <= we_pb_res_span;
          pb_perm_q[e]  <= res_perm;
          if (res_fault_e == ALB_FAULT_NONE) begin
            pb_inv_size_q[e] <= we_pb_res_span;
          end
        end
      end

      // Keep the walk's fault details for the record, none for a fault without a walk
      // A guest-page fault from the request's own check was found in the second stage, and a
      // request that fails the first-stage leaf names that leaf.
      always @(posedge clk) begin
        if ((st == PB_ST_WALK) && (st_d == PB_ST_DONE) && res_s1_fail) begin
          pb_flevel_q[e] <= we_pb_res_leaf_level;
          pb_fs2_q[e] <= 1'b0;
          pb_fgpa_q[e] <= {ALB_GPA_W{1'b0}};
          pb_faddr_q[e] <= we_pb_res_leaf_addr;
        end else if ((st == PB_ST_WALK) && (st_d == PB_ST_DONE)) begin
          pb_flevel_q[e] <= we_pb_res_level;
          pb_fs2_q[e] <= we_pb_res_s2 || (res_fault_e == ALB_FAULT_GUEST_PAGE);
          pb_fgpa_q[e] <= we_pb_res_gpa;
          pb_faddr_q[e] <= we_pb_res_addr;
        end else if ((st != PB_ST_DONE) && (st != PB_ST_STALLED) && (st_d == PB_ST_DONE)) begin
          pb_flevel_q[e] <= {ALB_LEVEL_W{1'b0}};
          pb_fs2_q[e] <= 1'b0;
          pb_fgpa_q[e] <= {ALB_GPA_W{1'b0}};
          pb_faddr_q[e] <= {ALB_PA_W{1'b0}};
        end
      end
    end
  endgenerate

endmodule
