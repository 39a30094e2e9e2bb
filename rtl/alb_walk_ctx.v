// Walk context

module alb_walk_ctx (
    clk,
    rst_n,
    start_valid,
    start_any,
    start_walk,
    start_ctxid,
    start_va,
    start_acc,
    start_mode,
    start_asid,
    start_vmid,
    start_root,
    start_s2mode,
    start_s2root,
    start_adue,
    start_s2adue,
    start_umode,
    start_lk,
    start_canon,
    start_inv,
    join_valid,
    join_acc,
    lk_grant,
    lk_answer,
    lk_hit,
    lk_level,
    lk_ppn,
    lk_index,
    lk_gt,
    lk_perm,
    step_grant,
    step_addr,
    rsp_valid,
    rsp_status,
    rsp_data,
    beat_valid,
    beat_data,
    beat_err,
    retry_wake,
    chk_grant,
    chk_next,
    chk_leaf,
    chk_update,
    chk_fast,
    chk_direct,
    chk_fault,
    chk_ppn,
    chk_size,
    chk_perm,
    chk_next_level,
    chk_next_addr,
    chk_table,
    chk_sub,
    chk_dr19,
    chk_resume,
    chk_gpa,
    chk_issue_addr,
    chk_rec_level,
    chk_rec_addr,
    hash_hit,
    hash_gpa,
    hash_turn,
    hash_pos,
    hash_restore_addr,
    line_valid,
    amo_grant,
    amo_done,
    amo_ok,
    amo_err,
    out_grant,
    fill_pending,
    fill_sent,
    fill_sent_gt,
    fill_done,
    fill_done_stage,
    fill_done_gt,
    fill_done_level,
    fill_ok,
    fill_index,
    inv_hit,
    snoop_hit,
    snoop_point,
    snoop_count,
    snoop_table,
    replay,
    victim,
    wk_state,
    wk_free,
    wk_open,
    wk_closing,
    wk_rsp,
    wk_free_slots,
    wk_free_point,
    wk_count,
    wk_hrestore,
    wk_hrestore_pos,
    wk_chk_req,
    wk_step_req,
    wk_lk_req,
    wk_amo_req,
    wk_out_req,
    wk_ctxid,
    wk_va,
    wk_acc,
    wk_mode,
    wk_asid,
    wk_vmid,
    wk_root,
    wk_s2mode,
    wk_s2root,
    wk_adue,
    wk_s2adue,
    wk_umode,
    wk_s2,
    wk_final,
    wk_gpa,
    wk_s1_level,
    wk_s1_perm,
    wk_s1_size,
    wk_s1_bare,
    wk_s2lk_pend,
    wk_upd_perm,
    wk_tbl_perm2,
    wk_dr19,
    wk_level,
    wk_table,
    wk_addr,
    wk_pte,
    wk_arrive_pte,
    wk_arrive_err,
    wk_send,
    wk_kind,
    wk_res_fault,
    wk_res_ppn,
    wk_res_size,
    wk_res_perm,
    wk_res_level,
    wk_res_span,
    wk_res_perm2,
    wk_res_s2,
    wk_res_gpa,
    wk_res_addr,
    wk_leaf_level,
    wk_leaf_addr,
    wk_rs_valid,
    wk_par_valid,
    wk_par_root,
    wk_par_index,
    wk_par2_valid,
    wk_par2_root,
    wk_par2_index,
    wk_gt_v,
    wk_gt_index,
    wk_fill_count,
    wk_older,
    wk_hash_ready
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Walk states
  localparam ST_W = 4;
  localparam ST_FREE = 4'd0;
  localparam ST_LOOKUP = 4'd1;
  localparam ST_LK_WAIT = 4'd2;
  localparam ST_STEP = 4'd3;
  localparam ST_LB_WAIT = 4'd4;
  localparam ST_BEAT = 4'd5;
  localparam ST_RETRY = 4'd6;
  localparam ST_CHECK = 4'd7;
  localparam ST_AMO = 4'd8;
  localparam ST_AMO_WAIT = 4'd9;
  localparam ST_RESULT = 4'd10;

  // Result kinds
  localparam KIND_DONE = 1'b0;
  localparam KIND_REDO = 1'b1;

  localparam ACC_N = 3;
  localparam LEVEL_N = 5;
  localparam [ALB_RP_W:0] POINT_NONE = {1'b1, {ALB_RP_W{1'b0}}};
  localparam HALF_SEL = 3;
  localparam VPN_PART_W = 9;

  // Bare first-stage leaf bits, U taken from the context
  localparam [ALB_PERM_W-1:0] BARE_PERM = 8'b1100_1111;

  input wire clk;
  input wire rst_n;

  // Start and join
  input wire start_valid;
  input wire start_any;
  input wire [ALB_WALK_W-1:0] start_walk;
  input wire [ALB_CTXID_W-1:0] start_ctxid;
  input wire [ALB_VA_W-1:0] start_va;
  input wire [ACC_N-1:0] start_acc;
  input wire [ALB_S1MODE_W-1:0] start_mode;
  input wire [ALB_ASID_W-1:0] start_asid;
  input wire [ALB_VMID_W-1:0] start_vmid;
  input wire [ALB_PPN_W-1:0] start_root;
  input wire [ALB_S2MODE_W-1:0] start_s2mode;
  input wire [ALB_PPN_W-1:0] start_s2root;
  input wire start_adue;
  input wire start_s2adue;
  input wire start_umode;
  input wire start_lk;
  input wire start_canon;
  input wire start_inv;
  input wire join_valid;
  input wire [ACC_N-1:0] join_acc;

  // Walk-cache lookup
  input wire lk_grant;
  input wire lk_answer;
  input wire lk_hit;
  input wire [ALB_LEVEL_W-1:0] lk_level;
  input wire [ALB_PPN_W-1:0] lk_ppn;
  input wire [ALB_WC_W-1:0] lk_index;
  input wire lk_gt;
  input wire [ALB_PERM_W-1:0] lk_perm;

  // Line buffer
  input wire step_grant;
  input wire [ALB_PA_W-1:0] step_addr;
  input wire rsp_valid;
  input wire [ALB_LB_ST_W-1:0] rsp_status;
  input wire [ALB_PTE_W-1:0] rsp_data;
  input wire beat_valid;
  input wire [ALB_AXI_DATA_W-1:0] beat_data;
  input wire beat_err;
  input wire retry_wake;

  // Check stage
  input wire chk_grant;
  input wire chk_next;
  input wire chk_leaf;
  input wire chk_update;
  input wire chk_fast;
  input wire chk_direct;
  input wire [ALB_FAULT_W-1:0] chk_fault;
  input wire [ALB_PPN_W-1:0] chk_ppn;
  input wire [ALB_SIZE_W-1:0] chk_size;
  input wire [ALB_PERM_W-1:0] chk_perm;
  input wire [ALB_LEVEL_W-1:0] chk_next_level;
  // The next address is taken whole, its line and word fields by the engine
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_PA_W-1:0] chk_next_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_PPN_W-1:0] chk_table;
  input wire chk_sub;
  input wire chk_dr19;
  input wire chk_resume;
  input wire [ALB_VA_W-1:0] chk_gpa;
  input wire [ALB_PA_W-1:0] chk_issue_addr;
  input wire [ALB_LEVEL_W-1:0] chk_rec_level;
  input wire [ALB_PA_W-1:0] chk_rec_addr;

  // Hashed bucket outcome and line
  input wire hash_hit;
  input wire [ALB_PA_W-1:0] hash_gpa;
  input wire hash_turn;
  input wire [ALB_HPOS_W-1:0] hash_pos;
  input wire [ALB_PA_W-1:0] hash_restore_addr;
  input wire line_valid;

  // AtomicCompare, result and fill stages
  input wire amo_grant;
  input wire amo_done;
  input wire amo_ok;
  input wire amo_err;
  input wire out_grant;
  input wire fill_pending;
  input wire fill_sent;
  input wire fill_sent_gt;
  input wire fill_done;
  input wire fill_done_stage;
  input wire fill_done_gt;
  input wire [ALB_LEVEL_W-1:0] fill_done_level;
  input wire fill_ok;
  input wire [ALB_WC_W-1:0] fill_index;

  // Restart sources
  input wire inv_hit;
  input wire snoop_hit;
  input wire [ALB_RP_W-1:0] snoop_point;
  input wire [ALB_RC_W-1:0] snoop_count;
  input wire [ALB_PPN_W-1:0] snoop_table;
  input wire replay;
  input wire victim;

  // Walk status
  output reg [ST_W-1:0] wk_state;
  output reg wk_free;
  output reg wk_open;
  output wire wk_closing;
  output wire wk_rsp;
  output wire wk_free_slots;
  output wire [ALB_RP_W-1:0] wk_free_point;
  output reg [ALB_RC_W-1:0] wk_count;
  output wire wk_hrestore;
  output wire [ALB_HPOS_W-1:0] wk_hrestore_pos;
  output wire wk_chk_req;
  output wire wk_step_req;
  output wire wk_lk_req;
  output wire wk_amo_req;
  output wire wk_out_req;

  // Walk request
  output reg [ALB_CTXID_W-1:0] wk_ctxid;
  output reg [ALB_VA_W-1:0] wk_va;
  output reg [ACC_N-1:0] wk_acc;
  output reg [ALB_S1MODE_W-1:0] wk_mode;
  output reg [ALB_ASID_W-1:0] wk_asid;
  output reg [ALB_VMID_W-1:0] wk_vmid;
  output reg [ALB_PPN_W-1:0] wk_root;
  output reg [ALB_S2MODE_W-1:0] wk_s2mode;
  output reg [ALB_PPN_W-1:0] wk_s2root;
  output reg wk_adue;
  output reg wk_s2adue;
  output reg wk_umode;

  // Sub-walk of the second stage
  output reg wk_s2;
  output reg wk_final;
  output reg [ALB_VA_W-1:0] wk_gpa;
  output reg [ALB_LEVEL_W-1:0] wk_s1_level;
  output reg [ALB_PERM_W-1:0] wk_s1_perm;
  output reg [ALB_SIZE_W-1:0] wk_s1_size;
  output wire wk_s1_bare;
  output reg wk_s2lk_pend;
  output reg [ALB_PERM_W-1:0] wk_upd_perm;
  output reg [ALB_PERM_W-1:0] wk_tbl_perm2;
  output reg wk_dr19;

  // Walk progress
  output reg [ALB_LEVEL_W-1:0] wk_level;
  output reg [ALB_PPN_W-1:0] wk_table;
  output reg [ALB_PA_W-1:0] wk_addr;
  output reg [ALB_PTE_W-1:0] wk_pte;
  output wire [ALB_PTE_W-1:0] wk_arrive_pte;
  output wire wk_arrive_err;

  // Walk result
  output reg wk_send;
  output reg wk_kind;
  output reg [ALB_FAULT_W-1:0] wk_res_fault;
  output reg [ALB_PPN_W-1:0] wk_res_ppn;
  output reg [ALB_SIZE_W-1:0] wk_res_size;
  output reg [ALB_PERM_W-1:0] wk_res_perm;
  output reg [ALB_LEVEL_W-1:0] wk_res_level;
  output reg [ALB_SIZE_W-1:0] wk_res_span;
  output reg [ALB_PERM_W-1:0] wk_res_perm2;
  output reg wk_res_s2;
  output reg [ALB_GPA_W-1:0] wk_res_gpa;
  output reg [ALB_PA_W-1:0] wk_res_addr;
  output reg [ALB_LEVEL_W-1:0] wk_leaf_level;
  output reg [ALB_PA_W-1:0] wk_leaf_addr;
  output reg wk_rs_valid;

  // Walk-cache links and age
  output wire [LEVEL_N-1:0] wk_par_valid;
  output wire [LEVEL_N-1:0] wk_par_root;
  output wire [LEVEL_N*ALB_WC_W-1:0] wk_par_index;
  output wire [LEVEL_N-1:0] wk_par2_valid;
  output wire [LEVEL_N-1:0] wk_par2_root;
  output wire [LEVEL_N*ALB_WC_W-1:0] wk_par2_index;
  output wire wk_gt_v;
  output wire [ALB_WC_W-1:0] wk_gt_index;
  output wire [1:0] wk_fill_count;
  output reg [ALB_WALK_N-1:0] wk_older;
  output wire wk_hash_ready;

  reg wk_err;
  reg [ALB_PTE_W-1:0] wk_s1_pte;
  reg [ALB_PA_W-1:0] wk_s1_addr;
  reg [ALB_PERM_W-1:0] wk_s1_upd;
  reg [ALB_PPN_W-1:0] wk_s1_gppn;
  wire dr19_done;
  reg wk_noncanon;
  reg wk_redir;
  reg [ALB_RP_W-1:0] wk_rs_point;
  reg [ALB_RP_W-1:0] rc_last_point;
  reg [ALB_RP_W-1:0] rc_prev_point;
  wire [ALB_RC_W-1:0] rc_age;
  wire snoop_fresh;
  wire snoop_take;
  reg [ALB_PPN_W-1:0] wk_rs_table;
  wire wk_ending;
  wire st_free;
  wire st_check;
  wire st_result;
  wire nested;
  wire ev_lookup;
  wire ev_lookup2;
  wire redirect;
  wire ev_hit;
  wire ev_beat;
  wire ev_amo_done;
  wire amo_fail;
  wire quiet;
  wire apply;
  wire rq_accept;
  wire rq_new;
  wire rq_below;
  reg [ALB_RP_W:0] rq_best;
  reg [ALB_PPN_W-1:0] rq_table;
  wire [ALB_RP_W-1:0] snoop_eff;
  wire [ALB_RP_W-1:0] amo_point;
  wire [ALB_RP_W-1:0] hash_read_point;
  wire [ALB_RP_W-1:0] rs_step;
  wire rs_bucket;
  wire rs_read;
  wire [ALB_LEVEL_W-1:0] rs_level;
  wire restart_any;

  // Table of each first-stage level, as a GPA, and its second-stage leaf bits
  reg [ALB_PA_W-1:0] lv_gpa[0:LEVEL_N-1];
  reg [ALB_PERM_W-1:0] lv_perm2[0:LEVEL_N-1];
  integer lv;
  wire [ALB_PTE_W-1:0] beat_half;
  wire [ALB_LEVEL_W-1:0] top;
  wire [ALB_LEVEL_W-1:0] s2top;
  wire [ALB_LEVEL_W-1:0] start_top;
  wire [ALB_LEVEL_W-1:0] lk_start_level;
  wire [ALB_PPN_W-1:0] lk_start_table;
  wire [ALB_VA_W-1:0] lk_start_gpa;
  wire [ALB_VA_W-1:0] amo_gpa;
  wire sub_start;
  wire wk_hashed;
  wire hash_step;
  wire hash_closing;
  wire ev_line;

  // Functions take whole fields and use the bits they need
  /* verilator lint_off UNUSEDSIGNAL */

  // Top table level of a first-stage or second-stage mode
  function [ALB_LEVEL_W-1:0] s1_top_of;
    input [ALB_S1MODE_W-1:0] mode;
    begin
      s1_top_of = (mode == ALB_S1_SV39) ? 3'd2 : ((mode == ALB_S1_SV48) ? 3'd3 : 3'd4);
    end
  endfunction

  function [ALB_LEVEL_W-1:0] s2_top_of;
    input [ALB_S2MODE_W-1:0] mode;
    begin
      s2_top_of = (mode == ALB_S2_SV39X4) ? 3'd2 : ((mode == ALB_S2_SV48X4) ? 3'd3 : 3'd4);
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

  // Top table levels
  assign top = s1_top_of(wk_mode);
  assign s2top = s2_top_of(wk_s2mode);
  assign start_top = s1_top_of(start_mode);
  assign nested = (wk_s2mode != ALB_S2_BARE);
  assign wk_s1_bare = (wk_mode == ALB_S1_BARE);

  // Qualify answers by state
  assign st_free = (wk_state == ST_FREE);
  assign st_check = (wk_state == ST_CHECK);
  assign st_result = (wk_state == ST_RESULT);
  assign ev_lookup = lk_answer && (wk_state == ST_LK_WAIT);
  assign ev_lookup2 = lk_answer && wk_s2lk_pend;
  assign redirect = ev_lookup2 && lk_hit;
  assign wk_rsp = rsp_valid && (wk_state == ST_LB_WAIT);
  assign ev_hit = wk_rsp && (rsp_status == ALB_LB_HIT) && !wk_redir && !redirect;
  assign ev_beat = beat_valid && !wk_redir && !redirect &&
                   ((wk_state == ST_BEAT) || (wk_rsp && (rsp_status == ALB_LB_WAIT)));
  assign ev_amo_done = amo_done && (wk_state == ST_AMO_WAIT);
  assign amo_fail = ev_amo_done && !amo_ok && !amo_err;

  // Take the PTE half named by bit 3 of the PTE address
  assign beat_half = wk_addr[HALF_SEL] ? beat_data[ALB_AXI_DATA_W-1:ALB_PTE_W] :
                                         beat_data[ALB_PTE_W-1:0];
  assign wk_arrive_pte = ev_beat ? beat_half : (ev_hit ? rsp_data : wk_pte);
  assign wk_arrive_err = ev_beat ? beat_err : (ev_hit ? 1'b0 : wk_err);

  // Close to joins when an error or a leaf-like PTE arrives, except the leaf of a guest table page
  assign wk_closing = hash_closing || (!hash_step && (ev_beat || ev_hit || st_check) &&
                      (wk_arrive_err || ((!wk_s2 || wk_final) && wk_arrive_pte[ALB_PTE_V] &&
                                         (wk_arrive_pte[ALB_PTE_R] || wk_arrive_pte[ALB_PTE_WRITE] ||
                                          wk_arrive_pte[ALB_PTE_X]))));

  // Check a hashed bucket only from the check state, where its compare outcome is held, and
  // close to joins there when the bucket holds a hit or the read failed
  assign wk_hashed = (wk_mode == ALB_S1_HASHED);
  assign hash_step = wk_hashed && !wk_s2;
  assign hash_closing = hash_step && st_check && (hash_hit || wk_err);
  assign wk_hash_ready = hash_step && st_check && !wk_rs_valid;
  assign ev_line = line_valid && (wk_state == ST_BEAT);

  // Request the shared stages; a redirected walk steps from the beat wait, replacing it, even
  // with a restart pending, because only a new read frees it from that wait
  assign wk_chk_req = !wk_rs_valid && !redirect && (hash_step ? (st_check && hash_turn) :
                                                                (st_check || ev_hit || ev_beat));
  assign wk_step_req = !redirect &&
                       ((!wk_rs_valid && (wk_state == ST_STEP)) || ((wk_state == ST_BEAT) && wk_redir) ||
                        (!wk_rs_valid && (wk_state == ST_LOOKUP) && wk_s2 && lk_grant));
  assign wk_lk_req = !wk_rs_valid && (wk_state == ST_LOOKUP) && !wk_noncanon;
  assign wk_amo_req = !wk_rs_valid && (wk_state == ST_AMO);
  assign wk_out_req = !wk_rs_valid && st_result;

  // Restart only with no answer or fill outstanding; an AtomicCompare is not waited for
  assign quiet = ((wk_state == ST_LOOKUP) || (wk_state == ST_STEP) || (wk_state == ST_RETRY) ||
                  st_check || (wk_state == ST_AMO) || (wk_state == ST_AMO_WAIT) || st_result) &&
                 (wk_fill_count == 2'd0) && !fill_pending && !wk_s2lk_pend && !wk_redir;
  assign apply = wk_rs_valid && quiet;
  assign wk_ending = (chk_grant && chk_direct) || (out_grant && wk_send);

  // A REDO waiting to leave takes no further restart, nor does a walk in the cycle that its
  // restart from the context lookup is applied, because a later point would win and keep the
  // old context
  assign rq_accept = !st_free && !wk_ending && !(st_result && wk_send && (wk_kind == KIND_REDO)) &&
                     !(apply && (wk_rs_point == ALB_RP_CTX));
  assign rq_new = rq_accept && (inv_hit || snoop_take || replay || victim || amo_fail);

  // Replay a hashed bucket under a second stage from the sub-walk of its page, whose translation
  // the walk no longer holds once it has moved on
  assign hash_read_point = ALB_RP_FIRST + {hash_pos, 1'b1};
  assign snoop_eff = (wk_hashed && nested && (snoop_point != ALB_RP_FINAL) &&
                      (snoop_point >= ALB_RP_FIRST) && snoop_point[0]) ?
                     {snoop_point[ALB_RP_W-1:1], 1'b0} : snoop_point;
  assign amo_point = (wk_s2 && wk_final) ? ALB_RP_FINAL :
                     wk_hashed ? (wk_s2 ? (hash_read_point - 1'b1) : hash_read_point) :
                     wk_s2 ? sub_point(wk_s1_level) : read_point(wk_level);

  // Merge restart requests, earliest point first
  always @(*) begin
    rq_best  = POINT_NONE;
    rq_table = wk_rs_table;
    if (wk_rs_valid && !apply) begin
      rq_best = {1'b0, wk_rs_point};
    end
    if (amo_fail && ({1'b0, amo_point} < rq_best)) begin
      rq_best  = {1'b0, amo_point};
      rq_table = wk_table;
    end
    if (snoop_take && ({1'b0, snoop_eff} < rq_best)) begin
      rq_best  = {1'b0, snoop_eff};
      rq_table = snoop_table;
    end
    if ((replay || victim) && ({1'b0, ALB_RP_START} < rq_best)) begin
      rq_best = {1'b0, ALB_RP_START};
    end
    if (inv_hit) begin
      rq_best = {1'b0, ALB_RP_CTX};
    end
  end

  // Compare each new request with the applied point on its own
  // The snoop and the victim arrive late, and a compare of the merged point would follow theirs.
  assign rq_below = (amo_fail && (amo_point < wk_rs_point)) ||
                    (snoop_take && (snoop_eff < wk_rs_point)) ||
                    ((replay || victim) && (ALB_RP_START < wk_rs_point)) ||
                    (inv_hit && (ALB_RP_CTX < wk_rs_point));

  // Release record slots at a restart request, again when it is applied, and at the end
  // A walk can still read between the request and the application, and the slots of those reads
  // belong to the pass that the restart abandons.
  assign wk_free_slots = wk_ending || rq_new || apply;
  assign wk_free_point = wk_ending ? ALB_RP_CTX :
                         (apply && !(rq_accept && rq_below)) ? wk_rs_point :
                         rq_best[ALB_RP_W-1:0];

  // Drop a snoop match made before a restart at or before its point
  // The compare reads the slots two cycles after the count it carries, so up to two restarts can
  // come between. Such a restart frees the matched slot and reads the line again after the CR.
  assign rc_age = wk_count - snoop_count;
  assign snoop_fresh = (rc_age == 2'd0) ||
                       ((rc_age == 2'd1) && (snoop_point < rc_last_point)) ||
                       ((rc_age == 2'd2) && (snoop_point < rc_last_point) &&
                        (snoop_point < rc_prev_point));
  assign snoop_take = snoop_hit && snoop_fresh;

  // Decode the pending restart point into a level, or a hashed bucket, and a read or a sub-walk
  assign rs_step = wk_rs_point - ALB_RP_FIRST;
  assign rs_bucket = wk_hashed && (wk_rs_point >= ALB_RP_FIRST) && (wk_rs_point != ALB_RP_FINAL);
  assign rs_read = rs_step[0];
  assign rs_level = 3'd4 - rs_step[ALB_LEVEL_W:1];
  assign wk_hrestore = apply && rs_bucket;
  assign wk_hrestore_pos = rs_step[ALB_HPOS_W:1];
  assign restart_any = apply && (wk_rs_point != ALB_RP_CTX) && (wk_rs_point != ALB_RP_START);

  // Count restarts and the end, keeping the points of the last two
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_count <= {ALB_RC_W{1'b0}};
      rc_last_point <= ALB_RP_CTX;
      rc_prev_point <= ALB_RP_CTX;
    end else if (wk_free_slots) begin
      wk_count <= wk_count + 1'b1;
      rc_last_point <= wk_free_point;
      rc_prev_point <= rc_last_point;
    end
  end

  // Free and open flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_free <= 1'b1;
      wk_open <= 1'b0;
    end else begin
      wk_free <= !start_valid && st_free;
      if (start_valid) begin
        wk_open <= 1'b1;
      end else if (wk_closing || wk_ending || (rq_new && (rq_best == {1'b0, ALB_RP_CTX}))) begin
        wk_open <= 1'b0;
      end
    end
  end

  // Request fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_ctxid <= {ALB_CTXID_W{1'b0}};
      wk_va <= {ALB_VA_W{1'b0}};
      wk_acc <= {ACC_N{1'b0}};
      wk_mode <= ALB_S1_BARE;
      wk_asid <= {ALB_ASID_W{1'b0}};
      wk_vmid <= {ALB_VMID_W{1'b0}};
      wk_root <= {ALB_PPN_W{1'b0}};
      wk_s2mode <= ALB_S2_BARE;
      wk_s2root <= {ALB_PPN_W{1'b0}};
      wk_adue <= 1'b0;
      wk_s2adue <= 1'b0;
      wk_umode <= 1'b0;
      wk_noncanon <= 1'b0;
      wk_older <= {ALB_WALK_N{1'b0}};
    end else if (start_valid) begin
      wk_ctxid <= start_ctxid;
      wk_va <= start_va;
      wk_acc <= start_acc;
      wk_mode <= start_mode;
      wk_asid <= start_asid;
      wk_vmid <= start_vmid;
      wk_root <= start_root;
      wk_s2mode <= start_s2mode;
      wk_s2root <= start_s2root;
      wk_adue <= start_adue;
      wk_s2adue <= start_s2adue;
      wk_umode <= start_umode;
      wk_noncanon <= !start_canon;
      wk_older <= {ALB_WALK_N{1'b0}};
    end else begin
      if (join_valid) begin
        wk_acc <= wk_acc | join_acc;
      end
      if (start_any) begin
        wk_older[start_walk] <= 1'b1;
      end
    end
  end

  // Pending restart
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_rs_valid <= 1'b0;
      wk_rs_point <= ALB_RP_CTX;
      wk_rs_table <= {ALB_PPN_W{1'b0}};
    end else if (start_valid) begin
      wk_rs_valid <= start_inv;
      wk_rs_point <= ALB_RP_CTX;
    end else begin
      wk_rs_valid <= rq_accept && (rq_new || (wk_rs_valid && !apply));
      wk_rs_point <= rq_best[ALB_RP_W-1:0];
      wk_rs_table <= rq_table;
    end
  end

  // Latch an arriving PTE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_pte <= {ALB_PTE_W{1'b0}};
      wk_err <= 1'b0;
    end else if (dr19_done) begin
      // The second-stage leaf may be checked in the cycle it arrives, so the restore goes first
      wk_pte <= wk_s1_pte;
      wk_err <= 1'b0;
    end else if (ev_beat || ev_hit) begin
      wk_pte <= wk_arrive_pte;
      wk_err <= wk_arrive_err;
    end else if (ev_line) begin
      wk_err <= 1'b0;
    end
  end

  // Keep the level and address of the first-stage leaf for the records of requests that fail it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_leaf_level <= {ALB_LEVEL_W{1'b0}};
      wk_leaf_addr  <= {ALB_PA_W{1'b0}};
    end else if (start_valid) begin
      wk_leaf_level <= {ALB_LEVEL_W{1'b0}};
      wk_leaf_addr  <= {ALB_PA_W{1'b0}};
    end else if (chk_grant && !wk_s2) begin
      wk_leaf_level <= chk_rec_level;
      wk_leaf_addr  <= chk_rec_addr;
    end
  end

  // Keep the first-stage leaf while its table page is walked again as a write
  assign dr19_done = wk_dr19 && wk_s2 &&
                     ((chk_grant && chk_resume && !chk_direct) || (ev_amo_done && amo_ok));
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_dr19 <= 1'b0;
      wk_s1_pte <= {ALB_PTE_W{1'b0}};
      wk_s1_addr <= {ALB_PA_W{1'b0}};
      wk_s1_upd <= {ALB_PERM_W{1'b0}};
      wk_s1_gppn <= {ALB_PPN_W{1'b0}};
    end else if (start_valid || apply || dr19_done) begin
      wk_dr19 <= 1'b0;
    end else if (chk_grant && chk_dr19) begin
      wk_dr19 <= 1'b1;
      wk_s1_pte <= wk_arrive_pte;
      wk_s1_addr <= wk_addr;
      wk_s1_upd <= chk_perm;
      wk_s1_gppn <= chk_ppn;
    end
  end

  // Track the second-stage lookup that can still move a sub-walk deeper
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_s2lk_pend <= 1'b0;
      wk_redir <= 1'b0;
    end else if (start_valid || apply) begin
      wk_s2lk_pend <= 1'b0;
      wk_redir <= 1'b0;
    end else begin
      if (ev_lookup2) begin
        wk_s2lk_pend <= 1'b0;
      end else if ((chk_grant && (chk_sub || chk_dr19) && chk_fast) || (lk_grant && wk_s2)) begin
        wk_s2lk_pend <= 1'b1;
      end
      if (redirect && ((wk_state == ST_BEAT) ||
                       ((wk_state == ST_LB_WAIT) && !(wk_rsp && (rsp_status != ALB_LB_WAIT))))) begin
        wk_redir <= 1'b1;
      end else if (wk_redir && (step_grant || (wk_rsp && (rsp_status != ALB_LB_WAIT)))) begin
        wk_redir <= 1'b0;
      end
    end
  end

  // Keep the second-stage leaf bits of the current first-stage table page
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_tbl_perm2 <= {ALB_PERM_W{1'b0}};
    end else if (restart_any && rs_read && !rs_bucket && (wk_rs_point != ALB_RP_FINAL)) begin
      wk_tbl_perm2 <= lv_perm2[rs_level];
    end else if (redirect && lk_gt) begin
      wk_tbl_perm2 <= lk_perm;
    end else if (chk_grant && chk_resume) begin
      wk_tbl_perm2 <= chk_perm;
    end else if (ev_amo_done && wk_s2 && !wk_final) begin
      wk_tbl_perm2 <= wk_upd_perm;
    end
  end

  // Keep the table GPA and the second-stage leaf bits of each first-stage level for a replay
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (lv = 0; lv < LEVEL_N; lv = lv + 1) begin
        lv_gpa[lv]   <= {ALB_PA_W{1'b0}};
        lv_perm2[lv] <= {ALB_PERM_W{1'b0}};
      end
    end else begin
      if (ev_lookup && nested) begin
        lv_gpa[lk_start_level] <= lk_start_gpa[ALB_PA_W-1:0];
      end else if (chk_grant && !chk_direct && !chk_dr19 && chk_sub && chk_next) begin
        lv_gpa[chk_next_level] <= chk_gpa[ALB_PA_W-1:0];
      end
      if (redirect && lk_gt) begin
        lv_perm2[wk_s1_level] <= lk_perm;
      end else if (chk_grant && chk_resume) begin
        lv_perm2[wk_s1_level] <= chk_perm;
      end else if (ev_amo_done && wk_s2 && !wk_final) begin
        lv_perm2[wk_s1_level] <= wk_upd_perm;
      end
    end
  end

  // Start table and GPA of a sub-walk after the first-stage lookup
  assign lk_start_level = lk_hit ? lk_level : top;
  assign lk_start_table = lk_hit ? lk_ppn : wk_root;
  // A hashed walk translates its first bucket
  assign lk_start_gpa = wk_hashed ? {{(ALB_VA_W - ALB_PA_W) {1'b0}}, hash_gpa} :
                                    {{(ALB_VA_W - ALB_PA_W) {1'b0}}, lk_start_table,
                                     vpn_at(wk_va, lk_start_level), 3'b000};
  assign amo_gpa = {{(ALB_VA_W - ALB_PA_W) {1'b0}}, wk_res_ppn, {ALB_PAGE_SHIFT{1'b0}}};
  assign sub_start = (chk_grant && (chk_sub || chk_dr19)) || (lk_grant && wk_s2);

  // Walk-cache links
  alb_walk_links u_links (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (start_valid),
      .restart        (apply),
      .s1_answer      (ev_lookup),
      .s1_top         (top),
      .s2_answer      (ev_lookup2),
      .s2_top         (s2top),
      .lk_hit         (lk_hit),
      .lk_gt          (lk_gt),
      .lk_level       (lk_level),
      .lk_index       (lk_index),
      .sub_start      (sub_start),
      .next_valid     (chk_grant && chk_next),
      .next_stage     (wk_s2),
      .next_level     (chk_next_level),
      .fill_sent      (fill_sent),
      .fill_sent_gt   (fill_sent_gt),
      .fill_done      (fill_done),
      .fill_done_stage(fill_done_stage),
      .fill_done_gt   (fill_done_gt),
      .fill_done_level(fill_done_level),
      .fill_ok        (fill_ok),
      .fill_index     (fill_index),
      .wk_par_valid   (wk_par_valid),
      .wk_par_root    (wk_par_root),
      .wk_par_index   (wk_par_index),
      .wk_par2_valid  (wk_par2_valid),
      .wk_par2_root   (wk_par2_root),
      .wk_par2_index  (wk_par2_index),
      .wk_gt_v        (wk_gt_v),
      .wk_gt_index    (wk_gt_index),
      .wk_fill_count  (wk_fill_count)
  );

  // Walk state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_state <= ST_FREE;
      wk_level <= {ALB_LEVEL_W{1'b0}};
      wk_table <= {ALB_PPN_W{1'b0}};
      wk_addr <= {ALB_PA_W{1'b0}};
      wk_s2 <= 1'b0;
      wk_final <= 1'b0;
      wk_gpa <= {ALB_VA_W{1'b0}};
      wk_s1_level <= {ALB_LEVEL_W{1'b0}};
      wk_s1_perm <= {ALB_PERM_W{1'b0}};
      wk_s1_size <= ALB_SIZE_4K;
      wk_upd_perm <= {ALB_PERM_W{1'b0}};
      wk_send <= 1'b0;
      wk_kind <= KIND_DONE;
      wk_res_fault <= ALB_FAULT_NONE;
      wk_res_ppn <= {ALB_PPN_W{1'b0}};
      wk_res_size <= ALB_SIZE_4K;
      wk_res_perm <= {ALB_PERM_W{1'b0}};
      wk_res_level <= {ALB_LEVEL_W{1'b0}};
      wk_res_span <= ALB_SIZE_4K;
      wk_res_perm2 <= {ALB_PERM_W{1'b1}};
      wk_res_s2 <= 1'b0;
      wk_res_gpa <= {ALB_GPA_W{1'b0}};
      wk_res_addr <= {ALB_PA_W{1'b0}};
    end else if (start_valid) begin
      // A bare first stage starts with the final sub-walk, the VA being the GPA
      wk_level <= (start_mode == ALB_S1_BARE) ? s2_top_of(start_s2mode) : start_top;
      wk_table <= (start_mode == ALB_S1_BARE) ? start_s2root : start_root;
      wk_s2 <= (start_mode == ALB_S1_BARE);
      wk_final <= (start_mode == ALB_S1_BARE);
      wk_gpa <= {start_va[ALB_VA_W-1:ALB_PAGE_SHIFT], {ALB_PAGE_SHIFT{1'b0}}};
      wk_s1_perm <= BARE_PERM | ({{(ALB_PERM_W - 1) {1'b0}}, start_umode} << ALB_PTE_U);
      wk_s1_size <= ALB_SIZE_512G;
      wk_send <= 1'b1;
      wk_kind <= KIND_DONE;
      wk_res_ppn <= {ALB_PPN_W{1'b0}};
      wk_res_size <= ALB_SIZE_4K;
      wk_res_span <= ALB_SIZE_4K;
      wk_res_perm <= {ALB_PERM_W{1'b0}};
      wk_res_perm2 <= {ALB_PERM_W{1'b1}};
      wk_res_addr <= {ALB_PA_W{1'b0}};
      wk_res_s2 <= 1'b0;
      wk_res_gpa <= {ALB_GPA_W{1'b0}};
      wk_res_level <= start_canon ? start_top : {ALB_LEVEL_W{1'b0}};
      if (!start_canon) begin
        wk_state <= ST_RESULT;
        wk_res_fault <= ALB_FAULT_PAGE;
      end else if ((start_mode == ALB_S1_BARE) && !gpa_fits(start_va, start_s2mode)) begin
        wk_state <= ST_RESULT;
        wk_res_fault <= ALB_FAULT_GUEST_PAGE;
        wk_res_s2 <= 1'b1;
        wk_res_gpa <= {start_va[ALB_GPA_W-1:ALB_PAGE_SHIFT], {ALB_PAGE_SHIFT{1'b0}}};
        wk_res_level <= {ALB_LEVEL_W{1'b0}};
      end else begin
        wk_state <= start_lk ? ST_LK_WAIT : ST_LOOKUP;
        wk_res_fault <= ALB_FAULT_NONE;
      end
    end else if (apply) begin
      // Restart from the context lookup, the walk start, a level or the final sub-walk
      if (wk_rs_point == ALB_RP_CTX) begin
        wk_state <= ST_RESULT;
        wk_send <= 1'b1;
        wk_kind <= KIND_REDO;
        wk_res_fault <= ALB_FAULT_NONE;
      end else if (wk_rs_point == ALB_RP_START) begin
        wk_state <= ST_RESULT;
        wk_send  <= 1'b0;
        wk_s2 <= wk_s1_bare;
        wk_final <= wk_s1_bare;
      end else if ((wk_rs_point == ALB_RP_FINAL) || !rs_read) begin
        // Translate the final page, a first-stage table or a bucket page again
        wk_state <= ST_LOOKUP;
        wk_s2 <= 1'b1;
        wk_final <= (wk_rs_point == ALB_RP_FINAL);
        wk_level <= s2top;
        wk_table <= wk_s2root;
        if (rs_bucket) begin
          wk_gpa <= {{(ALB_VA_W - ALB_PA_W) {1'b0}}, hash_restore_addr};
        end else if (wk_rs_point != ALB_RP_FINAL) begin
          wk_gpa <= {{(ALB_VA_W - ALB_PA_W) {1'b0}}, lv_gpa[rs_level]};
          wk_s1_level <= rs_level;
        end
      end else begin
        // Read the first-stage PTE or the bucket again, in the table of the snooped line
        wk_state <= ST_STEP;
        wk_table <= wk_rs_table;
        wk_s2 <= 1'b0;
        wk_final <= 1'b0;
        // The GPA of the PTE is kept too, because a walk of its table page again as a write
        // translates it
        if (!rs_bucket) begin
          wk_level <= rs_level;
          wk_gpa <= {{(ALB_VA_W - ALB_PA_W) {1'b0}}, lv_gpa[rs_level]};
        end
      end
    end else if (chk_grant) begin
      // Take the outcome of the check stage
      wk_res_fault <= chk_fault;
      wk_res_level <= chk_rec_level;
      wk_res_addr  <= chk_rec_addr;
      if (chk_direct) begin
        wk_state <= ST_FREE;
      end else if (chk_dr19) begin
        // Walk the table page again as a write to set its second-stage D
        wk_state <= chk_fast ? ST_LB_WAIT : ST_LOOKUP;
        wk_s2 <= 1'b1;
        wk_final <= 1'b0;
        wk_s1_level <= wk_level;
        wk_s1_perm <= chk_perm;
        wk_s1_size <= chk_size;
        wk_level <= s2top;
        wk_table <= wk_s2root;
        if (chk_fast) begin
          wk_addr <= chk_issue_addr;
        end
      end else if (chk_resume && wk_dr19) begin
        // Make the first-stage update through the refreshed table page
        wk_state <= ST_AMO;
        wk_s2 <= 1'b0;
        wk_level <= wk_s1_level;
        wk_table <= chk_ppn;
        wk_addr <= wk_s1_addr;
        wk_upd_perm <= wk_s1_upd;
        wk_res_ppn <= wk_s1_gppn;
        wk_res_s2 <= 1'b0;
        wk_res_perm <= wk_s1_perm;
      end else if (chk_leaf && chk_update) begin
        wk_state <= ST_AMO;
        wk_upd_perm <= chk_perm;
        wk_res_ppn <= chk_ppn;
        wk_res_s2 <= wk_s2;
        wk_res_gpa <= wk_gpa[ALB_GPA_W-1:0];
        if (!wk_s2) begin
          wk_s1_perm  <= chk_perm;
          wk_s1_size  <= chk_size;
          wk_res_size <= chk_size;
          wk_res_span <= chk_size;
          wk_res_perm <= chk_perm;
        end else if (wk_final) begin
          wk_res_size <= (wk_s1_bare || (chk_size < wk_s1_size)) ? chk_size : wk_s1_size;
          wk_res_span <= wk_s1_bare ? chk_size : wk_s1_size;
          wk_res_perm <= wk_s1_perm;
          wk_res_perm2 <= chk_perm;
        end else begin
          wk_res_perm <= {ALB_PERM_W{1'b0}};
        end
      end else if (chk_sub) begin
        // Translate the next table or the final page through the second stage
        wk_state <= chk_fast ? ST_LB_WAIT : ST_LOOKUP;
        wk_s2 <= 1'b1;
        wk_final <= !chk_next;
        wk_gpa <= chk_gpa;
        wk_level <= s2top;
        wk_table <= wk_s2root;
        if (chk_fast) begin
          wk_addr <= chk_issue_addr;
        end
        if (chk_next) begin
          wk_s1_level <= chk_next_level;
        end else begin
          wk_s1_perm <= chk_perm;
          wk_s1_size <= chk_size;
        end
      end else if (chk_resume) begin
        // Read the first-stage PTE through the translated table page
        wk_state <= chk_fast ? ST_LB_WAIT : ST_STEP;
        wk_s2 <= 1'b0;
        wk_level <= wk_s1_level;
        wk_table <= chk_ppn;
        if (chk_fast) begin
          wk_addr <= chk_issue_addr;
        end
      end else if (chk_next) begin
        wk_state <= chk_fast ? ST_LB_WAIT : ST_STEP;
        wk_level <= chk_next_level;
        wk_table <= chk_table;
        if (chk_fast) begin
          wk_addr <= chk_next_addr;
        end
      end
    end else if (redirect) begin
      // Continue the sub-walk below the deepest hit, or read the first-stage PTE at once
      wk_level <= lk_gt ? wk_s1_level : lk_level;
      wk_table <= lk_ppn;
      wk_s2 <= !lk_gt;
      if ((wk_state == ST_LB_WAIT) && wk_rsp && (rsp_status == ALB_LB_WAIT)) begin
        wk_state <= ST_BEAT;
      end else if ((wk_state != ST_LB_WAIT) && (wk_state != ST_BEAT)) begin
        wk_state <= ST_STEP;
      end else if (wk_rsp) begin
        wk_state <= ST_STEP;
      end
    end else begin
      case (wk_state)
        ST_LOOKUP: begin
          if (wk_noncanon) begin
            wk_state <= ST_RESULT;
            wk_send  <= 1'b1;
          end else if (lk_grant && wk_s2 && step_grant) begin
            wk_state <= ST_LB_WAIT;
            wk_addr  <= step_addr;
          end else if (lk_grant && wk_s2) begin
            wk_state <= ST_STEP;
          end else if (lk_grant) begin
            wk_state <= ST_LK_WAIT;
          end
        end
        ST_LK_WAIT: begin
          if (ev_lookup && nested) begin
            wk_s2 <= 1'b1;
            wk_final <= 1'b0;
            wk_s1_level <= lk_start_level;
            wk_gpa <= lk_start_gpa;
            wk_level <= s2top;
            wk_table <= wk_s2root;
            if (gpa_fits(lk_start_gpa, wk_s2mode)) begin
              wk_state <= ST_LOOKUP;
            end else begin
              wk_state <= ST_RESULT;
              wk_send <= 1'b1;
              wk_res_fault <= ALB_FAULT_GUEST_PAGE;
              wk_res_s2 <= 1'b1;
              wk_res_gpa <= lk_start_gpa[ALB_GPA_W-1:0];
              wk_res_level <= {ALB_LEVEL_W{1'b0}};
              wk_res_addr <= {ALB_PA_W{1'b0}};
            end
          end else if (ev_lookup) begin
            wk_state <= ST_STEP;
            wk_level <= lk_start_level;
            wk_table <= lk_start_table;
          end
        end
        ST_STEP: begin
          if (step_grant) begin
            wk_state <= ST_LB_WAIT;
            wk_addr  <= step_addr;
          end
        end
        ST_LB_WAIT: begin
          if (ev_hit || ev_beat) begin
            wk_state <= ST_CHECK;
          end else if (wk_rsp && (rsp_status == ALB_LB_WAIT)) begin
            wk_state <= ST_BEAT;
          end else if (wk_rsp && wk_redir) begin
            wk_state <= ST_STEP;
          end else if (wk_rsp) begin
            wk_state <= retry_wake ? ST_STEP : ST_RETRY;
          end
        end
        ST_BEAT: begin
          if (ev_beat || ev_line) begin
            wk_state <= ST_CHECK;
          end else if (wk_redir && step_grant) begin
            wk_state <= ST_LB_WAIT;
            wk_addr  <= step_addr;
          end
        end
        ST_RETRY: begin
          if (retry_wake) begin
            wk_state <= ST_STEP;
          end
        end
        ST_AMO: begin
          if (amo_grant) begin
            wk_state <= ST_AMO_WAIT;
          end
        end
        ST_AMO_WAIT: begin
          if (ev_amo_done && amo_ok && wk_s2 && wk_dr19) begin
            // Second-stage D is set; make the first-stage update
            wk_state <= ST_AMO;
            wk_s2 <= 1'b0;
            wk_level <= wk_s1_level;
            wk_table <= wk_res_ppn;
            wk_addr <= wk_s1_addr;
            wk_upd_perm <= wk_s1_upd;
            wk_res_ppn <= wk_s1_gppn;
            wk_res_s2 <= 1'b0;
            wk_res_perm <= wk_s1_perm;
          end else if (ev_amo_done && amo_ok && wk_s2 && !wk_final) begin
            // Read the first-stage PTE through the updated table page
            wk_state <= ST_STEP;
            wk_s2 <= 1'b0;
            wk_level <= wk_s1_level;
            wk_table <= wk_res_ppn;
          end else if (ev_amo_done && amo_ok && !wk_s2 && nested) begin
            // Translate the final page after the first-stage update
            wk_s2 <= 1'b1;
            wk_final <= 1'b1;
            wk_gpa <= amo_gpa;
            wk_level <= s2top;
            wk_table <= wk_s2root;
            if (gpa_fits(amo_gpa, wk_s2mode)) begin
              wk_state <= ST_LOOKUP;
            end else begin
              wk_state <= ST_RESULT;
              wk_send <= 1'b1;
              wk_res_fault <= ALB_FAULT_GUEST_PAGE;
              wk_res_s2 <= 1'b1;
              wk_res_gpa <= amo_gpa[ALB_GPA_W-1:0];
              wk_res_level <= {ALB_LEVEL_W{1'b0}};
              wk_res_addr <= {ALB_PA_W{1'b0}};
              wk_res_ppn <= {ALB_PPN_W{1'b0}};
            end
          end else if (ev_amo_done) begin
            wk_state <= ST_RESULT;
            wk_send  <= 1'b1;
            if (amo_err) begin
              wk_res_fault <= ALB_FAULT_ACCESS;
              wk_res_ppn   <= {ALB_PPN_W{1'b0}};
              wk_res_size  <= ALB_SIZE_4K;
            end
          end
        end
        ST_RESULT: begin
          if (out_grant) begin
            wk_state <= wk_send ? ST_FREE : ST_LOOKUP;
            if (wk_s2) begin
              wk_level <= s2top;
              wk_table <= wk_s2root;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

endmodule
