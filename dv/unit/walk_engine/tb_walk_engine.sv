// Walk engine unit test

module walk_env #(
    parameter int SLOTS = 256,
    parameter int SLOT_W = 8,
    parameter bit POOL_TEST = 1'b0,
    parameter bit PICK_TEST = 1'b0,
    parameter int SEED = 1
) (
    input  logic clk,
    input  logic rst_n,
    output int   passed,
    output int   failed,
    output logic finished
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_walk_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int WALK_N = ALB_WALK_N;
  typedef logic [ALB_WALK_W-1:0] walk_t;
  localparam logic [2:0] SV39 = 3'd1;
  localparam logic [2:0] SV48 = 3'd2;
  localparam logic [2:0] SV57 = 3'd3;
  localparam logic [7:0] F_V = 8'h01;
  localparam logic [7:0] F_R = 8'h02;
  localparam logic [7:0] F_W = 8'h04;
  localparam logic [7:0] F_X = 8'h08;
  localparam logic [7:0] F_U = 8'h10;
  localparam logic [7:0] F_A = 8'h40;
  localparam logic [7:0] F_D = 8'h80;
  localparam logic [7:0] F_RWX = F_V | F_R | F_W | F_X | F_A | F_D;
  localparam logic [3:0] FAULT_NONE = 4'd0;
  localparam logic [3:0] FAULT_PAGE = 4'd1;
  localparam logic [3:0] FAULT_GUEST = 4'd2;
  localparam logic [3:0] FAULT_ACCESS = 4'd3;
  localparam logic [55:0] CTX_BASE = 56'h80_0000_0000;

  typedef struct {
    logic [15:0] ctxid;
    logic [2:0]  mode;
    logic [15:0] asid;
    logic [13:0] vmid;
    logic [43:0] root;
    logic        adue;
    logic        umode;
    logic [1:0]  s2mode;
    logic [43:0] s2root;
    logic        s2adue;
  } ctx_t;

  typedef struct {
    logic [3:0]  fault;
    logic [43:0] ppn;
    logic [2:0]  size;
    logic [7:0]  perm;
    logic [2:0]  level;
    bit          ad_missing;
    logic [7:0]  need;
    logic [2:0]  span;
    logic [7:0]  perm2;
    bit          s2;
    logic [58:0] gpa;
    bit          recov;
  } ref_t;

  typedef struct {
    int          walk;
    logic [55:0] addr;
    longint      due;
    bit          err;
  } beat_t;

  typedef struct {
    int          walk;
    logic [55:0] addr;
    logic [63:0] swap;
    logic [63:0] cmp;
    longint      due;
  } amo_t;

  // DUT ports
  logic pb_we_start_valid;
  logic [ALB_WALK_W-1:0] pb_we_start_walk;
  logic pb_we_start_alone;
  logic [15:0] pb_we_start_ctxid;
  logic [63:0] pb_we_start_va;
  logic [1:0] pb_we_start_acc;
  logic [198:0] pb_we_start_ctx;
  logic [49:0] pb_we_start_ctx_line;
  logic [ALB_WALK_N-1:0] we_pb_free;
  logic [ALB_WALK_N-1:0] we_pb_open;
  logic pb_we_join_valid;
  logic [ALB_WALK_W-1:0] pb_we_join_walk;
  logic [1:0] pb_we_join_acc;
  logic we_pb_join_ok;
  logic we_pb_res_valid;
  logic [ALB_WALK_W-1:0] we_pb_res_walk;
  logic we_pb_res_kind;
  logic [3:0] we_pb_res_fault;
  logic [43:0] we_pb_res_ppn;
  logic [2:0] we_pb_res_size;
  logic [2:0] we_pb_res_span;
  logic [7:0] we_pb_res_perm;
  logic [7:0] we_pb_res_perm2;
  logic [58:0] we_pb_res_gpa;
  logic we_pb_res_s2;
  logic [55:0] we_pb_res_addr;
  logic [2:0] we_pb_res_level;
  logic [2:0] we_pb_res_leaf_level;
  logic [55:0] we_pb_res_leaf_addr;
  logic we_pb_res_write_only;
  logic we_pb_res_recov;
  logic we_lb_req_valid;
  logic [ALB_WALK_W-1:0] we_lb_req_walk;
  logic [55:0] we_lb_req_addr;
  logic we_lb_req_bucket;
  logic we_lb_req_keep;
  logic lb_we_rsp_valid;
  logic [ALB_WALK_W-1:0] lb_we_rsp_walk;
  logic [1:0] lb_we_rsp_status;
  logic [63:0] lb_we_rsp_data;
  logic [15:0] lb_we_take_s0;
  logic lb_we_beat_valid;
  logic [ALB_WALK_N-1:0] lb_we_beat_walks;
  logic [127:0] lb_we_beat_data;
  logic lb_we_beat_err;
  logic lb_we_retry_wake;
  logic lb_we_line_valid = 1'b0;
  logic [ALB_WALK_W-1:0] lb_we_line_walk = '0;
  logic [511:0] lb_we_rsp_line = '0;
  logic [ALB_WALK_N-1:0] lb_we_wait_poison;
  logic [ALB_WALK_N-1:0] we_lb_leave;
  logic we_wc_lk_valid;
  logic [ALB_WALK_W-1:0] we_wc_lk_walk;
  logic we_wc_lk_stage;
  logic [2:0] we_wc_lk_mode;
  logic [15:0] we_wc_lk_asid;
  logic [13:0] we_wc_lk_vmid;
  logic [43:0] we_wc_lk_root;
  logic [1:0] we_wc_lk_s2mode;
  logic [43:0] we_wc_lk_s2root;
  logic [63:0] we_wc_lk_addr;
  logic we_wc_lk_gt_ok;
  logic wc_we_lk_valid;
  logic [ALB_WALK_W-1:0] wc_we_lk_walk;
  logic wc_we_lk_hit;
  logic [2:0] wc_we_lk_level;
  logic [43:0] wc_we_lk_ppn;
  logic [ALB_WC_W-1:0] wc_we_lk_index;
  logic we_wc_fill_valid;
  logic [ALB_WALK_W-1:0] we_wc_fill_walk;
  logic [2:0] we_wc_fill_part;
  logic [2:0] we_wc_fill_level;
  logic we_wc_fill_stage;
  logic [2:0] we_wc_fill_mode;
  logic [15:0] we_wc_fill_asid;
  logic [13:0] we_wc_fill_vmid;
  logic [43:0] we_wc_fill_root;
  logic [1:0] we_wc_fill_s2mode;
  logic [43:0] we_wc_fill_s2root;
  logic [63:0] we_wc_fill_addr;
  logic [43:0] we_wc_fill_ppn;
  logic [7:0] we_wc_fill_perm;
  logic [2:0] we_wc_fill_size;
  logic [49:0] we_wc_fill_line;
  logic we_wc_fill_parent_v;
  logic [ALB_WC_W-1:0] we_wc_fill_parent;
  logic we_wc_fill_gt_v;
  logic [ALB_WC_W-1:0] we_wc_fill_gt;
  logic wc_we_fill_done;
  logic [ALB_WALK_W-1:0] wc_we_fill_walk;
  logic wc_we_fill_ok;
  logic [ALB_WC_W-1:0] wc_we_fill_index;
  logic we_wc_rel_valid;
  logic [ALB_WALK_W-1:0] we_wc_rel_walk;
  logic [ALB_WALK_N-1:0] wc_we_replay;
  logic pb_we_starve;
  logic we_ax_amo_valid;
  logic ax_we_amo_ready;
  logic [ALB_WALK_W-1:0] we_ax_amo_walk;
  logic [55:0] we_ax_amo_addr;
  logic [63:0] we_ax_amo_cmp;
  logic [63:0] we_ax_amo_swap;
  logic ax_we_amo_done;
  logic [ALB_WALK_W-1:0] ax_we_amo_done_walk;
  logic ax_we_amo_done_ok;
  logic ax_we_amo_done_err;
  logic we_cq_amo_new;
  logic [ALB_WALK_W-1:0] we_cq_amo_new_walk;
  logic cq_inv_valid;
  logic [2:0] cq_inv_scope;
  logic [15:0] cq_inv_ctxid;
  logic [15:0] cq_inv_asid;
  logic [13:0] cq_inv_vmid;
  logic [63:0] cq_inv_va;
  logic sn_we_inv_valid;
  logic [49:0] sn_we_inv_line;

  alb_walk_engine #(
      .REC_SLOTS (SLOTS),
      .REC_SLOT_W(SLOT_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .pb_we_start_valid(pb_we_start_valid),
      .pb_we_start_walk(pb_we_start_walk),
      .pb_we_start_alone(pb_we_start_alone),
      .pb_we_start_ctxid(pb_we_start_ctxid),
      .pb_we_start_va(pb_we_start_va),
      .pb_we_start_acc(pb_we_start_acc),
      .pb_we_start_ctx(pb_we_start_ctx),
      .pb_we_start_ctx_line(pb_we_start_ctx_line),
      .we_pb_free(we_pb_free),
      .pb_we_starve(pb_we_starve),
      .we_pb_open(we_pb_open),
      .pb_we_join_valid(pb_we_join_valid),
      .pb_we_join_walk(pb_we_join_walk),
      .pb_we_join_acc(pb_we_join_acc),
      .we_pb_join_ok(we_pb_join_ok),
      .we_pb_res_valid(we_pb_res_valid),
      .we_pb_res_walk(we_pb_res_walk),
      .we_pb_res_kind(we_pb_res_kind),
      .we_pb_res_fault(we_pb_res_fault),
      .we_pb_res_ppn(we_pb_res_ppn),
      .we_pb_res_size(we_pb_res_size),
      .we_pb_res_span(we_pb_res_span),
      .we_pb_res_perm(we_pb_res_perm),
      .we_pb_res_perm2(we_pb_res_perm2),
      .we_pb_res_gpa(we_pb_res_gpa),
      .we_pb_res_level(we_pb_res_level),
      .we_pb_res_s2(we_pb_res_s2),
      .we_pb_res_addr(we_pb_res_addr),
      .we_pb_res_leaf_level(we_pb_res_leaf_level),
      .we_pb_res_leaf_addr(we_pb_res_leaf_addr),
      .we_pb_res_write_only(we_pb_res_write_only),
      .we_pb_res_recov(we_pb_res_recov),
      .we_lb_req_valid(we_lb_req_valid),
      .we_lb_req_walk(we_lb_req_walk),
      .we_lb_req_addr(we_lb_req_addr),
      .we_lb_req_bucket(we_lb_req_bucket),
      .we_lb_req_keep(we_lb_req_keep),
      .lb_we_rsp_valid(lb_we_rsp_valid),
      .lb_we_rsp_walk(lb_we_rsp_walk),
      .lb_we_rsp_status(lb_we_rsp_status),
      .lb_we_rsp_data(lb_we_rsp_data),
      .lb_we_take_s0(lb_we_take_s0),
      .lb_we_beat_valid(lb_we_beat_valid),
      .lb_we_beat_walks(lb_we_beat_walks),
      .lb_we_beat_data(lb_we_beat_data),
      .lb_we_beat_err(lb_we_beat_err),
      .lb_we_retry_wake(lb_we_retry_wake),
      .lb_we_line_valid(lb_we_line_valid),
      .lb_we_line_walk(lb_we_line_walk),
      .lb_we_rsp_line(lb_we_rsp_line),
      .lb_we_wait_poison(lb_we_wait_poison),
      .we_lb_leave(we_lb_leave),
      .we_wc_lk_valid(we_wc_lk_valid),
      .we_wc_lk_walk(we_wc_lk_walk),
      .we_wc_lk_stage(we_wc_lk_stage),
      .we_wc_lk_mode(we_wc_lk_mode),
      .we_wc_lk_asid(we_wc_lk_asid),
      .we_wc_lk_vmid(we_wc_lk_vmid),
      .we_wc_lk_root(we_wc_lk_root),
      .we_wc_lk_s2mode(we_wc_lk_s2mode),
      .we_wc_lk_s2root(we_wc_lk_s2root),
      .we_wc_lk_addr(we_wc_lk_addr),
      .we_wc_lk_gt_ok(we_wc_lk_gt_ok),
      .wc_we_lk_valid(wc_we_lk_valid),
      .wc_we_lk_walk(wc_we_lk_walk),
      .wc_we_lk_hit(wc_we_lk_hit),
      .wc_we_lk_level(wc_we_lk_level),
      .wc_we_lk_ppn(wc_we_lk_ppn),
      .wc_we_lk_index(wc_we_lk_index),
      .wc_we_lk_gt(1'b0),
      .wc_we_lk_perm(8'h00),
      .wc_we_lk_size(3'd0),
      .we_wc_fill_valid(we_wc_fill_valid),
      .we_wc_fill_walk(we_wc_fill_walk),
      .we_wc_fill_part(we_wc_fill_part),
      .we_wc_fill_level(we_wc_fill_level),
      .we_wc_fill_stage(we_wc_fill_stage),
      .we_wc_fill_mode(we_wc_fill_mode),
      .we_wc_fill_asid(we_wc_fill_asid),
      .we_wc_fill_vmid(we_wc_fill_vmid),
      .we_wc_fill_root(we_wc_fill_root),
      .we_wc_fill_s2mode(we_wc_fill_s2mode),
      .we_wc_fill_s2root(we_wc_fill_s2root),
      .we_wc_fill_addr(we_wc_fill_addr),
      .we_wc_fill_ppn(we_wc_fill_ppn),
      .we_wc_fill_perm(we_wc_fill_perm),
      .we_wc_fill_size(we_wc_fill_size),
      .we_wc_fill_line(we_wc_fill_line),
      .we_wc_fill_parent_v(we_wc_fill_parent_v),
      .we_wc_fill_parent(we_wc_fill_parent),
      .we_wc_fill_gt_v(we_wc_fill_gt_v),
      .we_wc_fill_gt(we_wc_fill_gt),
      .wc_we_fill_done(wc_we_fill_done),
      .wc_we_fill_walk(wc_we_fill_walk),
      .wc_we_fill_ok(wc_we_fill_ok),
      .wc_we_fill_index(wc_we_fill_index),
      .we_wc_rel_valid(we_wc_rel_valid),
      .we_wc_rel_walk(we_wc_rel_walk),
      .wc_we_replay(wc_we_replay),
      .we_ax_amo_valid(we_ax_amo_valid),
      .ax_we_amo_ready(ax_we_amo_ready),
      .we_ax_amo_walk(we_ax_amo_walk),
      .we_ax_amo_addr(we_ax_amo_addr),
      .we_ax_amo_cmp(we_ax_amo_cmp),
      .we_ax_amo_swap(we_ax_amo_swap),
      .ax_we_amo_done(ax_we_amo_done),
      .ax_we_amo_done_walk(ax_we_amo_done_walk),
      .ax_we_amo_done_ok(ax_we_amo_done_ok),
      .ax_we_amo_done_err(ax_we_amo_done_err),
      .we_cq_amo_new(we_cq_amo_new),
      .we_cq_amo_new_walk(we_cq_amo_new_walk),
      .cq_inv_valid(cq_inv_valid),
      .cq_inv_scope(cq_inv_scope),
      .cq_inv_ctxid(cq_inv_ctxid),
      .cq_inv_asid(cq_inv_asid),
      .cq_inv_vmid(cq_inv_vmid),
      .cq_inv_va(cq_inv_va),
      .sn_we_inv_valid(sn_we_inv_valid),
      .sn_we_inv_line(sn_we_inv_line)
  );

  // Checks
  task automatic check(input bit cond, input string msg);
    if (cond) begin
      passed++;
    end else begin
      failed++;
      $display("[%0t] FAIL: %s", $time, msg);
    end
  endtask

  // Memory image
  logic [63:0] mem[longint unsigned];
  longint unsigned next_page;
  bit err_addr[longint unsigned];
  bit amo_err_addr[longint unsigned];
  logic [63:0] amo_mutate[longint unsigned];
  bit hold_addr[longint unsigned];
  bit poison_addr[longint unsigned];
  int leaves;
  bit retry_addr[longint unsigned];
  longint cyc;

  function automatic logic [63:0] mem_rd(input logic [55:0] addr);
    longint unsigned key = longint'(addr) >> 3;
    return mem.exists(key) ? mem[key] : 64'd0;
  endfunction

  function automatic void mem_wr(input logic [55:0] addr, input logic [63:0] data);
    mem[longint'(addr)>>3] = data;
  endfunction

  function automatic logic [43:0] new_page();
    next_page++;
    return 44'(next_page);
  endfunction

  function automatic int top_level(input logic [2:0] mode);
    return (mode == SV39) ? 2 : (mode == SV48) ? 3 : 4;
  endfunction

  function automatic logic [8:0] vpn(input logic [63:0] va, input int level);
    return va[12+9*level+:9];
  endfunction

  function automatic logic [55:0] pte_addr(input logic [43:0] table_ppn, input logic [63:0] va,
                                           input int level);
    return {table_ppn, vpn(va, level), 3'b000};
  endfunction

  function automatic logic [63:0] make_pte(input logic [43:0] ppn, input logic [7:0] flags);
    return {10'd0, ppn, 2'b00, flags};
  endfunction

  // Build the path to a leaf and return the leaf PTE address
  function automatic logic [55:0] map(input ctx_t c, input logic [63:0] va, input int leaf_level,
                                      input logic [63:0] leaf);
    logic [43:0] table_ppn = c.root;
    logic [63:0] pte;
    for (int level = top_level(c.mode); level > leaf_level; level--) begin
      pte = mem_rd(pte_addr(table_ppn, va, level));
      if (!(pte[0] && pte[3:1] == 3'b000)) begin
        pte = make_pte(new_page(), F_V);
        mem_wr(pte_addr(table_ppn, va, level), pte);
      end
      table_ppn = pte[53:10];
    end
    mem_wr(pte_addr(table_ppn, va, leaf_level), leaf);
    return pte_addr(table_ppn, va, leaf_level);
  endfunction

  // Address of the PTE read at a level, following valid pointers
  function automatic logic [55:0] path_addr(input ctx_t c, input logic [63:0] va, input int level);
    logic [43:0] table_ppn = c.root;
    logic [63:0] pte;
    for (int l = top_level(c.mode); l > level; l--) begin
      pte = mem_rd(pte_addr(table_ppn, va, l));
      table_ppn = pte[53:10];
    end
    return pte_addr(table_ppn, va, level);
  endfunction

  function automatic logic [198:0] bundle(input ctx_t c);
    logic [198:0] b = '0;
    b[0] = 1'b1;
    b[3:1] = c.mode;
    b[6] = c.adue;
    b[23:8] = c.asid;
    b[37:24] = c.vmid;
    b[81:38] = c.root;
    b[5:4] = c.s2mode;
    b[7] = c.s2adue;
    b[125:82] = c.s2root;
    b[126] = c.umode;
    return b;
  endfunction

  // Reference walk from the behaviour rules, over the memory as it stands
  function automatic ref_t ref_walk(input ctx_t c, input logic [63:0] va, input logic [2:0] acc);
    ref_t r;
    logic [43:0] table_ppn = c.root;
    int top = top_level(c.mode);
    int sign_bit = (c.mode == SV39) ? 38 : (c.mode == SV48) ? 47 : 56;
    logic [63:0] pte;
    logic [43:0] ppn;
    logic [55:0] addr;
    bit pr, pw, px, uok;
    r = '{
        fault: FAULT_PAGE,
        ppn: 0,
        size: 0,
        perm: 0,
        level: 3'(top),
        ad_missing: 0,
        need: 0,
        span: 0,
        perm2: 8'hff,
        s2: 0,
        gpa: 0,
        recov: 0
    };
    // Report a non-canonical VA at level 0, since no PTE failed
    for (int b = sign_bit + 1; b < 64; b++) begin
      if (va[b] != va[sign_bit]) begin
        r.level = 3'd0;
        return r;
      end
    end
    for (int level = top; level >= 0; level--) begin
      r.level = 3'(level);
      addr = pte_addr(table_ppn, va, level);
      if (err_addr.exists(longint'(addr))) begin
        r.fault = FAULT_ACCESS;
        return r;
      end
      pte = mem_rd(addr);
      ppn = pte[53:10];
      // Only a clear V is recoverable; a misformed PTE is not
      r.recov = !pte[0];
      if (!pte[0] || pte[60:54] != 0 || pte[62:61] != 0) return r;
      if (pte[3:1] == 3'b000) begin
        if (pte[7] || pte[6] || pte[4] || pte[63] || level == 0) return r;
        table_ppn = ppn;
        continue;
      end
      if (pte[2] && !pte[1]) return r;
      if (level == 4) return r;
      if (pte[63] && !(level == 0 && ppn[3:0] == 4'b1000)) return r;
      if (level > 0 && (ppn & ((44'd1 << (9 * level)) - 1)) != 0) return r;
      uok = (pte[4] == c.umode);
      pr = acc[0] && pte[1] && uok;
      pw = acc[1] && pte[2] && uok;
      px = acc[2] && pte[3] && uok;
      r.need = ((pr || pw || px) ? F_A : 8'h00) | (pw ? F_D : 8'h00);
      if (c.adue && (((pr || pw || px) && !pte[6]) || (pw && !pte[7]))) begin
        if (amo_err_addr.exists(longint'(addr))) begin
          // The fault carries the leaf, so a request failing its check still gets a page fault
          r.fault = FAULT_ACCESS;
          r.perm  = pte[7:0] | r.need;
          return r;
        end
        r.ad_missing = 1;
      end
      r.fault = FAULT_NONE;
      r.perm  = pte[7:0];
      if (level == 0 && pte[63]) begin
        r.ppn  = {ppn[43:4], va[15:12]};
        r.size = 3'd1;
      end else if (level == 0) begin
        r.ppn  = ppn;
        r.size = 3'd0;
      end else begin
        r.ppn = (ppn & ~((44'd1 << (9 * level)) - 1)) | 44'(va[12+:36] & ((36'd1 << (9 * level)) - 1));
        r.size = 3'(level + 1);
      end
      return r;
    end
    return r;
  endfunction


  // Second stage: guest table pages sit at a fixed offset in physical memory
  localparam logic [43:0] GUEST_OFS = 44'h100_0000;

  function automatic int s2_top(input logic [1:0] s2mode);
    return (s2mode == 2'd1) ? 2 : (s2mode == 2'd2) ? 3 : 4;
  endfunction

  function automatic logic [55:0] s2_pte_addr(input logic [43:0] table_ppn, input logic [63:0] gpa,
                                              input int level, input bit root);
    logic [10:0] index;
    index = root ? 11'(gpa[12+9*level+:11]) : {2'b00, gpa[12+9*level+:9]};
    return 56'({table_ppn, 12'h000}) + 56'(index) * 8;
  endfunction

  // Map one guest-physical page at a level of the second stage
  function automatic logic [55:0] s2_map(input ctx_t c, input logic [63:0] gpa, input int leaf_level,
                                         input logic [63:0] leaf);
    logic [43:0] table_ppn = c.s2root;
    logic [63:0] pte;
    int top = s2_top(c.s2mode);
    for (int level = top; level > leaf_level; level--) begin
      pte = mem_rd(s2_pte_addr(table_ppn, gpa, level, level == top));
      if (!(pte[0] && pte[3:1] == 3'b000)) begin
        pte = make_pte(new_page(), F_V);
        mem_wr(s2_pte_addr(table_ppn, gpa, level, level == top), pte);
      end
      table_ppn = pte[53:10];
    end
    mem_wr(s2_pte_addr(table_ppn, gpa, leaf_level, leaf_level == top), leaf);
    return s2_pte_addr(table_ppn, gpa, leaf_level, leaf_level == top);
  endfunction

  // Guest table page, mapped for reads by the second stage
  function automatic logic [43:0] new_guest_page(input ctx_t c);
    logic [43:0] gp = new_page();
    void'(s2_map(c, {8'h00, gp, 12'h000}, 0, make_pte(gp + GUEST_OFS, F_RWX | F_U)));
    return gp;
  endfunction

  function automatic ctx_t new_nested_ctx(input logic [15:0] ctxid, input logic [2:0] mode,
                                          input logic [1:0] s2mode, input bit adue);
    ctx_t c = new_ctx(ctxid, mode, adue, 1'b1);
    c.s2mode = s2mode;
    c.s2adue = adue;
    next_page = (next_page + 4) & ~longint'(3);
    c.s2root = 44'(next_page);
    next_page += 4;
    if (mode != 0) c.root = new_guest_page(c);
    return c;
  endfunction

  // First-stage path in guest memory; returns the physical address of the leaf PTE
  function automatic logic [55:0] nmap(input ctx_t c, input logic [63:0] va, input int leaf_level,
                                       input logic [63:0] leaf);
    logic [43:0] table_ppn = c.root;
    logic [63:0] pte;
    for (int level = top_level(c.mode); level > leaf_level; level--) begin
      pte = mem_rd(pte_addr(table_ppn + GUEST_OFS, va, level));
      if (!(pte[0] && pte[3:1] == 3'b000)) begin
        pte = make_pte(new_guest_page(c), F_V);
        mem_wr(pte_addr(table_ppn + GUEST_OFS, va, level), pte);
      end
      table_ppn = pte[53:10];
    end
    mem_wr(pte_addr(table_ppn + GUEST_OFS, va, leaf_level), leaf);
    return pte_addr(table_ppn + GUEST_OFS, va, leaf_level);
  endfunction

  // Second-stage walk of a GPA from the behaviour rules; table reads need R, U and A
  function automatic bit s2_walk(input ctx_t c, input logic [63:0] gpa, input bit table_read,
                                 output logic [43:0] pa_ppn, output logic [2:0] size,
                                 output logic [7:0] perm, output int fault_level);
    logic [43:0] table_ppn = c.s2root;
    int top = s2_top(c.s2mode);
    int width = (c.s2mode == 2'd1) ? 41 : (c.s2mode == 2'd2) ? 50 : 59;
    logic [63:0] pte;
    logic [43:0] ppn;
    fault_level = 0;
    if ((gpa >> width) != 0) return 0;
    for (int level = top; level >= 0; level--) begin
      fault_level = level;
      pte = mem_rd(s2_pte_addr(table_ppn, gpa, level, level == top));
      ppn = pte[53:10];
      if (!pte[0] || pte[60:54] != 0 || pte[62:61] != 0) return 0;
      if (pte[3:1] == 3'b000) begin
        if (pte[7] || pte[6] || pte[4] || pte[63] || level == 0) return 0;
        table_ppn = ppn;
        continue;
      end
      if (pte[2] && !pte[1]) return 0;
      if (level == 4 || pte[63]) return 0;
      if (level > 0 && (ppn & ((44'd1 << (9 * level)) - 1)) != 0) return 0;
      if (table_read && !(pte[1] && pte[4] && (pte[6] || c.s2adue))) return 0;
      perm = pte[7:0] | ((c.s2adue && table_read) ? F_A : 8'h00);
      pa_ppn = (ppn & ~((44'd1 << (9 * level)) - 1)) | 44'(gpa[12+:36] & ((36'd1 << (9 * level)) - 1));
      size = (level == 0) ? 3'd0 : 3'(level + 1);
      return 1;
    end
    return 0;
  endfunction

  // Nested reference walk, tables with A and D set and every access passing the first stage
  function automatic ref_t nref_walk(input ctx_t c, input logic [63:0] va, input logic [2:0] acc);
    ref_t r;
    logic [43:0] table_ppn = c.root;
    logic [43:0] pa_ppn;
    logic [2:0] s2size;
    logic [7:0] s2perm;
    logic [63:0] gpa;
    logic [63:0] pte;
    logic [43:0] ppn;
    int flevel;
    r = '{
        fault: FAULT_GUEST,
        ppn: 0,
        size: 0,
        perm: 0,
        level: 0,
        ad_missing: 0,
        need: 0,
        span: 0,
        perm2: 8'hff,
        s2: 1,
        gpa: 0,
        recov: 0
    };
    if (c.mode == 0) begin
      r.perm = {1'b1, 1'b1, 1'b0, c.umode, 4'b1111};
      r.gpa  = {va[58:12], 12'h000};
      if (!s2_walk(c, {va[63:12], 12'h000}, 0, pa_ppn, s2size, s2perm, flevel)) begin
        r.level = 3'(flevel);
        r.perm = ((va >> ((c.s2mode == 2'd1) ? 41 : (c.s2mode == 2'd2) ? 50 : 59)) != 0) ? 8'h00 : r.perm;
        return r;
      end
      r.fault = FAULT_NONE;
      r.s2 = 0;
      r.ppn = pa_ppn;
      r.size = s2size;
      r.span = s2size;
      r.perm2 = s2perm;
      return r;
    end
    for (int level = top_level(c.mode); level >= 0; level--) begin
      gpa = {8'h00, table_ppn, vpn(va, level), 3'b000};
      r.fault = FAULT_GUEST;
      r.s2 = 1;
      r.gpa = gpa[58:0];
      if (!s2_walk(c, gpa, 1, pa_ppn, s2size, s2perm, flevel)) begin
        r.level = 3'(flevel);
        return r;
      end
      pte = mem_rd({pa_ppn, gpa[11:0]});
      ppn = pte[53:10];
      r.s2 = 0;
      r.gpa = 0;
      r.level = 3'(level);
      r.fault = FAULT_PAGE;
      if (!pte[0]) return r;
      if (pte[3:1] == 3'b000) begin
        table_ppn = ppn;
        continue;
      end
      r.perm = pte[7:0];
      r.span = (level == 0) ? 3'd0 : 3'(level + 1);
      ppn = (ppn & ~((44'd1 << (9 * level)) - 1)) | 44'(va[12+:36] & ((36'd1 << (9 * level)) - 1));
      gpa = {8'h00, ppn, 12'h000};
      r.fault = FAULT_GUEST;
      r.s2 = 1;
      r.gpa = gpa[58:0];
      if (!s2_walk(c, gpa, 0, pa_ppn, s2size, s2perm, flevel)) begin
        r.level = 3'(flevel);
        return r;
      end
      r.fault = FAULT_NONE;
      r.s2 = 0;
      r.gpa = 0;
      r.ppn = pa_ppn;
      r.size = (s2size < r.span) ? s2size : r.span;
      r.perm2 = s2perm;
      return r;
    end
    return r;
  endfunction

  // Walk bookkeeping on the pending-buffer side
  ctx_t w_ctx[WALK_N];
  logic [63:0] w_va[WALK_N];
  logic [2:0] w_acc[WALK_N];
  bit w_active[WALK_N];
  bit w_expect_redo[WALK_N];
  int w_hit_level[WALK_N];
  int w_replays[WALK_N];
  int w_results[WALK_N];
  logic w_last_kind[WALK_N];
  logic [7:0] w_res_perm[WALK_N];
  logic [43:0] w_res_ppn[WALK_N];
  int w_amos[WALK_N];
  int w_lookups[WALK_N];
  int lb_count[longint unsigned];
  int w_reads[WALK_N];
  int w_pins[WALK_N];
  int w_fills[WALK_N];
  int w_fills_snooped[WALK_N];
  logic [63:0] w_pte[WALK_N];
  bit w_pte_v[WALK_N];
  int w_fills_out[WALK_N];
  int w_start_level[WALK_N];
  bit w_dropped[WALK_N];
  int w_par_kind[WALK_N][5];
  logic [ALB_WC_W-1:0] w_par_index[WALK_N][5];
  int total_results;
  int lb_hit_pct;
  logic [49:0] recent_lines[$];
  bit disturb_en;
  int disturbs;
  int lb_wait_pct;
  int lb_wait_max;
  int lb_wait_min;
  int wc_drop_pct;
  int amo_ready_pct;
  bit join_en;
  int force_join_walk;
  logic [1:0] force_join_acc;
  int joins_ok;
  int start_order[$];
  int pool_oldest;
  bit pool_oldest_replayed;
  logic [ALB_WC_W-1:0] wc_next_index;

  // Line-buffer model: answers two cycles after each request that the walk engine keeps
  logic rq1_valid;
  logic [ALB_WALK_W-1:0] rq1_walk;
  logic [55:0] rq1_addr;
  logic rq1_after_pointer;
  beat_t beats[$];
  longint wakes[$];

  // Beat chosen a cycle ahead, whose walks the walk engine sees before the beat
  logic beat0_valid;
  logic [15:0] beat0_walks;
  logic [127:0] beat0_data;
  logic beat0_err;

  assign lb_we_take_s0 = beat0_walks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq1_valid <= 1'b0;
      rq1_after_pointer <= 1'b0;
      lb_we_rsp_valid <= 1'b0;
      lb_we_beat_valid <= 1'b0;
      lb_we_retry_wake <= 1'b0;
      lb_we_rsp_walk <= '0;
      lb_we_rsp_status <= '0;
      lb_we_rsp_data <= '0;
      lb_we_beat_walks <= '0;
      lb_we_wait_poison <= '0;
      lb_we_beat_data <= '0;
      lb_we_beat_err <= 1'b0;
      beat0_valid <= 1'b0;
      beat0_walks <= '0;
      beat0_data <= '0;
      beat0_err <= 1'b0;
    end else begin
      rq1_valid <= we_lb_req_valid;
      rq1_walk  <= we_lb_req_walk;
      rq1_addr  <= we_lb_req_addr;
      if (we_lb_req_valid) begin
        automatic int w = int'(we_lb_req_walk);
        // Mark a request into the table named by the pointer last given to its walk
        rq1_after_pointer <= w_pte_v[w] && w_pte[w][0] && w_pte[w][3:1] == 3'b000 &&
                             we_lb_req_addr[55:12] == w_pte[w][53:10];
        w_pte_v[w] = 0;
        check(we_lb_req_addr[2:0] == 0 && !we_lb_req_bucket, "line-buffer request aligned");
      end
      if (rq1_valid && we_lb_req_keep) begin
        automatic longint unsigned key = {8'd0, rq1_addr} >> 6;
        lb_count[key] = lb_count.exists(key) ? lb_count[key] + 1 : 1;
        w_reads[rq1_walk]++;
        recent_lines.push_back(50'(key));
        if (recent_lines.size() > 32) recent_lines.pop_front();
      end

      // Answer the request of two cycles ago
      lb_we_rsp_valid <= rq1_valid && we_lb_req_keep;
      lb_we_rsp_walk  <= rq1_walk;
      lb_we_rsp_data  <= 'x;
      if (rq1_valid && we_lb_req_keep) begin
        automatic int pick = $urandom_range(99);
        automatic longint unsigned key = longint'(rq1_addr);
        if (retry_addr.exists(key)) begin
          // Keep the walk in the retry wait, where a restart applies at once
          lb_we_rsp_status <= 2'd2;
          wakes.push_back(cyc + 40);
        end else if (err_addr.exists(
                key
            ) || hold_addr.exists(
                key
            ) || poison_addr.exists(
                key
            ) || (pick >= lb_hit_pct && pick < lb_hit_pct + lb_wait_pct)) begin
          lb_we_rsp_status <= 2'd1;
          beats.push_back('{walk: int'(rq1_walk), addr: rq1_addr,
                          due: cyc + 2 + lb_wait_min + $urandom_range(lb_wait_max),
                          err: err_addr.exists(key)});
        end else if (pick < lb_hit_pct) begin
          lb_we_rsp_status <= 2'd0;
          lb_we_rsp_data   <= mem_rd(rq1_addr);
          w_pte[rq1_walk] = mem_rd(rq1_addr);
          w_pte_v[rq1_walk] = 1;
        end else begin
          lb_we_rsp_status <= 2'd2;
          wakes.push_back(cyc + $urandom_range(8));
        end
      end

      // Drop the waits that walks leave, and flag the walks whose fill is poisoned
      for (int i = beats.size() - 1; i >= 0; i--) begin
        if (we_lb_leave[beats[i].walk]) begin
          check(poison_addr.exists(longint'(beats[i].addr)),
                "a walk leaves only the wait of a poisoned fill");
          beats.delete(i);
        end
      end
      for (int i = 0; i < ALB_WALK_N; i++) begin
        if (we_lb_leave[i]) leaves++;
      end
      begin
        automatic logic [ALB_WALK_N-1:0] flagged = '0;
        foreach (beats[i]) begin
          if (poison_addr.exists(longint'(beats[i].addr))) flagged[beats[i].walk] = 1'b1;
        end
        lb_we_wait_poison <= flagged;
      end

      // Deliver one beat, with every walk waiting on the same 16 bytes, chosen a cycle ahead
      lb_we_beat_valid <= beat0_valid && ((beat0_walks & ~we_lb_leave) != '0);
      lb_we_beat_walks <= beat0_walks & ~we_lb_leave;
      lb_we_beat_data  <= beat0_data;
      lb_we_beat_err   <= beat0_err;
      beat0_valid <= 1'b0;
      beat0_walks <= '0;
      beat0_data  <= 'x;
      beat0_err   <= 1'b0;
      begin
        automatic int first = -1;
        automatic logic [ALB_WALK_N-1:0] walks = '0;
        for (int i = 0; i < beats.size(); i++) begin
          if (beats[i].due <= cyc && !hold_addr.exists(longint'(beats[i].addr)) &&
              !poison_addr.exists(longint'(beats[i].addr))) begin
            if (first < 0) first = i;
            if (beats[i].addr[55:4] == beats[first].addr[55:4] &&
                beats[i].err == beats[first].err) begin
              walks[beats[i].walk] = 1'b1;
            end
          end
        end
        if (first >= 0) begin
          automatic logic [55:0] base = {beats[first].addr[55:4], 4'b0000};
          beat0_valid <= 1'b1;
          beat0_walks <= walks;
          beat0_err   <= beats[first].err;
          beat0_data  <= {mem_rd(base + 56'd8), mem_rd(base)};
          for (int i = beats.size() - 1; i >= 0; i--) begin
            if (walks[beats[i].walk] && beats[i].addr[55:4] == base[55:4]) begin
              w_pte[beats[i].walk] = mem_rd(beats[i].addr);
              w_pte_v[beats[i].walk] = !beats[i].err;
              beats.delete(i);
            end
          end
        end
      end

      // Wake retried walks
      lb_we_retry_wake <= 1'b0;
      for (int i = wakes.size() - 1; i >= 0; i--) begin
        if (wakes[i] <= cyc) begin
          lb_we_retry_wake <= 1'b1;
          wakes.delete(i);
        end
      end
    end
  end

  // Walk-cache model: hits at the level chosen for the walk, fills checked against the links
  logic lk1_valid;
  logic lk1_stage;
  logic [ALB_WALK_W-1:0] lk1_walk;
  int s2_lookups;
  int gt_fills;
  int nested_by_fault[16];
  int recov_by_kind[2];
  logic fl1_valid;
  logic [ALB_WALK_W-1:0] fl1_walk;
  logic [2:0] fl1_level;
  int snoop_fill_drops;
  // Snoop input of the record of consumed lines, which takes an AtomicCompare a cycle after its issue
  logic amo_issue_d1;
  logic [49:0] amo_line_d1;
  logic rec_snoop_d1;
  logic rec_snoop_d2;
  logic [49:0] rec_line_d1;
  logic [49:0] rec_line_d2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk1_valid <= 1'b0;
      fl1_valid <= 1'b0;
      wc_we_lk_valid <= 1'b0;
      wc_we_fill_done <= 1'b0;
      wc_we_lk_walk <= '0;
      wc_we_lk_hit <= 1'b0;
      wc_we_lk_level <= '0;
      wc_we_lk_ppn <= '0;
      wc_we_lk_index <= '0;
      wc_we_fill_walk <= '0;
      wc_we_fill_ok <= 1'b0;
      wc_we_fill_index <= '0;
      wc_next_index <= 1;
      amo_issue_d1 <= 1'b0;
      amo_line_d1 <= '0;
      rec_snoop_d1 <= 1'b0;
      rec_snoop_d2 <= 1'b0;
      rec_line_d1 <= '0;
      rec_line_d2 <= '0;
    end else begin
      amo_issue_d1 <= we_ax_amo_valid && ax_we_amo_ready;
      amo_line_d1  <= we_ax_amo_addr[55:6];
      rec_snoop_d1 <= sn_we_inv_valid || amo_issue_d1;
      rec_line_d1  <= sn_we_inv_valid ? sn_we_inv_line : amo_line_d1;
      rec_snoop_d2 <= rec_snoop_d1;
      rec_line_d2  <= rec_line_d1;

      lk1_valid <= we_wc_lk_valid;
      lk1_walk  <= we_wc_lk_walk;
      lk1_stage <= we_wc_lk_stage;
      if (we_wc_lk_valid && w_ctx[int'(we_wc_lk_walk)].s2mode != 0) begin
        automatic int w = int'(we_wc_lk_walk);
        check(
            we_wc_lk_vmid == w_ctx[w].vmid && we_wc_lk_s2root == w_ctx[w].s2root &&
              (we_wc_lk_stage ? (we_wc_lk_mode == {1'b0, w_ctx[w].s2mode}) :
                                (we_wc_lk_mode == w_ctx[w].mode && we_wc_lk_addr == w_va[w] &&
                                 we_wc_lk_asid == w_ctx[w].asid && !we_wc_lk_gt_ok)),
            "nested walk-cache lookup tags");
        if (we_wc_lk_stage) s2_lookups++;
      end else if (we_wc_lk_valid) begin
        automatic int w = int'(we_wc_lk_walk);
        check(
            we_wc_lk_stage == 0 && we_wc_lk_mode == w_ctx[w].mode &&
              we_wc_lk_asid == w_ctx[w].asid && we_wc_lk_vmid == 0 &&
              we_wc_lk_root == w_ctx[w].root && we_wc_lk_addr == w_va[w] &&
              we_wc_lk_s2mode == 0 && we_wc_lk_s2root == 0 && !we_wc_lk_gt_ok,
            "walk-cache lookup tags");
        w_lookups[w]++;
      end

      // Answer the lookup of two cycles ago
      wc_we_lk_valid <= lk1_valid;
      wc_we_lk_walk  <= lk1_walk;
      if (lk1_valid && (lk1_stage || w_ctx[int'(lk1_walk)].s2mode != 0)) begin
        // Nested walks miss in this model
        wc_we_lk_hit <= 1'b0;
        if (!lk1_stage) begin
          for (int l = 0; l < 5; l++) w_par_kind[int'(lk1_walk)][l] = 0;
          w_dropped[int'(lk1_walk)] = 1;
        end
      end else if (lk1_valid) begin
        automatic int w = int'(lk1_walk);
        automatic int hl = w_hit_level[w];
        automatic logic [55:0] addr;
        automatic logic [63:0] pte;
        automatic bit ok = (hl >= 0 && hl < top_level(w_ctx[w].mode));
        automatic logic [43:0] table_ppn = w_ctx[w].root;
        for (int l = top_level(w_ctx[w].mode); ok && l > hl; l--) begin
          addr = pte_addr(table_ppn, w_va[w], l);
          pte  = mem_rd(addr);
          if (!(pte[0] && pte[3:1] == 0)) ok = 0;
          table_ppn = pte[53:10];
        end
        for (int l = 0; l < 5; l++) w_par_kind[w][l] = 0;
        w_fills[w] = 0;
        w_fills_snooped[w] = 0;
        w_dropped[w] = 0;
        w_start_level[w] = ok ? hl : top_level(w_ctx[w].mode);
        wc_we_lk_hit <= ok;
        if (ok) begin
          wc_we_lk_level <= 3'(hl);
          wc_we_lk_ppn   <= table_ppn;
          wc_we_lk_index <= wc_next_index;
          w_par_kind[w][hl]  = 2;
          w_par_index[w][hl] = wc_next_index;
          wc_next_index <= wc_next_index + 1'b1;
          w_pins[w]++;
        end else begin
          w_par_kind[w][top_level(w_ctx[w].mode)] = 1;
        end
      end

      // Count a pointer fill that the record's snoop answer drops
      // The record answers two cycles after the snoop and drops every fill of a walk that it
      // matches in that cycle. When the match is the line that the pointer's check has just
      // requested, the walk restarts after that pointer and never fills it.
      if (rec_snoop_d2 && rq1_valid && we_lb_req_keep && rq1_after_pointer &&
          rq1_addr[55:6] == rec_line_d2 && !(we_wc_fill_valid && we_wc_fill_walk == rq1_walk)) begin
        w_fills_snooped[int'(rq1_walk)]++;
        snoop_fill_drops++;
      end

      // Check a fill against the walk's links
      fl1_valid <= we_wc_fill_valid;
      fl1_walk  <= we_wc_fill_walk;
      fl1_level <= we_wc_fill_level;
      if (we_wc_fill_valid && w_ctx[int'(we_wc_fill_walk)].s2mode != 0) begin
        automatic int w = int'(we_wc_fill_walk);
        check(we_wc_fill_stage == we_wc_fill_part[2] && we_wc_fill_vmid == w_ctx[w].vmid &&
              we_wc_fill_s2root == w_ctx[w].s2root && (we_wc_fill_stage || we_wc_fill_gt_v),
              "nested fill tags and guest-table link");
        w_fills_out[w]++;
        if (we_wc_fill_part == 3'd7) gt_fills++;
      end else if (we_wc_fill_valid) begin
        automatic int w = int'(we_wc_fill_walk);
        automatic int l = int'(we_wc_fill_level) + 1;
        automatic logic [55:0] addr = path_addr(w_ctx[w], w_va[w], l);
        check(we_wc_fill_part == 3'(3 - int'(we_wc_fill_level)) && we_wc_fill_stage == 0,
              "fill partition");
        check(
            we_wc_fill_asid == w_ctx[w].asid && we_wc_fill_root == w_ctx[w].root &&
              we_wc_fill_mode == w_ctx[w].mode && we_wc_fill_vmid == 0 &&
              we_wc_fill_addr == w_va[w] && !we_wc_fill_gt_v,
            "fill tags");
        check(we_wc_fill_line == addr[55:6] && we_wc_fill_ppn == mem_rd(addr) >> 10,
              "fill source line and table");
        w_fills[w]++;
        w_fills_out[w]++;
        check(w_par_kind[w][l] != 0, $sformatf("fill of walk %0d level %0d has a parent", w, l));
        if (w_par_kind[w][l] == 1) begin
          check(!we_wc_fill_parent_v, "fill from the root has no parent");
        end else if (w_par_kind[w][l] == 2) begin
          check(we_wc_fill_parent_v && we_wc_fill_parent == w_par_index[w][l], $sformatf(
                "fill of walk %0d level %0d parent %0d expected %0d",
                w,
                l,
                we_wc_fill_parent,
                w_par_index[w][l]
                ));
        end
      end

      // Answer the fill of two cycles ago
      wc_we_fill_done <= fl1_valid;
      wc_we_fill_walk <= fl1_walk;
      if (fl1_valid) begin
        automatic int w = int'(fl1_walk);
        automatic bit ok = ($urandom_range(99) >= wc_drop_pct);
        w_fills_out[w]--;
        wc_we_fill_ok <= ok;
        wc_we_fill_index <= wc_next_index;
        wc_next_index <= wc_next_index + 1'b1;
        if (ok) begin
          w_par_kind[w][fl1_level]  = 2;
          w_par_index[w][fl1_level] = wc_next_index;
          w_pins[w]++;
        end else begin
          for (int l = 0; l <= int'(fl1_level); l++) w_par_kind[w][l] = 0;
          w_dropped[w] = 1;
        end
      end
    end
  end

  // AtomicCompare model; amo_block keeps every response back
  // snoop_hold stops the issue in the cycle before a snoop, as the memory master does in the
  // cycle of an invalidating AC handshake
  bit snoop_hold;
  amo_t amos[$];
  bit amo_block;
  int amo_new_count[WALK_N];

  always @(posedge clk) begin
    if (rst_n && we_cq_amo_new) amo_new_count[we_cq_amo_new_walk]++;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ax_we_amo_ready <= 1'b0;
      ax_we_amo_done <= 1'b0;
      ax_we_amo_done_walk <= '0;
      ax_we_amo_done_ok <= 1'b0;
      ax_we_amo_done_err <= 1'b0;
    end else begin
      if (we_ax_amo_valid && ax_we_amo_ready) begin
        automatic int w = int'(we_ax_amo_walk);
        automatic logic [63:0] cmp = we_ax_amo_cmp;
        automatic bit uok = (cmp[4] == w_ctx[w].umode);
        automatic bit pw = w_acc[w][1] && cmp[2] && uok;
        automatic bit pany = (w_acc[w][0] && cmp[1] && uok) || pw || (w_acc[w][2] && cmp[3] && uok);
        // A nested walk also updates second-stage leaves, whose rules differ; it only sets A or D
        check(w_ctx[w].s2mode != 0 ?
                  (((we_ax_amo_swap ^ cmp) & ~64'(F_A | F_D)) == 0 && (we_ax_amo_swap & ~cmp) != 0) :
                  (we_ax_amo_swap == (cmp | (pany ? 64'(F_A) : 64'd0) | (pw ? 64'(F_D) : 64'd0))),
              "AtomicCompare swap value");
        check(w_ctx[w].adue, "AtomicCompare only with ADUE set");
        amos.push_back('{walk: w, addr: we_ax_amo_addr, swap: we_ax_amo_swap, cmp: cmp,
                       due: cyc + 3 + $urandom_range(12)});
        w_amos[w]++;
      end
      ax_we_amo_ready <= ($urandom_range(99) < amo_ready_pct) && !snoop_hold;
      ax_we_amo_done  <= 1'b0;
      if (amos.size() > 0 && amos[0].due <= cyc && !amo_block) begin
        automatic longint unsigned key = longint'(amos[0].addr);
        ax_we_amo_done <= 1'b1;
        ax_we_amo_done_walk <= walk_t'(amos[0].walk);
        if (amo_mutate.exists(key)) begin
          mem_wr(amos[0].addr, amo_mutate[key]);
          amo_mutate.delete(key);
        end
        if (amo_err_addr.exists(key)) begin
          ax_we_amo_done_ok  <= 1'b0;
          ax_we_amo_done_err <= 1'b1;
        end else if (mem_rd(amos[0].addr) == amos[0].cmp) begin
          mem_wr(amos[0].addr, amos[0].swap);
          ax_we_amo_done_ok  <= 1'b1;
          ax_we_amo_done_err <= 1'b0;
        end else begin
          ax_we_amo_done_ok  <= 1'b0;
          ax_we_amo_done_err <= 1'b0;
        end
        amos.pop_front();
      end
    end
  end

  // INVAL scope as the pending buffer sees a walk in flight
  function automatic bit inv_scope(input int w);
    logic [63:0] va = w_va[w];
    logic [13:0] vmid = (w_ctx[w].s2mode != 0) ? w_ctx[w].vmid : 14'd0;
    bit leaf_1g = (w_ctx[w].mode == SV39) || (w_ctx[w].mode == 0 && w_ctx[w].s2mode == 2'd1);
    bit va_hit = leaf_1g ? (va[63:30] == cq_inv_va[63:30]) : (va[63:39] == cq_inv_va[63:39]);
    case (cq_inv_scope)
      3'd0: return (w_ctx[w].asid == cq_inv_asid) && (cq_inv_vmid == vmid) && va_hit;
      3'd1: return (w_ctx[w].asid == cq_inv_asid) && (cq_inv_vmid == vmid);
      3'd2: return (cq_inv_vmid == vmid);
      3'd3: return (w_ctx[w].ctxid == cq_inv_ctxid);
      default: return 1'b1;
    endcase
  endfunction

  // Pending-buffer side: joins, INVAL bookkeeping and result checks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_we_join_valid <= 1'b0;
      pb_we_join_walk <= '0;
      pb_we_join_acc <= '0;
      cyc <= 0;
    end else begin
      cyc <= cyc + 1;
      if (pb_we_join_valid && we_pb_join_ok) begin
        check(w_active[pb_we_join_walk] && w_results[pb_we_join_walk] >= 0, "join to a live walk");
        w_acc[pb_we_join_walk] = w_acc[pb_we_join_walk] | (3'b001 << pb_we_join_acc);
        joins_ok++;
      end
      pb_we_join_valid <= 1'b0;
      if (force_join_walk >= 0) begin
        pb_we_join_valid <= 1'b1;
        pb_we_join_walk  <= walk_t'(force_join_walk);
        pb_we_join_acc   <= force_join_acc;
        force_join_walk = -1;
      end else if (join_en && $urandom_range(3) == 0) begin
        pb_we_join_valid <= 1'b1;
        pb_we_join_walk  <= walk_t'($urandom_range(WALK_N - 1));
        pb_we_join_acc   <= 2'($urandom_range(2));
      end

      if (cq_inv_valid) begin
        for (int w = 0; w < WALK_N; w++) begin
          if (w_active[w] && inv_scope(w)) w_expect_redo[w] = 1;
        end
      end

      if (we_pb_res_valid) begin
        automatic int w = int'(we_pb_res_walk);
        check(w_active[w], $sformatf("result for walk %0d in flight", w));
        check(we_wc_rel_valid && we_wc_rel_walk == we_pb_res_walk, "release with the result");
        w_last_kind[w] = we_pb_res_kind;
        w_res_perm[w] = we_pb_res_perm;
        w_res_ppn[w] = we_pb_res_ppn;
        if (w_expect_redo[w]) begin
          check(we_pb_res_kind == 1'b1, $sformatf("walk %0d answers REDO", w));
        end else if (w_ctx[w].s2mode != 0) begin
          automatic ref_t r = nref_walk(w_ctx[w], w_va[w], w_acc[w]);
          nested_by_fault[r.fault]++;
          check(we_pb_res_kind == 1'b0 && we_pb_res_fault == r.fault && we_pb_res_ppn == r.ppn &&
                  (r.fault != FAULT_NONE || (we_pb_res_size == r.size && we_pb_res_span == r.span &&
                                             we_pb_res_perm2 == r.perm2)) &&
                  we_pb_res_perm == r.perm &&
                  (r.fault == FAULT_NONE || (we_pb_res_level == r.level && we_pb_res_s2 == r.s2 &&
                                             we_pb_res_gpa == (r.s2 ? r.gpa : 59'd0))),
                $sformatf(
                "nested walk %0d va %h: fault %0d ppn %h size %0d span %0d perm %h perm2 %h level %0d s2 %0d gpa %h, expected %0d %h %0d %0d %h %h %0d %0d %h",
                w, w_va[w], we_pb_res_fault, we_pb_res_ppn, we_pb_res_size, we_pb_res_span,
                we_pb_res_perm, we_pb_res_perm2, we_pb_res_level, we_pb_res_s2, we_pb_res_gpa,
                r.fault, r.ppn, r.size, r.span, r.perm, r.perm2, r.level, r.s2, r.gpa));
        end else begin
          automatic ref_t r = ref_walk(w_ctx[w], w_va[w], w_acc[w]);
          // Another walk may set A or D after this walk read the leaf
          automatic
          bit
          perm_ok = (we_pb_res_perm == r.perm) ||
              (((we_pb_res_perm ^ r.perm) & ~(F_A | F_D)) == 0 &&
               (we_pb_res_perm & ~r.perm & (F_A | F_D)) == 0 &&
               (!w_ctx[w].adue || (we_pb_res_perm & r.need) == r.need));
          check(we_pb_res_kind == 1'b0, $sformatf("walk %0d answers DONE", w));
          check(
              we_pb_res_fault == r.fault && we_pb_res_ppn == r.ppn && we_pb_res_size == r.size &&
                we_pb_res_span == r.size && perm_ok &&
                we_pb_res_level == r.level,
              $sformatf(
              "walk %0d va %h: fault %0d ppn %h size %0d perm %h level %0d, expected %0d %h %0d %h %0d",
              w,
              w_va[w],
              we_pb_res_fault,
              we_pb_res_ppn,
              we_pb_res_size,
              we_pb_res_perm,
              we_pb_res_level,
              r.fault,
              r.ppn,
              r.size,
              r.perm,
              r.level
              ));
          check(!r.ad_missing, $sformatf("walk %0d A/D updated before the result", w));
          check(we_pb_res_recov == (r.fault != FAULT_NONE && r.recov), $sformatf(
                "walk %0d va %h: recoverable %0d, expected %0d for fault %0d", w, w_va[w],
                we_pb_res_recov, r.fault != FAULT_NONE && r.recov, r.fault));
          if (r.fault != FAULT_NONE) recov_by_kind[r.recov]++;
          if (r.fault == FAULT_NONE && !w_dropped[w]) begin
            check(w_fills[w] + w_fills_snooped[w] >= w_start_level[w] - int'(r.level), $sformatf(
                  "walk %0d filled every pointer it read (%0d, %0d dropped by a snoop, from level %0d to %0d)",
                  w,
                  w_fills[w],
                  w_fills_snooped[w],
                  w_start_level[w],
                  r.level
                  ));
          end
          check(we_pb_res_perm2 == 8'hff && we_pb_res_gpa == 0, "single-stage result fields");
        end
        w_active[w] = 0;
        w_results[w]++;
        w_pins[w] = 0;
        total_results++;
        for (int i = 0; i < start_order.size(); i++) begin
          if (start_order[i] == w) begin
            start_order.delete(i);
            break;
          end
        end
      end else if (we_wc_rel_valid) begin
        automatic int w = int'(we_wc_rel_walk);
        check(w_fills_out[w] == 0, $sformatf("walk %0d replays with no fill outstanding", w));
        w_replays[w]++;
        w_pins[w] = 0;
        if (POOL_TEST && w == pool_oldest) pool_oldest_replayed = 1;
      end
    end
  end

  // Walk events seen at the walk engine's ports and restart merge, for the close cases
  // A read is stamped with the cycle of its request, the rest with the cycle they happen in.
  localparam int EV_READ = 0;
  localparam int EV_LOOKUP = 1;
  localparam int EV_CHECK = 2;
  localparam int EV_CLOSE = 3;
  localparam int EV_RESTART = 4;
  localparam int EV_AMO = 5;
  localparam int EV_RESULT = 6;
  localparam int EV_VICTIM = 7;

  typedef struct {
    longint      cyc;
    int          kind;
    logic [55:0] addr;
    int          point;
    int          state;
  } event_t;

  event_t w_events[WALK_N][$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int w = 0; w < WALK_N; w++) begin
        automatic int state = int'(dut.wk_state_flat[w*ST_W+:ST_W]);
        if (dut.chk_grant[w]) begin
          w_events[w].push_back('{cyc: cyc, kind: EV_CHECK,
                                  addr: dut.wk_addr_flat[w*ALB_PA_W+:ALB_PA_W], point: 0,
                                  state: state});
        end
        if (dut.amo_close_q && dut.rec_hit_walks[w] && state != ST_FREE) begin
          w_events[w].push_back('{cyc: cyc, kind: EV_CLOSE,
                                  addr: dut.wk_addr_flat[w*ALB_PA_W+:ALB_PA_W],
                                  point: int'(dut.rec_hit_points[w*ALB_RP_W+:ALB_RP_W]),
                                  state: state});
        end
        if (dut.wk_apply[w]) begin
          w_events[w].push_back('{cyc: cyc, kind: EV_RESTART, addr: '0,
                                  point: int'(dut.rec_free_points[w*ALB_RP_W+:ALB_RP_W]),
                                  state: state});
        end
        if (dut.amo_load && dut.amo_grant[w]) begin
          w_events[w].push_back('{cyc: cyc, kind: EV_AMO, addr: '0, point: 0, state: state});
        end
        if (dut.victim[w]) begin
          w_events[w].push_back('{cyc: cyc, kind: EV_VICTIM, addr: '0, point: 0, state: state});
        end
      end
      if (rq1_valid && we_lb_req_keep) begin
        w_events[rq1_walk].push_back('{cyc: cyc - 1, kind: EV_READ, addr: rq1_addr, point: 0,
                                       state: 0});
      end
      if (we_wc_lk_valid) begin
        w_events[we_wc_lk_walk].push_back('{cyc: cyc, kind: EV_LOOKUP, addr: '0, point: 0,
                                            state: 0});
      end
      if (we_pb_res_valid) begin
        w_events[we_pb_res_walk].push_back('{cyc: cyc, kind: EV_RESULT, addr: '0, point: 0,
                                             state: int'(we_pb_res_kind)});
      end
    end
  end

  // Restart requests that each walk context takes, a cycle before it can apply them
  logic [WALK_N-1:0] ctx_rq_take;
  for (genvar g = 0; g < WALK_N; g++) begin : gen_rq
    assign ctx_rq_take[g] = dut.u_bank.gen_walk[g].u_ctx.u_restart.rq_new &&
                            dut.u_bank.gen_walk[g].u_ctx.u_restart.rq_accept;
  end

  // Restart point of the read of a first-stage level
  function automatic int read_point(input int level);
    return int'(ALB_RP_FIRST) + 2 * (4 - level) + 1;
  endfunction

  // Index of the first event of a kind at or after an index, or -1
  function automatic int find_event(input int w, input int kind, input int from);
    for (int i = from; i < w_events[w].size(); i++) begin
      if (w_events[w][i].kind == kind) return i;
    end
    return -1;
  endfunction

  // Index of the first read of a line at or after a cycle, or -1
  function automatic int find_read(input int w, input logic [49:0] line, input longint from);
    for (int i = 0; i < w_events[w].size(); i++) begin
      if (w_events[w][i].kind == EV_READ && w_events[w][i].cyc >= from &&
          w_events[w][i].addr[55:6] == line) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Restart point expected from a line's point, or from the start after the record picked the
  // walk as a victim in a range of cycles
  function automatic int restart_point(input int w, input int point, input longint first,
                                       input longint last);
    return (count_events(w, EV_VICTIM, first, last + 1) != 0) ? int'(ALB_RP_START) : point;
  endfunction

  // Count the events of a kind from a cycle up to, and not including, another
  function automatic int count_events(input int w, input int kind, input longint first,
                                      input longint last);
    int n = 0;
    for (int i = 0; i < w_events[w].size(); i++) begin
      if (w_events[w][i].kind == kind && w_events[w][i].cyc >= first &&
          w_events[w][i].cyc < last) begin
        n++;
      end
    end
    return n;
  endfunction

  // Start a walk on a free context
  task automatic start_walk(input ctx_t c, input logic [63:0] va, input logic [1:0] acc,
                            input int hit_level, output int walk, input bit with_inval = 0,
                            input bit alone = 0);
    walk = -1;
    while (walk < 0) begin
      @(negedge clk);
      for (int w = 0; w < WALK_N; w++) begin
        if (walk < 0 && we_pb_free[w] && !w_active[w]) walk = w;
      end
    end
    w_ctx[walk] = c;
    w_va[walk] = va;
    w_acc[walk] = 3'b001 << acc;
    w_active[walk] = 1;
    w_expect_redo[walk] = 0;
    w_hit_level[walk] = hit_level;
    w_events[walk].delete();
    start_order.push_back(walk);
    pb_we_start_valid = 1'b1;
    pb_we_start_walk = walk_t'(walk);
    pb_we_start_alone = alone;
    pb_we_start_ctxid = c.ctxid;
    pb_we_start_va = va;
    pb_we_start_acc = acc;
    pb_we_start_ctx = bundle(c);
    pb_we_start_ctx_line = 50'((CTX_BASE >> 6) + 56'(c.ctxid));
    if (with_inval) begin
      cq_inv_valid = 1'b1;
      cq_inv_scope = 3'd4;
    end
    @(negedge clk);
    pb_we_start_valid = 1'b0;
    cq_inv_valid = 1'b0;
  endtask

  task automatic wait_idle(input int limit, input string what);
    int n = 0;
    bit busy = 1;
    while (busy && n < limit) begin
      @(negedge clk);
      n++;
      busy = 0;
      for (int w = 0; w < WALK_N; w++) busy |= w_active[w];
    end
    check(!busy, $sformatf("%s finishes within %0d cycles", what, limit));
    for (int w = 0; w < WALK_N; w++) w_active[w] = 0;
  endtask

  task automatic walk_one(input ctx_t c, input logic [63:0] va, input logic [1:0] acc,
                          input int hit_level, input string what);
    int w;
    start_walk(c, va, acc, hit_level, w);
    wait_idle(2000, what);
  endtask

  task automatic inval(input logic [2:0] scope, input logic [15:0] ctxid, input logic [15:0] asid,
                       input logic [63:0] va);
    @(negedge clk);
    cq_inv_valid = 1'b1;
    cq_inv_scope = scope;
    cq_inv_ctxid = ctxid;
    cq_inv_asid = asid;
    cq_inv_vmid = '0;
    cq_inv_va = va;
    @(negedge clk);
    cq_inv_valid = 1'b0;
  endtask

  task automatic snoop(input logic [49:0] line);
    @(negedge clk);
    snoop_hold = 1'b1;
    repeat (2) @(negedge clk);
    sn_we_inv_valid = 1'b1;
    sn_we_inv_line  = line;
    @(negedge clk);
    sn_we_inv_valid = 1'b0;
    snoop_hold = 1'b0;
  endtask

  // Snoop two lines in consecutive cycles
  task automatic snoop_pair(input logic [49:0] first, input logic [49:0] second);
    @(negedge clk);
    snoop_hold = 1'b1;
    repeat (2) @(negedge clk);
    sn_we_inv_valid = 1'b1;
    sn_we_inv_line  = first;
    @(negedge clk);
    sn_we_inv_line = second;
    @(negedge clk);
    sn_we_inv_valid = 1'b0;
    snoop_hold = 1'b0;
  endtask

  // Second-stage PTE address of a GPA at a level
  function automatic logic [55:0] s2_path_addr(input ctx_t c, input logic [63:0] gpa, input int level);
    logic [43:0] table_ppn = c.s2root;
    logic [63:0] pte;
    for (int l = s2_top(c.s2mode); l > level; l--) begin
      pte = mem_rd(s2_pte_addr(table_ppn, gpa, l, l == s2_top(c.s2mode)));
      table_ppn = pte[53:10];
    end
    return s2_pte_addr(table_ppn, gpa, level, level == s2_top(c.s2mode));
  endfunction

  function automatic ctx_t new_ctx(input logic [15:0] ctxid, input logic [2:0] mode, input bit adue,
                                   input bit umode);
    ctx_t c;
    c.ctxid = ctxid;
    c.mode  = mode;
    c.asid  = ctxid + 16'h100;
    c.vmid  = 14'h5;
    c.root  = new_page();
    c.adue  = adue;
    c.umode = umode;
    c.s2mode = 2'd0;
    c.s2root = '0;
    c.s2adue = 1'b0;
    return c;
  endfunction

  function automatic logic [63:0] canon(input logic [2:0] mode, input logic [63:0] va);
    int s = (mode == SV39) ? 38 : (mode == SV48) ? 47 : 56;
    logic [63:0] v = va;
    for (int b = s + 1; b < 64; b++) v[b] = v[s];
    return {v[63:12], 12'h000};
  endfunction

  function automatic logic [63:0] leaf_pte(input int level, input logic [7:0] flags);
    logic [43:0] ppn = {12'h001, 32'($urandom())};
    ppn = ppn & ~((44'd1 << (9 * level)) - 1);
    return make_pte(ppn, flags);
  endfunction

  // Page sizes, with hits and waits and with walk-cache skips
  task automatic test_sizes();
    ctx_t c;
    logic [63:0] va;
    logic [63:0] napot;
    $display("[%0t] test: page sizes", $time);
    for (int mode = 1; mode <= 3; mode++) begin
      for (int level = 0; level <= top_level(3'(mode)) && level < 4; level++) begin
        for (int variant = 0; variant < 4; variant++) begin
          c  = new_ctx(16'(mode * 16 + level), 3'(mode), variant[0], 1'b0);
          va = canon(3'(mode), {$urandom(), $urandom()});
          void'(map(c, va, level, leaf_pte(level, F_RWX)));
          lb_hit_pct  = variant[1] ? 0 : 100;
          lb_wait_pct = variant[1] ? 100 : 0;
          walk_one(c, va, 2'($urandom_range(2)), variant[0] ? level : -1, $sformatf(
                   "mode %0d leaf level %0d variant %0d", mode, level, variant));
        end
      end
      // Svnapot 64 KiB
      c = new_ctx(16'(mode * 16 + 9), 3'(mode), 1'b0, 1'b1);
      va = canon(3'(mode), {$urandom(), $urandom()});
      napot = make_pte({40'(next_page + 64'h1000), 4'b1000}, F_RWX | F_U);
      napot[63] = 1'b1;
      void'(map(c, va, 0, napot));
      walk_one(c, va, 2'd0, -1, "Svnapot 64 KiB");
    end
  endtask

  // Every PTE fault, at the leaf and on the way
  task automatic test_faults();
    ctx_t c;
    logic [63:0] va;
    logic [63:0] bad[$];
    int lvl[$];
    $display("[%0t] test: PTE faults", $time);
    lb_hit_pct  = 50;
    lb_wait_pct = 50;
    bad.push_back(make_pte(44'h1234, F_R | F_A));
    lvl.push_back(0);  // V clear
    bad.push_back(make_pte(44'h1234, F_V | F_W | F_A | F_D));
    lvl.push_back(0);  // W without R
    bad.push_back(make_pte(44'h1234, F_RWX) | (64'd1 << 54));
    lvl.push_back(0);  // reserved
    bad.push_back(make_pte(44'h1234, F_RWX) | (64'd1 << 60));
    lvl.push_back(1);  // reserved
    bad.push_back(make_pte(44'h1234, F_RWX) | (64'd1 << 61));
    lvl.push_back(0);  // PBMT
    bad.push_back(make_pte(44'h1234, F_V) | (64'd2 << 61));
    lvl.push_back(1);  // PBMT pointer
    bad.push_back(make_pte(new_page(), F_V | F_A));
    lvl.push_back(1);  // pointer A
    bad.push_back(make_pte(new_page(), F_V | F_D));
    lvl.push_back(2);  // pointer D
    bad.push_back(make_pte(new_page(), F_V | F_U));
    lvl.push_back(1);  // pointer U
    bad.push_back(make_pte(new_page(), F_V) | (64'd1 << 63));
    lvl.push_back(1);  // pointer N
    bad.push_back(make_pte(new_page(), F_V));
    lvl.push_back(0);  // pointer at level 0
    bad.push_back(make_pte(44'h1201, F_RWX));
    lvl.push_back(1);  // misaligned 2 MiB
    bad.push_back(make_pte(44'h40200, F_RWX));
    lvl.push_back(2);  // misaligned 1 GiB
    bad.push_back(make_pte(44'h8000100, F_RWX));
    lvl.push_back(3);  // misaligned 512 GiB
    bad.push_back(make_pte(44'h1208, F_RWX) | (64'd1 << 63));
    lvl.push_back(1);  // N above 0
    bad.push_back(make_pte(44'h1204, F_RWX) | (64'd1 << 63));
    lvl.push_back(0);  // bad N
    for (int i = 0; i < bad.size(); i++) begin
      c  = new_ctx(16'(200 + i), (lvl[i] == 3) ? SV57 : SV48, 1'b0, 1'b0);
      va = canon(c.mode, {$urandom(), $urandom()});
      void'(map(c, va, lvl[i], bad[i]));
      walk_one(c, va, 2'd0, -1, $sformatf("fault case %0d", i));
    end

    // Sv57 leaf at level 4
    c  = new_ctx(16'(240), SV57, 1'b0, 1'b0);
    va = canon(SV57, {$urandom(), $urandom()});
    void'(map(c, va, 4, make_pte(44'h0, F_RWX)));
    walk_one(c, va, 2'd0, -1, "Sv57 level-4 leaf");

    // Non-canonical VAs
    for (int mode = 1; mode <= 3; mode++) begin
      c  = new_ctx(16'(241 + mode), 3'(mode), 1'b0, 1'b0);
      va = canon(3'(mode), {$urandom(), $urandom()}) ^ (64'd1 << 63);
      walk_one(c, va, 2'd0, -1, "non-canonical VA");
    end

    // Misaligned superpage found at a level reached by skipping
    c  = new_ctx(16'(250), SV48, 1'b0, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 1, make_pte(44'h3_0007, F_RWX)));
    walk_one(c, va, 2'd0, 1, "misaligned 2 MiB reached by skipping");
    c  = new_ctx(16'(251), SV57, 1'b0, 1'b0);
    va = canon(SV57, {$urandom(), $urandom()});
    void'(map(c, va, 2, make_pte(44'h3_0200, F_RWX)));
    walk_one(c, va, 2'd0, 2, "misaligned 1 GiB reached by skipping");

    // Access fault on a beat error
    c  = new_ctx(16'(252), SV48, 1'b0, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    err_addr[longint'(path_addr(c, va, 2))] = 1;
    walk_one(c, va, 2'd0, -1, "beat error");
  endtask

  // A/D update, compare failure, errors and ADUE clear
  task automatic test_ad();
    ctx_t c;
    logic [63:0] va;
    logic [55:0] leaf;
    int w;
    int amos_before;
    $display("[%0t] test: A/D update", $time);
    lb_hit_pct  = 100;
    lb_wait_pct = 0;
    for (int acc = 0; acc < 3; acc++) begin
      c  = new_ctx(16'(300 + acc), SV39, 1'b1, 1'b0);
      va = canon(SV39, {$urandom(), $urandom()});
      void'(map(c, va, 0, leaf_pte(0, F_V | F_R | F_W | F_X)));
      walk_one(c, va, 2'(acc), -1, "A/D set by AtomicCompare");
    end

    // Write refused, joined read passes: A only
    lb_hit_pct = 0;
    lb_wait_pct = 100;
    lb_wait_max = 60;
    c = new_ctx(16'(310), SV39, 1'b1, 1'b0);
    va = canon(SV39, {$urandom(), $urandom()});
    leaf = map(c, va, 0, leaf_pte(0, F_V | F_R));
    start_walk(c, va, 2'd1, -1, w);
    repeat (4) @(negedge clk);
    force_join_acc  = 2'd0;
    force_join_walk = w;
    wait_idle(2000, "joined read sets A");
    check((mem_rd(leaf) & 64'(F_A | F_D)) == 64'(F_A), "A set and D clear after a refused write");

    // Compare failure restarts from the leaf level
    lb_hit_pct = 100;
    lb_wait_pct = 0;
    c = new_ctx(16'(311), SV48, 1'b1, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    leaf = map(c, va, 1, leaf_pte(1, F_V | F_R | F_W));
    amo_mutate[longint'(leaf)] = leaf_pte(1, F_V | F_R | F_W);
    amos_before = w_amos.sum();
    walk_one(c, va, 2'd1, -1, "compare failure");
    check(w_amos.sum() - amos_before == 2, "compare failure sends a second AtomicCompare");

    // AtomicCompare error
    c = new_ctx(16'(312), SV48, 1'b1, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    leaf = map(c, va, 0, leaf_pte(0, F_V | F_R | F_W));
    amo_err_addr[longint'(leaf)] = 1;
    walk_one(c, va, 2'd0, 1, "AtomicCompare error");

    // ADUE clear leaves A/D alone
    c = new_ctx(16'(313), SV48, 1'b0, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    leaf = map(c, va, 0, leaf_pte(0, F_V | F_R | F_W));
    amos_before = w_amos.sum();
    walk_one(c, va, 2'd1, -1, "ADUE clear");
    check(w_amos.sum() == amos_before, "no AtomicCompare with ADUE clear");
  endtask

  // Check that the close of an AtomicCompare's line named a walk in a state and replayed it
  // from the point where it consumed the line, which it then read again
  task automatic check_replayed(input int w, input logic [49:0] line, input int point,
                                input int state, input string what);
    int ci = find_event(w, EV_CLOSE, 0);
    int si;
    int expect_point;
    check(ci >= 0, $sformatf("%s: walk %0d named at the issue", what, w));
    if (ci < 0) return;
    check(w_events[w][ci].state == state && w_events[w][ci].point == point, $sformatf(
          "%s: walk %0d named in state %0d at point %0d, expected %0d and %0d", what, w,
          w_events[w][ci].state, w_events[w][ci].point, state, point));
    si = find_event(w, EV_RESTART, ci);
    expect_point = restart_point(w, point, w_events[w][ci].cyc,
                                 (si >= 0) ? w_events[w][si].cyc : cyc);
    check(si >= 0 && w_events[w][si].point == expect_point, $sformatf(
          "%s: walk %0d restarts at point %0d, expected %0d", what, w,
          (si >= 0) ? w_events[w][si].point : -1, expect_point));
    if (si < 0) return;
    check(find_read(w, line, w_events[w][si].cyc) >= 0,
          $sformatf("%s: walk %0d reads the line again", what, w));
  endtask

  // Wait until a walk creates an AtomicCompare
  task automatic wait_amo_new(input int w, input int count[WALK_N], input string what);
    int n = 0;
    while (amo_new_count[w] == count[w] && n < 2000) begin
      @(negedge clk);
      n++;
    end
    check(amo_new_count[w] != count[w],
          $sformatf("%s: walk %0d creates its AtomicCompare", what, w));
  endtask

  // Wait until every walk of a list has read a line
  task automatic wait_reads(input int walks[$], input logic [49:0] line, input string what);
    int n = 0;
    bit all = 0;
    while (!all && n < 2000) begin
      @(negedge clk);
      n++;
      all = 1;
      foreach (walks[i]) all &= (find_read(walks[i], line, 0) >= 0);
    end
    check(all, $sformatf("%s: every walk reads the line", what));
  endtask

  // Wait until every walk of a list has answered
  task automatic wait_walks(input int walks[$], input int limit, input string what);
    int n = 0;
    bit busy = 1;
    while (busy && n < limit) begin
      @(negedge clk);
      n++;
      busy = 0;
      foreach (walks[i]) busy |= w_active[walks[i]];
    end
    check(!busy, $sformatf("%s: walks answer within %0d cycles", what, limit));
  endtask

  // Issue the AtomicCompare held before its issue, alone
  task automatic issue_amo();
    amo_ready_pct = 100;
    @(negedge clk);
    amo_ready_pct = 0;
  endtask

  // AtomicCompare rules: other walks close at its issue, one per walk, stale responses
  task automatic test_amo_rules();
    ctx_t c;
    logic [63:0] va;
    logic [63:0] va2;
    logic [55:0] a1;
    logic [55:0] a0;
    logic [55:0] a2;
    logic [55:0] leaf;
    logic [55:0] leaf2;
    int wa;
    int wb;
    int count;
    int amos_before;
    int snap[WALK_N];
    $display("[%0t] test: AtomicCompare rules", $time);
    lb_hit_pct = 100;
    lb_wait_pct = 0;
    amo_ready_pct = 100;

    // A walk that consumed a line and waits for a later read when another walk's AtomicCompare to
    // the line issues is closed to joins and replayed from the point where it consumed the line.
    // Walk A reads a pointer in the line of walk B's 2 MiB leaf and waits for its own leaf.
    c = new_ctx(16'(720), SV48, 1'b1, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    va2 = va ^ (64'd1 << 21);
    leaf = map(c, va2, 1, leaf_pte(1, F_V | F_R | F_W));
    a1 = path_addr(c, va, 1);
    a0 = path_addr(c, va, 0);
    check(a1[55:6] == leaf[55:6], "pointer and leaf share a line");
    hold_addr[longint'(a0)] = 1;
    start_walk(c, va, 2'd0, -1, wa);
    repeat (20) @(negedge clk);
    count = lb_count[longint'(a1)>>6];
    amo_block = 1'b1;
    snap = amo_new_count;
    start_walk(c, va2, 2'd1, -1, wb);
    check(dut.we_pb_open[wa], $sformatf("walk %0d open before the AtomicCompare", wa));
    while (amo_new_count[wb] == snap[wb]) @(negedge clk);
    repeat (20) @(negedge clk);
    check(!dut.we_pb_open[wa], $sformatf("walk %0d closed by the AtomicCompare of walk %0d", wa, wb));
    hold_addr.delete(longint'(a0));
    repeat (100) @(negedge clk);
    amo_block = 1'b0;
    wait_idle(2000, "AtomicCompare snoops another walk");
    check(lb_count[longint'(a1)>>6] == count + 2,
          $sformatf("walk %0d reads the line again after the AtomicCompare of walk %0d (%0d)",
                    wa, wb, lb_count[longint'(a1)>>6] - count));
    check_replayed(wa, a1[55:6], read_point(1), ST_BEAT, "walk waiting for a later read");

    // A walk that takes no joins is replayed the same way
    c = new_ctx(16'(724), SV48, 1'b1, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    va2 = va ^ (64'd1 << 21);
    leaf = map(c, va2, 1, leaf_pte(1, F_V | F_R | F_W));
    a1 = path_addr(c, va, 1);
    a0 = path_addr(c, va, 0);
    hold_addr[longint'(a0)] = 1;
    start_walk(c, va, 2'd0, -1, wa, 1'b0, 1'b1);
    repeat (20) @(negedge clk);
    count = lb_count[longint'(a1)>>6];
    amo_block = 1'b1;
    snap = amo_new_count;
    start_walk(c, va2, 2'd1, -1, wb);
    while (amo_new_count[wb] == snap[wb]) @(negedge clk);
    repeat (20) @(negedge clk);
    hold_addr.delete(longint'(a0));
    repeat (100) @(negedge clk);
    amo_block = 1'b0;
    wait_idle(2000, "AtomicCompare replays a walk alone");
    check(lb_count[longint'(a1)>>6] == count + 2,
          $sformatf("walk %0d alone reads the line again after the AtomicCompare of walk %0d (%0d)",
                    wa, wb, lb_count[longint'(a1)>>6] - count));
    check_replayed(wa, a1[55:6], read_point(1), ST_BEAT, "walk alone waiting for a later read");

    // A walk replayed while its AtomicCompare is outstanding does not wait for it, sends no
    // second one before the response, and the old response does not end it
    c = new_ctx(16'(721), SV48, 1'b1, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    leaf = map(c, va, 0, leaf_pte(0, F_V | F_R | F_W));
    a2 = path_addr(c, va, 2);
    amo_block = 1'b1;
    snap = amo_new_count;
    start_walk(c, va, 2'd1, -1, wa);
    while (amo_new_count[wa] == snap[wa]) @(negedge clk);
    amos_before = amo_new_count[wa];
    count = lb_count[longint'(a2)>>6];
    mem_wr(a2, make_pte(new_page(), F_V));
    leaf2 = map(c, va, 0, leaf_pte(0, F_V | F_R | F_W));
    snoop(a2[55:6]);
    repeat (60) @(negedge clk);
    check(lb_count[longint'(a2)>>6] == count + 1, "walk replays while its AtomicCompare is outstanding");
    check(amo_new_count[wa] == amos_before, "no second AtomicCompare before the first answers");
    check(w_active[wa] && w_results[wa] >= 0, "walk still in flight behind the old AtomicCompare");
    amo_block = 1'b0;
    wait_idle(2000, "stale AtomicCompare response");
    check(amo_new_count[wa] == amos_before + 1, "one more AtomicCompare after the old response");
    check((mem_rd(leaf2) & 64'(F_A | F_D)) == 64'(F_A | F_D), "the new leaf has A and D set");

    // Two writes in two walks read one leaf with D clear and send AtomicCompares to it in
    // consecutive cycles, the second created in the issue cycle of the first. Neither issue
    // replays the other walk. With errors both walks end with the access fault, and when the
    // first update succeeds the second fails its compare and only that walk reads the leaf again.
    for (int kind = 0; kind < 2; kind++) begin
      c = new_ctx(16'(722 + kind), SV48, 1'b1, 1'b0);
      va = canon(SV48, {$urandom(), $urandom()});
      leaf = map(c, va, 0, leaf_pte(0, F_V | F_R | F_W | F_A));
      if (kind == 0) amo_err_addr[longint'(leaf)] = 1;
      amo_ready_pct = 0;
      amo_block = 1'b1;
      snap = amo_new_count;
      start_walk(c, va, 2'd1, -1, wa);
      start_walk(c, va, 2'd1, -1, wb);
      while (amo_new_count[wa] == snap[wa] && amo_new_count[wb] == snap[wb]) @(negedge clk);
      repeat (40) @(negedge clk);
      count = lb_count[longint'(leaf)>>6];
      amo_ready_pct = 100;
      while (amo_new_count[wa] == snap[wa] || amo_new_count[wb] == snap[wb]) @(negedge clk);
      repeat (40) @(negedge clk);
      amo_block = 1'b0;
      wait_idle(2000, $sformatf("two AtomicCompares to one PTE, kind %0d", kind));
      check(amo_new_count[wa] == snap[wa] + 1 && amo_new_count[wb] == snap[wb] + 1,
            $sformatf("one AtomicCompare each for walks %0d and %0d (%0d and %0d), kind %0d",
                      wa, wb, amo_new_count[wa] - snap[wa], amo_new_count[wb] - snap[wb], kind));
      check(lb_count[longint'(leaf)>>6] == count + kind,
            $sformatf("leaf line read %0d more times after the two issues, kind %0d",
                      lb_count[longint'(leaf)>>6] - count, kind));
      if (kind == 0) amo_err_addr.delete(longint'(leaf));
      else check((mem_rd(leaf) & 64'(F_A | F_D)) == 64'(F_A | F_D), "the leaf has A and D set");
    end
    amo_ready_pct = 70;
  endtask

  // A walk with a joined write holds its leaf for the check while the AtomicCompares of other
  // write walks to the same leaf fail again and again. The leaf has A set and D clear, and every
  // AtomicCompare to it ends with an error. In each round the joined walk and three write walks
  // below it take the leaf in one beat, the lowest write creates its AtomicCompare, and that one
  // issues alone while the others wait behind it. The writes take no joins, so each of them ends
  // in its round. Each issue finds the joined walk holding the leaf for its check or its own
  // update and waiting for no read, so the walk is closed to joins and not replayed. It reads
  // nothing more, so it goes on with the leaf and must end within three rounds.
  task automatic test_amo_close();
    ctx_t c;
    logic [63:0] va;
    logic [55:0] leaf;
    int wj;
    int w;
    int writers;
    int rounds;
    int reads;
    int n;
    $display("[%0t] test: AtomicCompares of other walks close a joined walk", $time);
    lb_hit_pct = 100;
    lb_wait_pct = 0;
    amo_ready_pct = 0;
    c = new_ctx(16'(730), SV39, 1'b1, 1'b0);
    va = canon(SV39, {$urandom(), $urandom()});
    leaf = map(c, va, 0, leaf_pte(0, F_V | F_R | F_W | F_A));
    amo_err_addr[longint'(leaf)] = 1;
    hold_addr[longint'(leaf)] = 1;

    // Start three writes, then the read that takes the joined write
    for (int i = 0; i < 3; i++) start_walk(c, va, 2'd1, -1, w, 1'b0, 1'b1);
    start_walk(c, va, 2'd0, -1, wj);
    repeat (20) @(negedge clk);
    force_join_walk = wj;
    force_join_acc = 2'd1;
    repeat (4) @(negedge clk);
    check(w_acc[wj] == 3'b011, $sformatf("walk %0d takes the joined write", wj));
    reads = w_reads[wj];

    rounds = 0;
    while (w_active[wj] && rounds < 6) begin
      // Keep three write walks below the joined walk
      writers = 0;
      for (int i = 0; i < WALK_N; i++) if (w_active[i] && i != wj) writers++;
      for (int i = writers; i < 3; i++) begin
        start_walk(c, va, 2'd1, -1, w, 1'b0, 1'b1);
        check(w < wj, $sformatf("write walk %0d below the joined walk %0d", w, wj));
      end
      repeat (60) @(negedge clk);

      // Deliver the leaf to every walk in one beat and hold any read of it again
      hold_addr.delete(longint'(leaf));
      repeat (3) @(negedge clk);
      hold_addr[longint'(leaf)] = 1;
      repeat (30) @(negedge clk);

      // Issue the lowest write's AtomicCompare alone, then the rest
      amo_ready_pct = 100;
      @(negedge clk);
      amo_ready_pct = 0;
      repeat (10) @(negedge clk);
      amo_ready_pct = 100;
      n = 0;
      while (w_active[wj] && n < 200) begin
        @(negedge clk);
        n++;
      end
      amo_ready_pct = 0;
      rounds++;
      if (w_active[wj]) $display("[%0t] amo close: round %0d, joined walk %0d in flight", $time, rounds, wj);
      else $display("[%0t] amo close: round %0d, joined walk %0d ended", $time, rounds, wj);
    end
    check(!w_active[wj], $sformatf("joined walk %0d ends within %0d rounds of failing AtomicCompares",
                                   wj, rounds));
    check(rounds <= 3, $sformatf("joined walk %0d ends after %0d rounds", wj, rounds));
    check(w_reads[wj] == reads, $sformatf("joined walk %0d reads %0d more times", wj,
                                          w_reads[wj] - reads));
    check(find_event(wj, EV_CLOSE, 0) >= 0, $sformatf("joined walk %0d named at an issue", wj));
    for (int i = 0; i < w_events[wj].size(); i++) begin
      if (w_events[wj][i].kind == EV_CLOSE) begin
        check(w_events[wj][i].state == ST_CHECK || w_events[wj][i].state == ST_AMO ||
                w_events[wj][i].state == ST_AMO_WAIT, $sformatf(
              "joined walk %0d holds its leaf at the issue (state %0d)", wj,
              w_events[wj][i].state));
      end
    end
    check(find_event(wj, EV_RESTART, 0) < 0, $sformatf("joined walk %0d is never replayed", wj));
    hold_addr.delete(longint'(leaf));
    amo_ready_pct = 100;
    wait_idle(4000, "write walks after the joined walk");
    amo_err_addr.delete(longint'(leaf));
    amo_ready_pct = 70;
  endtask

  // A single-stage walk whose leaf waits for its check when another walk's AtomicCompare to the
  // leaf issues is not replayed. It checks and answers with the PTE that it holds, and reads
  // nothing more. Walk Y writes the leaf, which has A set and D clear, and holds
  // its AtomicCompare back until the reads of the other walks take the leaf in one beat, after
  // which they wait for their checks in turn.
  task automatic test_close_check();
    ctx_t c;
    logic [63:0] va;
    logic [63:0] pte;
    logic [55:0] leaf;
    int wy;
    int snap[WALK_N];
    int w;
    int readers[$];
    int ci;
    int named;
    int held;
    int wait_min = lb_wait_min;
    int wait_max = lb_wait_max;
    $display("[%0t] test: a walk closed while its leaf waits for the check", $time);
    lb_hit_pct = 100;
    lb_wait_pct = 0;
    lb_wait_min = 0;
    lb_wait_max = 0;
    amo_ready_pct = 0;
    amo_block = 1'b1;
    c = new_ctx(16'(740), SV39, 1'b1, 1'b0);
    va = canon(SV39, {$urandom(), $urandom()});
    pte = leaf_pte(0, F_V | F_R | F_W | F_A);
    leaf = map(c, va, 0, pte);

    // Create the write's AtomicCompare and keep it from issuing
    snap = amo_new_count;
    start_walk(c, va, 2'd1, -1, wy);
    wait_amo_new(wy, snap, "close at the check");

    // Start the reads and hold the leaf until each of them waits for it
    hold_addr[longint'(leaf)] = 1;
    for (int i = 0; i < WALK_N - 1; i++) begin
      start_walk(c, va, 2'd0, -1, w);
      readers.push_back(w);
    end
    wait_reads(readers, leaf[55:6], "close at the check");
    repeat (10) @(negedge clk);

    // Deliver the leaf and issue the AtomicCompare
    hold_addr.delete(longint'(leaf));
    issue_amo();
    wait_walks(readers, 400, "close at the check");
    amo_block = 1'b0;
    amo_ready_pct = 70;
    wait_idle(2000, "close at the check");
    check((mem_rd(leaf) & 64'(F_D)) != 0, "the write sets D after the reads answer");

    // Check each read that the issue named
    named = 0;
    held = 0;
    foreach (readers[i]) begin
      w  = readers[i];
      ci = find_event(w, EV_CLOSE, 0);
      if (ci < 0) continue;
      named++;
      if (w_events[w][ci].state == ST_CHECK) held++;
      check(w_events[w][ci].state == ST_CHECK || w_events[w][ci].state == ST_RESULT, $sformatf(
            "close at the check: walk %0d holds its leaf at the issue (state %0d)", w,
            w_events[w][ci].state));
      check(find_event(w, EV_RESTART, 0) < 0,
            $sformatf("close at the check: walk %0d is not replayed", w));
      check(count_events(w, EV_READ, w_events[w][ci].cyc, cyc + 1) == 0 &&
              count_events(w, EV_LOOKUP, w_events[w][ci].cyc, cyc + 1) == 0,
            $sformatf("close at the check: walk %0d reads nothing after the issue", w));
      check(count_events(w, EV_CHECK, w_events[w][ci].cyc, cyc + 1) ==
              ((w_events[w][ci].state == ST_CHECK) ? 1 : 0),
            $sformatf("close at the check: walk %0d checks its leaf once", w));
      check(w_last_kind[w] == 1'b0 && w_res_perm[w] == pte[7:0] && w_res_ppn[w] == pte[53:10],
            $sformatf("close at the check: walk %0d answers with the leaf it held (perm %h)", w,
                      w_res_perm[w]));
    end
    $display("[%0t] close at the check: %0d named, %0d waiting for the check", $time, named, held);
    check(held > 0, "close at the check: a read waits for its check at the issue");
    lb_wait_min = wait_min;
    lb_wait_max = wait_max;
  endtask

  // A walk that waits for the beat of the line at its current PTE when another walk's
  // AtomicCompare to the line issues is closed to joins and not replayed, and takes the beat that
  // arrives. Here the beat comes after the update and carries D set.
  task automatic test_close_fill();
    ctx_t c;
    logic [63:0] va;
    logic [55:0] leaf;
    int wy;
    int snap[WALK_N];
    int wx;
    int ci;
    int count;
    int n;
    int readers[$];
    int wait_min = lb_wait_min;
    int wait_max = lb_wait_max;
    $display("[%0t] test: a walk closed while its leaf's line fills", $time);
    lb_hit_pct = 100;
    lb_wait_pct = 0;
    lb_wait_min = 0;
    lb_wait_max = 0;
    amo_ready_pct = 0;
    amo_block = 1'b0;
    c = new_ctx(16'(741), SV39, 1'b1, 1'b0);
    va = canon(SV39, {$urandom(), $urandom()});
    leaf = map(c, va, 0, leaf_pte(0, F_V | F_R | F_W | F_A));

    // Create the write's AtomicCompare, then start the read that waits for the leaf
    snap = amo_new_count;
    start_walk(c, va, 2'd1, -1, wy);
    wait_amo_new(wy, snap, "close at the fill");
    hold_addr[longint'(leaf)] = 1;
    start_walk(c, va, 2'd0, -1, wx);
    readers.push_back(wx);
    wait_reads(readers, leaf[55:6], "close at the fill");
    repeat (10) @(negedge clk);
    count = lb_count[longint'(leaf)>>6];
    check(we_pb_open[wx], $sformatf("close at the fill: walk %0d open before the issue", wx));

    // Issue the AtomicCompare and let it finish before the beat
    issue_amo();
    n = 0;
    while (find_event(wx, EV_CLOSE, 0) < 0 && n < 20) begin
      @(negedge clk);
      n++;
    end
    ci = find_event(wx, EV_CLOSE, 0);
    check(ci >= 0, $sformatf("close at the fill: walk %0d named at the issue", wx));
    if (ci >= 0) begin
      check((w_events[wx][ci].state == ST_BEAT || w_events[wx][ci].state == ST_LB_WAIT) &&
              w_events[wx][ci].point == read_point(0), $sformatf(
            "close at the fill: walk %0d waits for its leaf at the issue (state %0d, point %0d)",
            wx, w_events[wx][ci].state, w_events[wx][ci].point));
    end
    @(negedge clk);
    check(!we_pb_open[wx], $sformatf("close at the fill: walk %0d closed to joins", wx));
    n = 0;
    while (w_active[wy] && n < 200) begin
      @(negedge clk);
      n++;
    end
    check(!w_active[wy] && (mem_rd(leaf) & 64'(F_D)) != 0, "close at the fill: the update lands");

    // Deliver the leaf as it is after the update
    hold_addr.delete(longint'(leaf));
    amo_ready_pct = 70;
    wait_idle(2000, "close at the fill");
    check(find_event(wx, EV_RESTART, 0) < 0,
          $sformatf("close at the fill: walk %0d is not replayed", wx));
    check(lb_count[longint'(leaf)>>6] == count,
          $sformatf("close at the fill: walk %0d reads the line once", wx));
    check(w_last_kind[wx] == 1'b0 && w_res_perm[wx] == mem_rd(leaf)[7:0], $sformatf(
          "close at the fill: walk %0d answers with the beat that arrives (perm %h)", wx,
          w_res_perm[wx]));
    lb_wait_min = wait_min;
    lb_wait_max = wait_max;
  endtask

  // Start the walks of the pointer cases. Walk Y writes a 2 MiB leaf with A set and D clear in
  // the line of the level-1 pointer of the reads and holds its AtomicCompare back. The reads take
  // the pointer in one beat and wait for their checks in turn.
  task automatic start_pointer_case(input logic [15:0] ctxid, input string what, output ctx_t c,
                                    output logic [63:0] va, output int readers[$]);
    logic [63:0] va2;
    logic [55:0] a1;
    logic [55:0] leaf;
    int wy;
    int snap[WALK_N];
    int w;
    c = new_ctx(ctxid, SV48, 1'b1, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    va2 = va ^ (64'd1 << 21);
    leaf = map(c, va2, 1, leaf_pte(1, F_V | F_R | F_W | F_A));
    a1 = path_addr(c, va, 1);
    check(a1[55:6] == leaf[55:6], $sformatf("%s: pointer and leaf share a line", what));
    snap = amo_new_count;
    start_walk(c, va2, 2'd1, -1, wy);
    wait_amo_new(wy, snap, what);
    hold_addr[longint'(a1)] = 1;
    readers.delete();
    for (int i = 0; i < WALK_N - 1; i++) begin
      start_walk(c, va, 2'd0, -1, w);
      readers.push_back(w);
    end
    wait_reads(readers, a1[55:6], what);
    repeat (10) @(negedge clk);
    hold_addr.delete(longint'(a1));
  endtask

  // Check a walk that was named at the issue by the rule of the close
  // A walk that waits for a later read than the line's is replayed at the line's point. Any other
  // is closed, and it goes on as long as it reads nothing. Once it reads, by a line-buffer or a
  // walk-cache lookup, it checks, updates and answers nothing until it restarts at the line's
  // point, or earlier when the record also picks it as a victim, and it then reads the line
  // again. Count the walks that held their PTE from the line for the check at the issue, and the
  // closed walks that read again.
  task automatic check_close_rule(input int w, input logic [49:0] line, input int point,
                                  input string what, inout int held, inout int reread);
    int ci = find_event(w, EV_CLOSE, 0);
    int fi;
    int si;
    int expect_point;
    longint closed;
    longint first;
    longint restart;
    if (ci < 0) return;
    closed = w_events[w][ci].cyc;
    check(w_events[w][ci].point == point, $sformatf("%s: walk %0d named at point %0d, expected %0d",
                                                    what, w, w_events[w][ci].point, point));
    if (w_events[w][ci].state == ST_CHECK && w_events[w][ci].addr[55:6] == line) held++;
    fi = -1;
    for (int i = 0; i < w_events[w].size() && fi < 0; i++) begin
      if ((w_events[w][i].kind == EV_READ || w_events[w][i].kind == EV_LOOKUP) &&
          w_events[w][i].cyc >= closed) begin
        fi = i;
      end
    end
    if (w_events[w][ci].state == ST_LB_WAIT || w_events[w][ci].state == ST_BEAT) begin
      check_replayed(w, line, point, w_events[w][ci].state, what);
    end else if (fi < 0) begin
      check(find_event(w, EV_RESTART, ci) < 0,
            $sformatf("%s: walk %0d reads nothing after the issue and is not replayed", what, w));
    end else begin
      reread++;
      first = w_events[w][fi].cyc;
      si = find_event(w, EV_RESTART, ci);
      restart = (si >= 0) ? w_events[w][si].cyc : cyc;
      expect_point = restart_point(w, point, closed, restart);
      check(si >= 0 && w_events[w][si].point == expect_point,
            $sformatf("%s: walk %0d restarts at point %0d after it reads again, expected %0d",
                      what, w, (si >= 0) ? w_events[w][si].point : -1, expect_point));
      check(count_events(w, EV_CHECK, first + 1, restart + 1) == 0,
            $sformatf("%s: walk %0d checks nothing that it read after the issue", what, w));
      check(count_events(w, EV_AMO, first, restart + 1) == 0 &&
              count_events(w, EV_RESULT, first, restart + 1) == 0,
            $sformatf("%s: walk %0d neither updates nor answers before its restart", what, w));
      check(find_read(w, line, restart) >= 0,
            $sformatf("%s: walk %0d reads the line again after its restart", what, w));
    end
    check(w_last_kind[w] == 1'b0, $sformatf("%s: walk %0d answers DONE", what, w));
  endtask

  // A walk closed while its pointer waits for the check reads the next level after the issue. It
  // must not check, update or answer with that read. It restarts at the pointer's point and reads
  // the pointer's line again.
  task automatic test_close_reread();
    ctx_t c;
    logic [63:0] va;
    logic [55:0] a1;
    int readers[$];
    int ci;
    int named;
    int held;
    int reread;
    int wait_min = lb_wait_min;
    int wait_max = lb_wait_max;
    $display("[%0t] test: a closed walk that reads again restarts at the line's point", $time);
    lb_hit_pct = 100;
    lb_wait_pct = 0;
    lb_wait_min = 0;
    lb_wait_max = 0;
    amo_ready_pct = 0;
    amo_block = 1'b1;
    start_pointer_case(16'(742), "close and read again", c, va, readers);
    a1 = path_addr(c, va, 1);
    issue_amo();
    repeat (5) @(negedge clk);
    foreach (readers[i]) begin
      ci = find_event(readers[i], EV_CLOSE, 0);
      if (ci >= 0 && w_events[readers[i]][ci].state == ST_CHECK &&
          w_events[readers[i]][ci].addr[55:6] == a1[55:6]) begin
        check(!we_pb_open[readers[i]],
              $sformatf("close and read again: walk %0d closed to joins", readers[i]));
      end
    end
    wait_walks(readers, 1000, "close and read again");
    amo_block = 1'b0;
    amo_ready_pct = 70;
    wait_idle(2000, "close and read again");

    named = 0;
    held = 0;
    reread = 0;
    foreach (readers[i]) begin
      if (find_event(readers[i], EV_CLOSE, 0) >= 0) named++;
      check_close_rule(readers[i], a1[55:6], read_point(1), "close and read again", held, reread);
    end
    $display("[%0t] close and read again: %0d named, %0d waiting for the check, %0d read again",
             $time, named, held, reread);
    check(held > 0, "close and read again: a read waits for its check at the issue");
    check(reread > 0, "close and read again: a closed walk reads again");
    lb_wait_min = wait_min;
    lb_wait_max = wait_max;
  endtask

  // A nested walk closed while its first-stage leaf waits for the check translates the final
  // page after the issue. It must not check or answer with that translation, and it restarts at
  // the leaf's point and reads the leaf's line again. Walk Y writes the leaf, which has A set and
  // D clear, and holds its AtomicCompare back until the reads take the leaf in one beat.
  task automatic test_close_nested();
    ctx_t c;
    logic [63:0] va;
    logic [63:0] pte;
    logic [55:0] leaf;
    int wy;
    int snap[WALK_N];
    int w;
    int readers[$];
    int named;
    int held;
    int reread;
    int wait_min = lb_wait_min;
    int wait_max = lb_wait_max;
    $display("[%0t] test: a closed nested walk that translates its leaf restarts at the leaf",
             $time);
    lb_hit_pct = 100;
    lb_wait_pct = 0;
    lb_wait_min = 0;
    lb_wait_max = 0;
    amo_ready_pct = 0;
    amo_block = 1'b1;
    c = new_nested_ctx(16'(744), SV39, 2'd3, 1'b1);
    va = canon(SV39, {$urandom(), $urandom()});
    leaf = nmap(c, va, 0, leaf_pte(0, F_V | F_R | F_W | F_U | F_A));
    pte = mem_rd(leaf);
    void'(s2_map(c, {8'h00, pte[53:10], 12'h000}, 0, make_pte(44'h33_0000, F_RWX | F_U)));

    // Create the write's AtomicCompare, then let the reads take the leaf in one beat
    // Six reads are enough, and more of them would fill the record with their sub-walks.
    snap = amo_new_count;
    start_walk(c, va, 2'd1, -1, wy);
    wait_amo_new(wy, snap, "nested close");
    hold_addr[longint'(leaf)] = 1;
    for (int i = 0; i < WALK_N - 1 && i < 6; i++) begin
      start_walk(c, va, 2'd0, -1, w);
      readers.push_back(w);
    end
    wait_reads(readers, leaf[55:6], "nested close");
    repeat (10) @(negedge clk);
    hold_addr.delete(longint'(leaf));
    issue_amo();
    wait_walks(readers, 3000, "nested close");
    amo_block = 1'b0;
    amo_ready_pct = 70;
    wait_idle(3000, "nested close");

    named = 0;
    held = 0;
    reread = 0;
    foreach (readers[i]) begin
      if (find_event(readers[i], EV_CLOSE, 0) >= 0) named++;
      check_close_rule(readers[i], leaf[55:6], read_point(0), "nested close", held, reread);
    end
    $display("[%0t] nested close: %0d named, %0d waiting for the check, %0d read again", $time,
             named, held, reread);
    check(held > 0, "nested close: a read waits for its check at the issue");
    check(reread > 0, "nested close: a closed walk reads again");
    lb_wait_min = wait_min;
    lb_wait_max = wait_max;
  endtask

  // A closed walk that has read the next level waits for that line when a snoop of it arrives.
  // The snoop's point is later than the pointer's, and the walk restarts at the pointer's point.
  task automatic test_close_snoop();
    ctx_t c;
    logic [63:0] va;
    logic [55:0] a1;
    logic [55:0] a0;
    int readers[$];
    int waiting[$];
    int ci;
    int named;
    int held;
    int reread;
    int wait_min = lb_wait_min;
    int wait_max = lb_wait_max;
    $display("[%0t] test: a snoop of a later line restarts a closed walk at the line's point",
             $time);
    lb_hit_pct = 100;
    lb_wait_pct = 0;
    lb_wait_min = 0;
    lb_wait_max = 0;
    amo_ready_pct = 0;
    amo_block = 1'b1;
    start_pointer_case(16'(743), "snoop after the close", c, va, readers);
    a1 = path_addr(c, va, 1);
    a0 = path_addr(c, va, 0);
    hold_addr[longint'(a0)] = 1;
    issue_amo();

    // Snoop the next level's line once the closed walks wait for it with no restart pending
    repeat (40) @(negedge clk);
    foreach (readers[i]) begin
      ci = find_event(readers[i], EV_CLOSE, 0);
      if (ci >= 0 && w_events[readers[i]][ci].state == ST_CHECK &&
          w_events[readers[i]][ci].addr[55:6] == a1[55:6]) begin
        waiting.push_back(readers[i]);
        check(find_read(readers[i], a0[55:6], w_events[readers[i]][ci].cyc) >= 0 &&
                !dut.wk_rs_valid[readers[i]],
              $sformatf("snoop after the close: walk %0d waits for the next level", readers[i]));
      end
    end
    snoop(a0[55:6]);
    repeat (5) @(negedge clk);
    foreach (waiting[i]) begin
      check(dut.wk_rs_valid[waiting[i]],
            $sformatf("snoop after the close: walk %0d takes the snoop's restart", waiting[i]));
    end
    hold_addr.delete(longint'(a0));
    wait_walks(readers, 1000, "snoop after the close");
    amo_block = 1'b0;
    amo_ready_pct = 70;
    wait_idle(2000, "snoop after the close");

    named = 0;
    held = 0;
    reread = 0;
    foreach (readers[i]) begin
      if (find_event(readers[i], EV_CLOSE, 0) >= 0) named++;
      check_close_rule(readers[i], a1[55:6], read_point(1), "snoop after the close", held, reread);
    end
    $display("[%0t] snoop after the close: %0d named, %0d waiting for the check, %0d read again",
             $time, named, held, reread);
    check(held > 0, "snoop after the close: a read waits for its check at the issue");
    check(reread > 0, "snoop after the close: a closed walk reads again");
    lb_wait_min = wait_min;
    lb_wait_max = wait_max;
  endtask

  // Present a read join to a walk for one cycle and tell whether the walk engine accepts it
  task automatic try_join(input int w, output bit ok);
    force_join_walk = w;
    force_join_acc = 2'd0;
    @(negedge clk);
    ok = pb_we_join_valid && (int'(pb_we_join_walk) == w) && we_pb_join_ok;
  endtask

  // Another walk's AtomicCompare closes only the walks that consumed its line, and a snoop closes
  // none. Walk A takes a pointer from the line of walk Y's 2 MiB leaf and walk B, in a context of
  // its own, reads only other lines. Both wait for their leaves when Y's AtomicCompare issues, and
  // from the cycle after the record's answer B takes a join and A refuses one. Walk S is then
  // replayed by an invalidating snoop of its pointer's line and still takes a join after the
  // replay, as it has not checked its leaf.
  task automatic test_close_open();
    ctx_t c;
    ctx_t cb;
    ctx_t cs;
    logic [63:0] va;
    logic [63:0] va2;
    logic [63:0] vb;
    logic [63:0] vs;
    logic [55:0] leaf;
    logic [55:0] a1;
    logic [55:0] a0;
    logic [55:0] b0;
    logic [55:0] s1;
    logic [55:0] s0;
    int wy;
    int wa;
    int wb;
    int ws;
    int snap[WALK_N];
    int walks[$];
    int si;
    int n;
    bit ok;
    int wait_min = lb_wait_min;
    int wait_max = lb_wait_max;
    $display("[%0t] test: walks that keep taking joins at an AtomicCompare and a snoop", $time);
    lb_hit_pct = 100;
    lb_wait_pct = 0;
    lb_wait_min = 0;
    lb_wait_max = 0;
    amo_ready_pct = 0;
    amo_block = 1'b1;

    // Map A's level-1 pointer into the line of Y's leaf, which has A set and D clear
    c = new_ctx(16'(745), SV48, 1'b1, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    va2 = va ^ (64'd1 << 21);
    leaf = map(c, va2, 1, leaf_pte(1, F_V | F_R | F_W | F_A));
    a1 = path_addr(c, va, 1);
    a0 = path_addr(c, va, 0);
    check(a1[55:6] == leaf[55:6], "open at the issue: pointer and leaf share a line");
    cb = new_ctx(16'(746), SV48, 1'b1, 1'b0);
    vb = canon(SV48, {$urandom(), $urandom()});
    void'(map(cb, vb, 0, leaf_pte(0, F_RWX)));
    b0 = path_addr(cb, vb, 0);

    // Create Y's AtomicCompare and hold it back
    snap = amo_new_count;
    start_walk(c, va2, 2'd1, -1, wy);
    wait_amo_new(wy, snap, "open at the issue");

    // Start A and B and hold each of them at its leaf
    hold_addr[longint'(a0)] = 1;
    hold_addr[longint'(b0)] = 1;
    start_walk(c, va, 2'd0, -1, wa);
    start_walk(cb, vb, 2'd0, -1, wb);
    walks = '{wa};
    wait_reads(walks, a0[55:6], "open at the issue");
    walks = '{wb};
    wait_reads(walks, b0[55:6], "open at the issue");
    repeat (5) @(negedge clk);
    check(find_read(wa, leaf[55:6], 0) >= 0 && find_read(wb, leaf[55:6], 0) < 0, $sformatf(
          "open at the issue: walk %0d reads the line and walk %0d does not", wa, wb));
    check(we_pb_open[wa] && we_pb_open[wb],
          $sformatf("open at the issue: walks %0d and %0d open before the issue", wa, wb));

    // Issue the AtomicCompare and wait for the record's answer for its line
    issue_amo();
    n = 0;
    while (!dut.amo_close_q && n < 20) begin
      @(negedge clk);
      n++;
    end
    check(dut.amo_close_q, "open at the issue: the record answers for the line");

    // Join B, then A, in the cycles after the answer
    try_join(wb, ok);
    check(ok, $sformatf("open at the issue: walk %0d takes a join after the answer", wb));
    check(we_pb_open[wb] && !we_pb_open[wa], $sformatf(
          "open at the issue: walk %0d open and walk %0d closed after the answer", wb, wa));
    try_join(wa, ok);
    check(!ok, $sformatf("open at the issue: walk %0d refuses a join after the answer", wa));
    check(find_event(wa, EV_CLOSE, 0) >= 0 && find_event(wb, EV_CLOSE, 0) < 0, $sformatf(
          "open at the issue: walk %0d named at the issue and walk %0d not", wa, wb));
    repeat (10) @(negedge clk);
    try_join(wb, ok);
    check(ok && we_pb_open[wb],
          $sformatf("open at the issue: walk %0d still takes joins after the issue", wb));

    // Let the walks finish
    hold_addr.delete(longint'(a0));
    hold_addr.delete(longint'(b0));
    amo_block = 1'b0;
    amo_ready_pct = 70;
    wait_idle(2000, "open at the issue");
    check(find_event(wb, EV_RESTART, 0) < 0 && w_last_kind[wb] == 1'b0,
          $sformatf("open at the issue: walk %0d answers DONE with no replay", wb));
    check(w_last_kind[wa] == 1'b0, $sformatf("open at the issue: walk %0d answers DONE", wa));

    // Snoop S's pointer line while the line buffer answers RETRY for its leaf
    // The leaf never arrives, so S has not checked it and the replay applies in the retry wait.
    cs = new_ctx(16'(747), SV48, 1'b0, 1'b0);
    vs = canon(SV48, {$urandom(), $urandom()});
    void'(map(cs, vs, 0, leaf_pte(0, F_RWX)));
    s1 = path_addr(cs, vs, 1);
    s0 = path_addr(cs, vs, 0);
    retry_addr[longint'(s0)] = 1;
    start_walk(cs, vs, 2'd0, -1, ws);
    walks = '{ws};
    wait_reads(walks, s0[55:6], "open at a snoop");
    repeat (5) @(negedge clk);
    check(we_pb_open[ws], $sformatf("open at a snoop: walk %0d open before the snoop", ws));
    snoop(s1[55:6]);

    // Wait for the replay and the next read of the leaf
    n  = 0;
    si = find_event(ws, EV_RESTART, 0);
    while ((si < 0 || find_read(ws, s0[55:6], w_events[ws][si].cyc) < 0) && n < 200) begin
      @(negedge clk);
      n++;
      si = find_event(ws, EV_RESTART, 0);
    end
    check(si >= 0 && w_events[ws][si].point == read_point(1), $sformatf(
          "open at a snoop: walk %0d replays at point %0d, expected %0d", ws,
          (si >= 0) ? w_events[ws][si].point : -1, read_point(1)));
    check(si >= 0 && find_read(ws, s1[55:6], w_events[ws][si].cyc) >= 0 &&
            find_read(ws, s0[55:6], w_events[ws][si].cyc) >= 0,
          $sformatf("open at a snoop: walk %0d reads both lines again", ws));
    n = 0;
    foreach (w_events[ws][i]) begin
      if (w_events[ws][i].kind == EV_CHECK && w_events[ws][i].addr[55:6] == s0[55:6]) n++;
    end
    check(n == 0, $sformatf("open at a snoop: walk %0d checks no leaf", ws));
    repeat (2) @(negedge clk);
    try_join(ws, ok);
    check(ok && we_pb_open[ws], $sformatf("open at a snoop: walk %0d takes a join after the replay", ws));

    // Let the walk finish
    retry_addr.delete(longint'(s0));
    wait_idle(2000, "open at a snoop");
    check(w_last_kind[ws] == 1'b0, $sformatf("open at a snoop: walk %0d answers DONE", ws));
    lb_wait_min = wait_min;
    lb_wait_max = wait_max;
  endtask

  // A snoop of a consumed pointer's line restarts a walk that waits for its own AtomicCompare,
  // and the restart is applied from that wait in the cycle of the answer. The answer is dropped,
  // so the walk restarts once, at the pointer's point, and follows the rewritten pointer to a new
  // leaf. The answer is a compare failure in the first pass and a success in the second. The
  // model answers a cycle after its release, so the answer is released in the cycle that the
  // walk takes the snoop's restart, which it applies in the next cycle.
  task automatic test_amo_apply();
    ctx_t c;
    logic [63:0] va;
    logic [63:0] new_leaf;
    logic [55:0] a2;
    logic [55:0] old_leaf;
    logic [55:0] leaf;
    int w;
    int walks[$];
    int snap[WALK_N];
    int amos_before;
    int n;
    int ri;
    int restarts;
    int first_read;
    bit released;
    longint snoop_cyc;
    string what;
    $display("[%0t] test: a restart applied from the AtomicCompare wait in the cycle of its answer",
             $time);
    lb_hit_pct = 100;
    lb_wait_pct = 0;
    amo_ready_pct = 100;
    for (int kind = 0; kind < 2; kind++) begin
      what = kind ? "restart at a successful answer" : "restart at a compare failure";

      // Hold the AtomicCompare of a write to a leaf with A and D clear
      c = new_ctx(16'(750 + kind), SV48, 1'b1, 1'b0);
      va = canon(SV48, {$urandom(), $urandom()});
      old_leaf = map(c, va, 0, leaf_pte(0, F_V | F_R | F_W));
      a2 = path_addr(c, va, 2);
      if (kind == 0) amo_mutate[longint'(old_leaf)] = leaf_pte(0, F_V | F_R | F_W);
      amo_block = 1'b1;
      snap = amo_new_count;
      start_walk(c, va, 2'd1, -1, w);
      wait_amo_new(w, snap, what);
      amos_before = amo_new_count[w];
      n = 0;
      while (int'(dut.wk_state_flat[w*ST_W+:ST_W]) != ST_AMO_WAIT && n < 200) begin
        @(negedge clk);
        n++;
      end
      repeat (20) @(negedge clk);
      check(int'(dut.wk_state_flat[w*ST_W+:ST_W]) == ST_AMO_WAIT && !dut.wk_rs_valid[w],
            $sformatf("%s: walk %0d waits for its AtomicCompare", what, w));

      // Rewrite the level-2 pointer to a new path and snoop its line
      mem_wr(a2, make_pte(new_page(), F_V));
      new_leaf = leaf_pte(0, F_V | F_R | F_W);
      leaf = map(c, va, 0, new_leaf);
      check(leaf[55:6] != old_leaf[55:6], $sformatf("%s: the new leaf is on another line", what));
      snoop_cyc = cyc;
      released = 0;
      fork
        snoop(a2[55:6]);
        begin
          // Release the answer in the cycle that the walk takes the snoop's restart
          n = 0;
          while (!released && n < 40) begin
            @(negedge clk);
            n++;
            if (ctx_rq_take[w] && !dut.wk_rs_valid[w] &&
                int'(dut.wk_state_flat[w*ST_W+:ST_W]) == ST_AMO_WAIT) begin
              amo_block = 1'b0;
              released  = 1;
            end
          end

          // Check that the restart is applied in the cycle of the answer
          @(negedge clk);
          check(released && dut.wk_apply[w] && ax_we_amo_done && int'(ax_we_amo_done_walk) == w &&
                  ax_we_amo_done_ok == 1'(kind) && !ax_we_amo_done_err,
                $sformatf("%s: walk %0d applies the snoop's restart in the cycle of its answer",
                          what, w));
        end
      join
      walks = '{w};
      wait_walks(walks, 2000, what);

      // Expect one restart, at the pointer's point, then the pointer's read and the new path
      restarts = 0;
      ri = -1;
      foreach (w_events[w][i]) begin
        if (w_events[w][i].kind == EV_RESTART && w_events[w][i].cyc >= snoop_cyc) begin
          restarts++;
          if (ri < 0) ri = i;
        end
      end
      $display("[%0t] %s: walk %0d restarts %0d times, first at point %0d", $time, what, w,
               restarts, (ri >= 0) ? w_events[w][ri].point : -1);
      check(restarts == 1, $sformatf("%s: walk %0d restarts %0d times after the snoop, expected 1",
                                     what, w, restarts));
      check(ri >= 0 && w_events[w][ri].point == read_point(2) &&
              w_events[w][ri].state == ST_AMO_WAIT, $sformatf(
            "%s: walk %0d restarts at point %0d in state %0d, expected %0d in the AtomicCompare wait",
            what, w, (ri >= 0) ? w_events[w][ri].point : -1,
            (ri >= 0) ? w_events[w][ri].state : -1, read_point(2)));
      if (ri >= 0) begin
        first_read = -1;
        foreach (w_events[w][i]) begin
          if (first_read < 0 && w_events[w][i].kind == EV_READ &&
              w_events[w][i].cyc >= w_events[w][ri].cyc) begin
            first_read = i;
          end
        end
        check(first_read >= 0 && w_events[w][first_read].addr == a2, $sformatf(
              "%s: walk %0d reads %h first after the restart, expected the pointer %h", what, w,
              (first_read >= 0) ? w_events[w][first_read].addr : 56'd0, a2));
        check(find_read(w, old_leaf[55:6], w_events[w][ri].cyc) < 0,
              $sformatf("%s: walk %0d does not read the old leaf again", what, w));
        check(find_read(w, leaf[55:6], w_events[w][ri].cyc) >= 0,
              $sformatf("%s: walk %0d reads the new leaf", what, w));
      end
      check(amo_new_count[w] == amos_before + 1,
            $sformatf("%s: walk %0d sends one AtomicCompare to the new leaf (%0d)", what, w,
                      amo_new_count[w] - amos_before));
      check(w_last_kind[w] == 1'b0 && w_res_ppn[w] == new_leaf[53:10],
            $sformatf("%s: walk %0d answers DONE with the new leaf's page", what, w));
      check((mem_rd(leaf) & 64'(F_A | F_D)) == 64'(F_A | F_D),
            $sformatf("%s: the new leaf has A and D set", what));
      if (kind == 0) amo_mutate.delete(longint'(old_leaf));
    end
    amo_ready_pct = 70;
  endtask

  // INVAL turns walks in scope into REDO
  task automatic test_inval();
    ctx_t c[6];
    logic [63:0] va[6];
    logic [55:0] hold[6];
    int w[6];
    $display("[%0t] test: INVAL", $time);
    lb_hit_pct  = 100;
    lb_wait_pct = 0;
    for (int scope = 0; scope < 5; scope++) begin
      for (int i = 0; i < 6; i++) begin
        c[i]  = new_ctx(16'(400 + i), (i % 2) ? SV39 : SV48, 1'b0, 1'b0);
        va[i] = canon(c[i].mode, {$urandom(), $urandom()});
        void'(map(c[i], va[i], 0, leaf_pte(0, F_RWX)));
        hold[i] = path_addr(c[i], va[i], 0);
        hold_addr[longint'(hold[i])] = 1;
        start_walk(c[i], va[i], 2'd0, -1, w[i]);
      end
      repeat (30) @(negedge clk);
      case (scope)
        0: inval(3'(scope), 16'd0, c[1].asid, va[1] ^ 64'h1000_0000);
        1: inval(3'(scope), 16'd0, c[2].asid, 64'd0);
        3: inval(3'(scope), c[3].ctxid, 16'd0, 64'd0);
        default: inval(3'(scope), 16'd0, 16'd0, 64'd0);
      endcase
      repeat (5) @(negedge clk);
      for (int i = 0; i < 6; i++) hold_addr.delete(longint'(hold[i]));
      wait_idle(2000, $sformatf("INVAL scope %0d", scope));
      for (int i = 0; i < 6; i++) begin
        automatic
        bit
        in_scope = (scope == 2) || (scope == 4) || (scope == 0 && i == 1) ||
            (scope == 1 && i == 2) || (scope == 3 && i == 3);
        check(w_last_kind[w[i]] == in_scope, $sformatf(
              "INVAL scope %0d walk %0d (context %0d) kind %0d", scope, i, w[i], w_last_kind[w[i]]
              ));
      end
    end
  endtask

  // INVAL swept across a walk's final step and result
  task automatic test_inval_timing();
    ctx_t c;
    logic [63:0] va;
    int w;
    int redo = 0;
    int done = 0;
    $display("[%0t] test: INVAL against the final step", $time);
    lb_hit_pct  = 100;
    lb_wait_pct = 0;
    for (int offset = 0; offset < 16; offset++) begin
      c  = new_ctx(16'(450 + offset), SV39, 1'b0, 1'b0);
      va = canon(SV39, {$urandom(), $urandom()});
      void'(map(c, va, 0, leaf_pte(0, F_RWX)));
      start_walk(c, va, 2'd0, -1, w);
      repeat (offset) @(negedge clk);
      inval(3'd0, 16'd0, c.asid, va);
      wait_idle(2000, "INVAL against the final step");
      if (w_last_kind[w]) redo++;
      else done++;
    end
    check(redo > 0 && done > 0, $sformatf("INVAL sweep gives REDO (%0d) and DONE (%0d)", redo, done
          ));

    // INVAL in the cycle of the start
    c  = new_ctx(16'(470), SV48, 1'b0, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    start_walk(c, va, 2'd0, -1, w, 1'b1);
    wait_idle(2000, "INVAL with the start");
    check(w_last_kind[w] == 1'b1, "INVAL in the start cycle answers REDO");
  endtask

  // Walk-cache replay and snoops
  task automatic test_replay_snoop();
    ctx_t c;
    logic [63:0] va;
    logic [55:0] a2;
    logic [55:0] a1;
    int w;
    int replays;
    int lookups;
    int count;
    $display("[%0t] test: replay and snoop", $time);
    lb_hit_pct = 100;
    lb_wait_pct = 0;

    // Replay from the start on wc_we_replay
    c = new_ctx(16'(500), SV48, 1'b0, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    a1 = path_addr(c, va, 0);
    hold_addr[longint'(a1)] = 1;
    start_walk(c, va, 2'd0, 1, w);
    replays = w_replays[w];
    lookups = w_lookups[w];
    repeat (20) @(negedge clk);
    wc_we_replay[w] = 1'b1;
    @(negedge clk);
    wc_we_replay = '0;
    hold_addr.delete(longint'(a1));
    wait_idle(2000, "replay");
    check(w_replays[w] == replays + 1 && w_lookups[w] == lookups + 1,
          "replay restarts from a lookup");

    // Snoop of a consumed pointer line restarts from its level
    c  = new_ctx(16'(501), SV48, 1'b0, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    a2 = path_addr(c, va, 2);
    a1 = path_addr(c, va, 1);
    hold_addr[longint'(a1)] = 1;
    start_walk(c, va, 2'd0, -1, w);
    repeat (20) @(negedge clk);
    count = lb_count[longint'(a2)>>6];
    mem_wr(a2, make_pte(new_page(), F_V));
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    snoop(a2[55:6]);
    repeat (3) @(negedge clk);
    hold_addr.delete(longint'(a1));
    wait_idle(2000, "snoop of a consumed line");
    check(lb_count[longint'(a2)>>6] == count + 1, "snoop restarts at the level of the line");

    // Snoop of an unrelated line changes nothing
    c  = new_ctx(16'(502), SV48, 1'b0, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    a2 = path_addr(c, va, 2);
    a1 = path_addr(c, va, 1);
    hold_addr[longint'(a1)] = 1;
    start_walk(c, va, 2'd0, -1, w);
    repeat (20) @(negedge clk);
    count = lb_count[longint'(a2)>>6];
    snoop(a2[55:6] ^ 50'h1);
    repeat (3) @(negedge clk);
    hold_addr.delete(longint'(a1));
    wait_idle(2000, "snoop of another line");
    check(lb_count[longint'(a2)>>6] == count, "no restart on an unrelated snoop");

    // Snoop of the context line answers REDO
    c  = new_ctx(16'(503), SV39, 1'b0, 1'b0);
    va = canon(SV39, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    a1 = path_addr(c, va, 0);
    hold_addr[longint'(a1)] = 1;
    start_walk(c, va, 2'd0, -1, w);
    repeat (20) @(negedge clk);
    w_expect_redo[w] = 1;
    snoop(50'((CTX_BASE >> 6) + 56'(c.ctxid)));
    repeat (3) @(negedge clk);
    hold_addr.delete(longint'(a1));
    wait_idle(2000, "snoop of the context line");
    check(w_last_kind[w] == 1'b1, "context-line snoop answers REDO");
  endtask

  // While dispatch is starved of walk contexts, a restart of any kind ends the walk with REDO
  task automatic test_starve();
    ctx_t c;
    logic [63:0] va;
    logic [55:0] a2;
    logic [55:0] a1;
    logic [55:0] leaf;
    int w;
    int count;
    int amos_before;
    $display("[%0t] test: restarts while dispatch is starved", $time);
    lb_hit_pct  = 100;
    lb_wait_pct = 0;
    pb_we_starve = 1'b1;

    // A walk with no restart still completes
    c  = new_ctx(16'(530), SV48, 1'b0, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    start_walk(c, va, 2'd0, -1, w);
    wait_idle(2000, "walk without a restart while starved");
    check(w_last_kind[w] == 1'b0, "walk without a restart while starved answers DONE");

    // Snoop replay of a consumed pointer line
    c  = new_ctx(16'(531), SV48, 1'b0, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    a2 = path_addr(c, va, 2);
    a1 = path_addr(c, va, 1);
    hold_addr[longint'(a1)] = 1;
    start_walk(c, va, 2'd0, -1, w);
    w_expect_redo[w] = 1;
    repeat (20) @(negedge clk);
    count = lb_count[longint'(a2)>>6];
    mem_wr(a2, make_pte(new_page(), F_V));
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    snoop(a2[55:6]);
    repeat (3) @(negedge clk);
    hold_addr.delete(longint'(a1));
    wait_idle(2000, "snoop replay while starved");
    check(w_last_kind[w] == 1'b1, "snoop replay while starved answers REDO");
    check(lb_count[longint'(a2)>>6] == count, "no read of the snooped line before the REDO");

    // Replay through an invalidated walk-cache entry
    c  = new_ctx(16'(532), SV48, 1'b0, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    a1 = path_addr(c, va, 0);
    hold_addr[longint'(a1)] = 1;
    start_walk(c, va, 2'd0, 1, w);
    w_expect_redo[w] = 1;
    repeat (20) @(negedge clk);
    wc_we_replay[w] = 1'b1;
    @(negedge clk);
    wc_we_replay = '0;
    hold_addr.delete(longint'(a1));
    wait_idle(2000, "walk-cache replay while starved");
    check(w_last_kind[w] == 1'b1, "walk-cache replay while starved answers REDO");

    // AtomicCompare compare failure
    c = new_ctx(16'(533), SV48, 1'b1, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    leaf = map(c, va, 1, leaf_pte(1, F_V | F_R | F_W));
    amo_mutate[longint'(leaf)] = leaf_pte(1, F_V | F_R | F_W);
    amos_before = w_amos.sum();
    start_walk(c, va, 2'd1, -1, w);
    w_expect_redo[w] = 1;
    wait_idle(2000, "compare failure while starved");
    check(w_last_kind[w] == 1'b1, "compare failure while starved answers REDO");
    check(w_amos.sum() - amos_before == 1, "no second AtomicCompare after the REDO");

    // A walk that waits on a fill that snoops keep poisoning leaves the wait
    c  = new_ctx(16'(535), SV48, 1'b0, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    a1 = path_addr(c, va, 1);
    poison_addr[longint'(a1)] = 1;
    count = leaves;
    start_walk(c, va, 2'd0, -1, w);
    w_expect_redo[w] = 1;
    wait_idle(2000, "poisoned fill while starved");
    check(w_last_kind[w] == 1'b1, "poisoned fill while starved answers REDO");
    check(leaves == count + 1, "the walk leaves the poisoned fill's wait once");
    poison_addr.delete(longint'(a1));

    // The walk engine holds the starved state for 512 cycles after dispatch stops reporting it
    pb_we_starve = 1'b0;
    c  = new_ctx(16'(537), SV48, 1'b0, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    a1 = path_addr(c, va, 1);
    poison_addr[longint'(a1)] = 1;
    start_walk(c, va, 2'd0, -1, w);
    w_expect_redo[w] = 1;
    wait_idle(2000, "poisoned fill in the starved hold");
    check(w_last_kind[w] == 1'b1, "poisoned fill in the starved hold answers REDO");
    poison_addr.delete(longint'(a1));
    repeat (520) @(negedge clk);

    // The same snoop with dispatch not starved replays from its level
    c  = new_ctx(16'(534), SV48, 1'b0, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    a2 = path_addr(c, va, 2);
    a1 = path_addr(c, va, 1);
    hold_addr[longint'(a1)] = 1;
    start_walk(c, va, 2'd0, -1, w);
    repeat (20) @(negedge clk);
    count = lb_count[longint'(a2)>>6];
    mem_wr(a2, make_pte(new_page(), F_V));
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    snoop(a2[55:6]);
    repeat (3) @(negedge clk);
    hold_addr.delete(longint'(a1));
    wait_idle(2000, "snoop replay not starved");
    check(w_last_kind[w] == 1'b0, "snoop replay not starved answers DONE");
    check(lb_count[longint'(a2)>>6] == count + 1, "snoop replay not starved reads its line again");

    // The same poisoned fill with dispatch not starved keeps the walk waiting for its data
    c  = new_ctx(16'(536), SV48, 1'b0, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    a1 = path_addr(c, va, 1);
    poison_addr[longint'(a1)] = 1;
    count = leaves;
    start_walk(c, va, 2'd0, -1, w);
    repeat (100) @(negedge clk);
    check(lb_we_wait_poison[w], "a walk on a poisoned fill not starved stays in its wait");
    poison_addr.delete(longint'(a1));
    wait_idle(2000, "poisoned fill not starved");
    check(w_last_kind[w] == 1'b0, "poisoned fill not starved answers DONE");
    check(leaves == count, "no walk leaves a wait while dispatch is not starved");
  endtask

  // Restart counts and the pins kept across a replay
  task automatic test_replay_points();
    ctx_t c;
    logic [63:0] va;
    logic [63:0] pte;
    logic [63:0] gpa;
    logic [55:0] a2;
    logic [55:0] a1;
    logic [55:0] a0;
    int w;
    int replays;
    int count;
    $display("[%0t] test: restart counts and pins across a replay", $time);
    lb_hit_pct  = 100;
    lb_wait_pct = 0;

    // Two snoops in consecutive cycles leave the walk at the earlier point. The walk waits in the
    // retry state, so the first restart applies before the match of the second arrives, and that
    // match, made against the old level-1 line, must be dropped.
    for (int k = 0; k < 4; k++) begin
      c  = new_ctx(16'(510 + k), SV48, 1'b0, 1'b0);
      va = canon(SV48, {$urandom(), $urandom()});
      void'(map(c, va, 0, leaf_pte(0, F_RWX)));
      a2 = path_addr(c, va, 2);
      a1 = path_addr(c, va, 1);
      a0 = path_addr(c, va, 0);
      retry_addr[longint'(a0)] = 1;
      start_walk(c, va, 2'd0, -1, w);
      for (int t = 0; t < 400 && dut.wk_state_flat[w*4+:4] != 4'd6; t++) @(negedge clk);
      check(dut.wk_state_flat[w*4+:4] == 4'd6, "walk waits in the retry state");
      repeat (k) @(negedge clk);
      count = lb_count[longint'(a1)>>6];
      mem_wr(a2, make_pte(new_page(), F_V));
      void'(map(c, va, 0, leaf_pte(0, F_RWX)));
      snoop_pair(a2[55:6], a1[55:6]);
      retry_addr.delete(longint'(a0));
      wait_idle(2000, "snoops of two levels in consecutive cycles");
      check(lb_count[longint'(a1)>>6] == count, $sformatf(
            "no read of the old level-1 line after two snoops %0d cycles into the retry wait", k));
    end

    // A replay from the final sub-walk keeps the pins and releases nothing before the result
    c  = new_nested_ctx(16'(520), SV39, 2'd3, 1'b1);
    va = canon(SV39, {$urandom(), $urandom()});
    a0 = nmap(c, va, 0, leaf_pte(0, F_RWX | F_U));
    pte = mem_rd(a0);
    gpa = {8'h00, pte[53:10], 12'h000};
    void'(s2_map(c, gpa, 0, make_pte(44'h32_0000, F_RWX | F_U)));
    a1 = s2_path_addr(c, gpa, 1);
    a0 = s2_path_addr(c, gpa, 0);
    hold_addr[longint'(a0)] = 1;
    start_walk(c, va, 2'd0, -1, w);
    for (int t = 0; t < 2000 && !lb_count.exists(longint'(a0)>>6); t++) @(negedge clk);
    check(lb_count.exists(longint'(a0)>>6), "walk reaches the last level of its final sub-walk");
    replays = w_replays[w];
    count = lb_count[longint'(a1)>>6];
    snoop(a1[55:6]);
    repeat (3) @(negedge clk);
    hold_addr.delete(longint'(a0));
    wait_idle(3000, "snoop of the final sub-walk");
    check(lb_count[longint'(a1)>>6] == count + 1, "replay from the final sub-walk reads its line again");
    check(w_replays[w] == replays, "replay from the final sub-walk releases no walk-cache pins");
  endtask

  // Snoop recently read lines and replay walks while random walks run
  task automatic disturb();
    while (disturb_en) begin
      repeat ($urandom_range(40, 10)) @(negedge clk);
      if (!disturb_en) break;
      if ($urandom_range(1) && recent_lines.size() > 0) begin
        snoop_hold = 1'b1;
        repeat (2) @(negedge clk);
        sn_we_inv_valid = 1'b1;
        sn_we_inv_line  = recent_lines[$urandom_range(recent_lines.size()-1)];
      end else begin
        wc_we_replay[$urandom_range(WALK_N-1)] = 1'b1;
      end
      disturbs++;
      @(negedge clk);
      sn_we_inv_valid = 1'b0;
      snoop_hold = 1'b0;
      wc_we_replay = '0;
    end
  endtask

  // Random walks, every walk context in flight, with joins, retries and dropped fills
  task automatic test_random(input int count);
    ctx_t ctxs[8];
    logic [63:0] vas[8][$];
    int peak = 0;
    $display("[%0t] test: %0d random walks", $time, count);
    for (int i = 0; i < 8; i++) begin
      ctxs[i] = new_ctx(16'(600 + i), 3'(1 + i % 3), i[0], i[1]);
      for (int j = 0; j < 24; j++) begin
        int level = $urandom_range(top_level(ctxs[i].mode) - 1);
        logic [7:0] flags = F_V | F_R | 8'($urandom_range(
            1
        ) ? F_W : 0) | 8'($urandom_range(
            1
        ) ? F_X : 0) | (ctxs[i].umode ? F_U : 0) | 8'($urandom_range(
            1
        ) ? F_A : 0) | 8'($urandom_range(
            1
        ) ? F_D : 0);
        logic [63:0] va = canon(ctxs[i].mode, {$urandom(), $urandom()});
        if ($urandom_range(9) == 0) flags = flags ^ F_U;
        void'(map(ctxs[i], va, level, leaf_pte(level, flags)));
        vas[i].push_back(va);
      end
    end
    lb_hit_pct = 40;
    lb_wait_pct = 50;
    lb_wait_max = 120;
    wc_drop_pct = 10;
    join_en = 1;
    disturb_en = 1;
    fork
      disturb();
    join_none
    for (int n = 0; n < count; n++) begin
      int i = $urandom_range(7);
      int w;
      int busy = 0;
      start_walk(ctxs[i], vas[i][$urandom_range(23)], 2'($urandom_range(2)), $urandom_range(4) - 1,
                 w);
      for (int k = 0; k < WALK_N; k++) busy += w_active[k];
      if (busy > peak) peak = busy;
    end
    wait_idle(20000, "random walks");
    disturb_en = 0;
    repeat (30) @(negedge clk);
    join_en = 0;
    $display("[%0t] random walks: %0d snoops and replays, %0d replays seen, %0d fills dropped by a snoop",
             $time, disturbs, w_replays.sum(), snoop_fill_drops);
    wc_drop_pct = 0;
    check(peak == WALK_N, $sformatf("%0d walks in flight at once (peak %0d)", WALK_N, peak));
    check(joins_ok > 0, $sformatf("joins accepted (%0d)", joins_ok));
  endtask

  // Throughput with the walk cache hitting the leaf table and a fixed read latency
  task automatic test_throughput(input int count, input int latency);
    ctx_t c;
    logic [63:0] vas[$];
    longint t0;
    longint t1;
    int first;
    int w;
    $display("[%0t] test: throughput, %0d walks at %0d-cycle latency", $time, count, latency);
    c = new_ctx(16'(800), SV48, 1'b0, 1'b0);
    for (int i = 0; i < 64; i++) begin
      logic [63:0] va = canon(SV48, {$urandom(), $urandom()});
      void'(map(c, va, 0, leaf_pte(0, F_RWX)));
      vas.push_back(va);
    end
    lb_hit_pct = 0;
    lb_wait_pct = 100;
    lb_wait_max = 0;
    lb_wait_min = latency;
    first = total_results;
    t0 = cyc;
    for (int n = 0; n < count; n++) start_walk(c, vas[n%64], 2'd0, 0, w);
    wait_idle(20000, "throughput walks");
    t1 = cyc;
    lb_wait_min = 0;
    $display("[%0t] throughput: %0d walks in %0d cycles, %0.2f cycles a walk", $time,
             total_results - first, t1 - t0, real'(t1 - t0) / real'(total_results - first));
    // Every walk holds its context for the read latency, so the bound scales with the walk count
    check(real'(t1 - t0) / real'(total_results - first) <= 128.0 / WALK_N, $sformatf(
          "one walk per %0.1f cycles or better", 128.0 / WALK_N));
  endtask

  // Nested walks under every second-stage mode, with second-stage faults and the GPA width
  task automatic test_nested();
    ctx_t c;
    logic [63:0] va;
    logic [55:0] slot;
    logic [63:0] pte;
    int w;
    $display("[%0t] test: nested walks", $time);
    lb_hit_pct  = 50;
    lb_wait_pct = 50;
    lb_wait_max = 30;
    s2_lookups = 0;
    gt_fills = 0;
    for (int s2 = 1; s2 <= 3; s2++) begin
      for (int mode = 0; mode <= 3; mode++) begin
        for (int k = 0; k < 4; k++) begin
          c = new_nested_ctx(16'(500 + s2 * 16 + mode * 4 + k), 3'(mode), 2'(s2), 1'b1);
          if (mode == 0) begin
            va = {$urandom(), $urandom()} & ((64'd1 << ((s2 == 1) ? 41 : (s2 == 2) ? 50 : 56)) - 1);
            if (k == 3) va[62] = 1'b1;
            va[11:0] = 0;
            if (k < 3) void'(s2_map(c, va, k, make_pte(44'h20_0000 << (9 * k), F_RWX | F_U)));
          end else begin
            va = canon(3'(mode), {$urandom(), $urandom()});
            slot = nmap(c, va, k % 2, leaf_pte(k % 2, F_RWX | F_U));
            pte = mem_rd(slot);
            // Final page: mapped by a 4 KiB leaf, left unmapped, or beyond the GPA width
            if (k == 2 && s2 == 1) mem_wr(slot, pte | (64'h1 << 40));
            else if (k != 3) void'(s2_map(c, {8'h00, pte[53:10], 12'h000}, 0,
                                        make_pte(44'h30_0000 + 44'(k), F_RWX | F_U)));
            if (k == 3 && mode == 3) begin
              // Invalid second-stage leaf for the level-1 guest table page
              logic [63:0] gpa = {8'h00, mem_rd(pte_addr(c.root + GUEST_OFS, va, 4)) >> 10 << 12};
              void'(s2_map(c, gpa, 0, 64'd0));
            end
          end
          start_walk(c, va, 2'($urandom_range(2)), -1, w);
        end
      end
    end
    wait_idle(20000, "nested walks");
    $display("[%0t] nested walks: %0d translations, %0d page faults, %0d guest-page faults", $time,
             nested_by_fault[0], nested_by_fault[1], nested_by_fault[2]);
    check(nested_by_fault[0] > 0 && nested_by_fault[2] > 0, "nested walks translate and fault");

    // First-stage A update through a table page whose second-stage D is clear
    for (int k = 0; k < 3; k++) begin
      logic [55:0] s2slot;
      logic [43:0] gp;
      c = new_nested_ctx(16'(600 + k), SV48, 2'(k + 1), 1'b1);
      va = canon(SV48, {$urandom(), $urandom()});
      slot = nmap(c, va, 0, leaf_pte(0, (F_RWX | F_U) & ~(F_A | F_D)) & ~64'h0000_03C0_0000_0000);
      pte = mem_rd(slot);
      void'(s2_map(c, {8'h00, pte[53:10], 12'h000}, 0, make_pte(44'h31_0000 + 44'(k), F_RWX | F_U)));
      gp = 44'(slot >> 12) - GUEST_OFS;
      s2slot = s2_map(c, {8'h00, gp, 12'h000}, 0, make_pte(gp + GUEST_OFS, (F_RWX | F_U) & ~F_D));
      start_walk(c, va, 2'd0, -1, w);
      wait_idle(5000, "update through a table page with second-stage D clear");
      check(mem_rd(s2slot)[7] && mem_rd(slot)[6], $sformatf(
            "second-stage D (%h) set before the first-stage A (%h)", mem_rd(s2slot), mem_rd(slot)));
    end
    check(s2_lookups > 0 && gt_fills > 0, $sformatf("second-stage lookups (%0d) and guest-table fills (%0d)",
                                                    s2_lookups, gt_fills));
  endtask

  // INVAL by VMID and by VA against nested walks in flight
  task automatic test_nested_inval();
    ctx_t c[6];
    logic [63:0] va[6];
    int w;
    $display("[%0t] test: INVAL against nested walks", $time);
    lb_hit_pct  = 0;
    lb_wait_pct = 100;
    lb_wait_min = 40;
    lb_wait_max = 60;
    for (int i = 0; i < 6; i++) begin
      c[i] = new_nested_ctx(16'(650 + i), (i < 4) ? SV48 : 3'd0, (i == 5) ? 2'd1 : 2'd2, 1'b1);
      c[i].vmid = (i % 2) ? 14'h6 : 14'h5;
      va[i] = (i < 4) ? canon(SV48, {$urandom(), $urandom()}) : {24'd0, 28'($urandom()), 12'h000};
      if (i < 4) void'(nmap(c[i], va[i], 0, leaf_pte(0, F_RWX | F_U)));
      start_walk(c[i], va[i], 2'd0, -1, w);
    end
    repeat (20) @(negedge clk);
    cq_inv_valid = 1'b1;
    cq_inv_scope = 3'd2;
    cq_inv_vmid  = 14'h5;
    @(negedge clk);
    cq_inv_valid = 1'b0;
    // VA scope at 1 GiB for the bare first stage over Sv39x4 (VMID 6): a VA in another 1 GiB misses
    repeat (5) @(negedge clk);
    cq_inv_valid = 1'b1;
    cq_inv_scope = 3'd0;
    cq_inv_asid  = c[5].asid;
    cq_inv_vmid  = 14'h6;
    cq_inv_va    = va[5] ^ (64'h1 << 30);
    @(negedge clk);
    cq_inv_valid = 1'b0;
    cq_inv_vmid  = 14'h0;
    wait_idle(20000, "INVAL against nested walks");
    lb_wait_min = 0;
  endtask

  // Pool exhaustion replays the youngest walk
  task automatic test_pool();
    ctx_t c;
    logic [63:0] va;
    int w;
    int replays;
    $display("[%0t] test: pool exhaustion with %0d slots", $time, SLOTS);
    lb_hit_pct  = 0;
    lb_wait_pct = 100;
    lb_wait_max = 80;
    for (int round = 0; round < 4; round++) begin
      replays = w_replays.sum();
      for (int i = 0; i < 4; i++) begin
        c  = new_ctx(16'(700 + i), SV48, 1'b0, 1'b0);
        va = canon(SV48, {$urandom(), $urandom()});
        void'(map(c, va, 0, leaf_pte(0, F_RWX)));
        start_walk(c, va, 2'd0, -1, w);
        if (i == 0) pool_oldest = w;
      end
      wait_idle(20000, "pool exhaustion");
      check(w_replays.sum() > replays, $sformatf(
            "pool exhaustion replays a walk (%0d replays)", w_replays.sum() - replays));
      check(!pool_oldest_replayed, "the oldest walk is never replayed");
      pool_oldest_replayed = 0;
    end
  endtask

  // Snoops that keep replaying an older walk do not keep a younger one from finishing
  // The older walk keeps the pooled slots of its upper levels across each replay, so with the
  // younger walk's slots the pool is empty before either finishes.
  task automatic test_pool_rewrite();
    ctx_t c;
    logic [63:0] va;
    logic [55:0] line;
    int older;
    int younger;
    int older_results;
    int younger_results;
    int snoops;
    $display("[%0t] test: pool exhaustion while snoops replay the older walk", $time);
    pool_oldest = -1;
    lb_hit_pct  = 0;
    lb_wait_pct = 100;
    lb_wait_min = 30;
    lb_wait_max = 10;

    // Start the older walk and let it read its upper levels
    c  = new_ctx(16'(720), SV48, 1'b0, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    line = path_addr(c, va, 1);
    start_walk(c, va, 2'd0, -1, older);
    older_results = w_results[older];
    repeat (120) @(negedge clk);

    // Start the younger walk and snoop the older walk's level-1 line until the younger finishes
    c  = new_ctx(16'(721), SV48, 1'b0, 1'b0);
    va = canon(SV48, {$urandom(), $urandom()});
    void'(map(c, va, 0, leaf_pte(0, F_RWX)));
    start_walk(c, va, 2'd0, -1, younger);
    younger_results = w_results[younger];
    snoops = 0;
    while (w_results[younger] == younger_results && snoops < 200) begin
      snoop(line[55:6]);
      repeat (20) @(negedge clk);
      snoops++;
    end
    $display("[%0t] pool rewrite: younger walk %s after %0d snoops of the older walk's line", $time,
             w_results[younger] != younger_results ? "finished" : "still walking", snoops);
    check(w_results[younger] != younger_results,
          "a walk finishes while snoops keep replaying an older walk that holds pooled slots");
    check(w_results[older] == older_results, "the snooped older walk has not finished");

    // Stop the snoops and let the older walk finish
    wait_idle(4000, "the older walk once its snoops stop");
    lb_wait_min = 0;
  endtask

  // Issue picks while the check stage and starts keep their ports busy
  // The watched walk asks for no rewritten line, so the bounds of the specification hold for it.
  localparam int PICK_HOLD_LAST = 7;
  localparam int PICK_STEP_WAIT_LAST = (PICK_HOLD_LAST + 1) * (2 * WALK_N + 1) - 1;
  localparam int PICK_LK_WAIT_LAST = (PICK_HOLD_LAST + 1) * WALK_N - 1;

  int pick_watch = -1;
  int pick_step_wait;
  int pick_step_hold;
  int pick_lk_wait;
  int pick_lk_hold;
  int pick_step_wait_max;
  int pick_step_hold_max;
  int pick_lk_wait_max;
  int pick_lk_hold_max;
  int pick_step_served;
  int pick_lk_served;
  int pick_cycles;
  int pick_spec_cycles;
  int pick_start_lk_cycles;
  bit pick_snoop_en;
  logic [49:0] pick_busy_lines[$];

  // Measure the watched walk's waits, the request's only while a record slot is free
  always @(posedge clk) begin
    if (rst_n && pick_watch >= 0) begin
      automatic int q = pick_watch;
      pick_cycles++;
      if (dut.chk_spec) pick_spec_cycles++;
      if (dut.start_lookup) pick_start_lk_cycles++;
      if (dut.step_req[q] && !(dut.step_fire && dut.step_grant[q])) begin
        if (dut.rec_alloc_ready) begin
          pick_step_wait++;
          if (dut.step_grant[q]) pick_step_hold++;
        end
      end else begin
        if (dut.step_req[q]) pick_step_served++;
        pick_step_wait = 0;
        pick_step_hold = 0;
      end
      if (!dut.step_grant[q]) pick_step_hold = 0;
      if (dut.lk_req[q] && !(dut.lk_fire && dut.lk_grant[q])) begin
        pick_lk_wait++;
        if (dut.lk_grant[q]) pick_lk_hold++;
      end else begin
        if (dut.lk_req[q]) pick_lk_served++;
        pick_lk_wait = 0;
        pick_lk_hold = 0;
      end
      if (!dut.lk_grant[q]) pick_lk_hold = 0;
      if (pick_step_wait > pick_step_wait_max) pick_step_wait_max = pick_step_wait;
      if (pick_step_hold > pick_step_hold_max) pick_step_hold_max = pick_step_hold;
      if (pick_lk_wait > pick_lk_wait_max) pick_lk_wait_max = pick_lk_wait;
      if (pick_lk_hold > pick_lk_hold_max) pick_lk_hold_max = pick_lk_hold;
    end
  end

  // Drive a start on a free walk context in this cycle, or return -1 when none is free
  function automatic int pick_start(input ctx_t c, input logic [63:0] va, input int hit_level);
    int walk = -1;
    for (int w = 0; w < WALK_N; w++) begin
      if (walk < 0 && we_pb_free[w] && !w_active[w]) walk = w;
    end
    if (walk < 0) return -1;
    w_ctx[walk] = c;
    w_va[walk] = va;
    w_acc[walk] = 3'b001;
    w_active[walk] = 1;
    w_expect_redo[walk] = 0;
    w_hit_level[walk] = hit_level;
    start_order.push_back(walk);
    pb_we_start_valid = 1'b1;
    pb_we_start_walk = walk_t'(walk);
    pb_we_start_alone = 1'b0;
    pb_we_start_ctxid = c.ctxid;
    pb_we_start_va = va;
    pb_we_start_acc = 2'd0;
    pb_we_start_ctx = bundle(c);
    pb_we_start_ctx_line = 50'((CTX_BASE >> 6) + 56'(c.ctxid));
    return walk;
  endfunction

  // Nested Sv39 over Sv39x4 walk of 15 reads, every one of them but the first sent by the check
  task automatic pick_nested_walk(input logic [15:0] ctxid, output ctx_t c, output logic [63:0] va,
                                  output logic [55:0] leaf_slot);
    logic [63:0] pte;
    c = new_nested_ctx(ctxid, SV39, 2'd1, 1'b1);
    va = canon(SV39, {$urandom(), $urandom()});
    leaf_slot = nmap(c, va, 0, leaf_pte(0, F_RWX | F_U));
    pte = mem_rd(leaf_slot);
    void'(s2_map(c, {8'h00, pte[53:10], 12'h000}, 0, make_pte(44'h32_0000 + 44'(ctxid), F_RWX | F_U)));
  endtask

  // Snoop the lines of the busy walks now and then, so that they replay
  task automatic pick_snoops();
    while (pick_snoop_en) begin
      repeat ($urandom_range(60, 30)) @(negedge clk);
      if (!pick_snoop_en) break;
      snoop(pick_busy_lines[$urandom_range(pick_busy_lines.size() - 1)]);
    end
  endtask

  function automatic void pick_clear();
    pick_step_wait = 0;
    pick_step_hold = 0;
    pick_lk_wait = 0;
    pick_lk_hold = 0;
    pick_step_wait_max = 0;
    pick_step_hold_max = 0;
    pick_lk_wait_max = 0;
    pick_lk_hold_max = 0;
    pick_step_served = 0;
    pick_lk_served = 0;
    pick_cycles = 0;
    pick_spec_cycles = 0;
    pick_start_lk_cycles = 0;
  endfunction

  task automatic test_pick_bound(input int trials);
    ctx_t busy_ctx[WALK_N];
    logic [63:0] busy_va[WALK_N];
    ctx_t quiet_ctx;
    logic [63:0] quiet_va;
    ctx_t short_ctx;
    logic [63:0] short_va[16];
    logic [55:0] slot;
    int busy_n = WALK_N - 1;
    int next_busy = 0;
    int quiet = -1;
    int quiet_runs = 0;
    int limit;
    int w;

    // Keep the check stage busy with nested walks that every line-buffer request hits, and
    // replay them now and then. Their reads after the first leave from the check stage, so the
    // request pick of the quiet single-stage walk is held unless the check stage gives way.
    $display("[%0t] test: issue picks while the check stage sends a read every cycle", $time);
    lb_hit_pct  = 100;
    lb_wait_pct = 0;
    for (int i = 0; i < busy_n; i++) begin
      pick_nested_walk(16'(900 + i), busy_ctx[i], busy_va[i], slot);
      pick_busy_lines.push_back(slot[55:6]);
    end
    quiet_ctx = new_ctx(16'(940), SV39, 1'b0, 1'b0);
    quiet_va  = canon(SV39, {$urandom(), $urandom()});
    void'(map(quiet_ctx, quiet_va, 0, leaf_pte(0, F_RWX)));
    pick_clear();
    pick_snoop_en = 1;
    fork
      pick_snoops();
    join_none
    limit = 40000;
    while (quiet_runs < trials && limit > 0) begin
      @(negedge clk);
      limit--;
      pb_we_start_valid = 1'b0;
      if (quiet >= 0 && !w_active[quiet]) begin
        quiet = -1;
        quiet_runs++;
      end
      if (quiet < 0 && pick_cycles > 100) begin
        quiet = pick_start(quiet_ctx, quiet_va, -1);
        if (quiet >= 0) pick_watch = quiet;
      end else begin
        automatic int in_flight = 0;
        for (int k = 0; k < WALK_N; k++) in_flight += w_active[k];
        if (in_flight < busy_n + (quiet < 0 ? 0 : 1)) begin
          if (pick_start(busy_ctx[next_busy], busy_va[next_busy], -1) >= 0) begin
            next_busy = (next_busy + 1) % busy_n;
          end
        end
      end
      if (pick_watch < 0) pick_cycles++;
    end
    @(negedge clk);
    pb_we_start_valid = 1'b0;
    pick_snoop_en = 0;
    $display("[%0t] issue picks: %0d quiet walks, early read in %0d of %0d cycles, %0d requests and %0d lookups served",
             $time, quiet_runs, pick_spec_cycles, pick_cycles, pick_step_served, pick_lk_served);
    $display("[%0t] issue picks: quiet request waited up to %0d cycles, held up to %0d; lookup waited up to %0d, held up to %0d",
             $time, pick_step_wait_max, pick_step_hold_max, pick_lk_wait_max, pick_lk_hold_max);
    check(quiet_runs == trials, $sformatf("%0d quiet walks finish while the check stage is busy", trials));
    check(pick_spec_cycles * 4 >= pick_cycles * 3, "the check stage sends an early read in most cycles");
    check(pick_step_hold_max <= PICK_HOLD_LAST, $sformatf(
          "a held request pick waits at most %0d cycles (%0d)", PICK_HOLD_LAST, pick_step_hold_max));
    check(pick_step_wait_max <= PICK_STEP_WAIT_LAST, $sformatf(
          "a request leaves within %0d cycles (%0d)", PICK_STEP_WAIT_LAST + 1, pick_step_wait_max));
    check(pick_lk_hold_max <= PICK_HOLD_LAST, $sformatf(
          "a held lookup pick waits at most %0d cycles (%0d)", PICK_HOLD_LAST, pick_lk_hold_max));
    pick_watch = -1;
    wait_idle(20000, "busy nested walks");

    // Start a walk in every cycle that a context is free, each hitting its leaf table in the walk
    // cache, so that starts take the lookup port while the quiet nested walk asks for its
    // second-stage lookup through the lookup pick
    $display("[%0t] test: issue picks while a start takes the lookup port every cycle", $time);
    short_ctx = new_ctx(16'(941), SV39, 1'b0, 1'b0);
    for (int i = 0; i < 16; i++) begin
      short_va[i] = canon(SV39, {$urandom(), $urandom()});
      void'(map(short_ctx, short_va[i], 0, leaf_pte(0, F_RWX)));
    end
    pick_clear();
    quiet = -1;
    quiet_runs = 0;
    limit = 40000;
    while (quiet_runs < trials && limit > 0) begin
      @(negedge clk);
      limit--;
      pb_we_start_valid = 1'b0;
      if (quiet >= 0 && !w_active[quiet]) begin
        quiet = -1;
        quiet_runs++;
      end
      if (quiet < 0) begin
        quiet = pick_start(busy_ctx[0], busy_va[0], -1);
        if (quiet >= 0) pick_watch = quiet;
      end else begin
        void'(pick_start(short_ctx, short_va[$urandom_range(15)], 0));
      end
    end
    @(negedge clk);
    pb_we_start_valid = 1'b0;
    $display("[%0t] issue picks: %0d quiet walks, a start lookup in %0d of %0d cycles, %0d lookups served",
             $time, quiet_runs, pick_start_lk_cycles, pick_cycles, pick_lk_served);
    $display("[%0t] issue picks: quiet lookup waited up to %0d cycles, held up to %0d", $time,
             pick_lk_wait_max, pick_lk_hold_max);
    check(quiet_runs == trials, $sformatf("%0d quiet walks finish while starts take the lookup port",
                                          trials));
    check(pick_start_lk_cycles * 2 > pick_cycles, "a start takes the lookup port in most cycles");
    check(pick_lk_hold_max <= PICK_HOLD_LAST, $sformatf(
          "a held lookup pick waits at most %0d cycles (%0d)", PICK_HOLD_LAST, pick_lk_hold_max));
    check(pick_lk_wait_max <= PICK_LK_WAIT_LAST, $sformatf(
          "a lookup leaves within %0d cycles (%0d)", PICK_LK_WAIT_LAST + 1, pick_lk_wait_max));
    pick_watch = -1;
    wait_idle(20000, "short walks");
    lb_hit_pct = 100;
  endtask

  initial begin
    int seed;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed * 7 + SEED));
    passed = 0;
    failed = 0;
    finished = 0;
    next_page = 64'h10000 + 64'(SEED) * 64'h100000;
    lb_hit_pct = 100;
    lb_wait_pct = 0;
    lb_wait_max = 20;
    lb_wait_min = 0;
    wc_drop_pct = 0;
    amo_ready_pct = 70;
    join_en = 0;
    disturb_en = 0;
    disturbs = 0;
    force_join_walk = -1;
    force_join_acc = 0;
    joins_ok = 0;
    total_results = 0;
    pool_oldest = -1;
    pool_oldest_replayed = 0;
    pb_we_start_valid = 0;
    pb_we_start_alone = 0;
    pb_we_start_walk = 0;
    pb_we_start_ctxid = 0;
    pb_we_start_va = 0;
    pb_we_start_acc = 0;
    pb_we_start_ctx = 0;
    pb_we_start_ctx_line = 0;
    cq_inv_valid = 0;
    cq_inv_scope = 0;
    cq_inv_ctxid = 0;
    cq_inv_asid = 0;
    cq_inv_vmid = 0;
    cq_inv_va = 0;
    sn_we_inv_valid = 0;
    sn_we_inv_line = 0;
    wc_we_replay = 0;
    pb_we_starve = 0;
    for (int w = 0; w < WALK_N; w++) begin
      w_active[w] = 0;
      w_replays[w] = 0;
      w_reads[w] = 0;
      w_results[w] = 0;
      w_amos[w] = 0;
      w_lookups[w] = 0;
      w_pins[w] = 0;
      w_fills_out[w] = 0;
      w_hit_level[w] = -1;
      w_ctx[w] = new_ctx(16'd0, SV39, 1'b0, 1'b0);
      w_va[w] = 0;
      w_acc[w] = 0;
    end
    @(posedge rst_n);
    repeat (3) @(negedge clk);
    if (PICK_TEST) begin
      test_pick_bound(24);
    end else if (POOL_TEST) begin
      test_pool();
      test_pool_rewrite();
    end else begin
      test_sizes();
      test_faults();
      test_ad();
      test_inval();
      test_inval_timing();
      test_replay_snoop();
      test_amo_rules();
      test_amo_close();
      test_close_check();
      test_close_fill();
      test_close_reread();
      test_close_nested();
      test_close_snoop();
      test_close_open();
      test_amo_apply();
      test_replay_points();
      test_random(600);
      test_nested();
      test_nested_inval();
      test_throughput(400, 100);
      test_starve();
    end
    repeat (10) @(negedge clk);
    check(we_pb_free == '1, "every walk context free at the end");
    finished = 1;
  end

endmodule

module tb_walk_engine;

  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   main_passed;
  int   main_failed;
  logic main_done;
  int   pool_passed;
  int   pool_failed;
  logic pool_done;
  int   pick_passed;
  int   pick_failed;
  logic pick_done;

  always #5 clk = ~clk;

  walk_env #(
      .SLOTS(ALB_REC_N),
      .SLOT_W(ALB_REC_W),
      .POOL_TEST(1'b0),
      .SEED(1)
  ) u_main (
      .clk(clk),
      .rst_n(rst_n),
      .passed(main_passed),
      .failed(main_failed),
      .finished(main_done)
  );

  walk_env #(
      .SLOTS(ALB_WALK_N + 6),
      .SLOT_W(5),
      .POOL_TEST(1'b1),
      .SEED(2)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .passed(pool_passed),
      .failed(pool_failed),
      .finished(pool_done)
  );

  walk_env #(
      .SLOTS(ALB_REC_N),
      .SLOT_W(ALB_REC_W),
      .PICK_TEST(1'b1),
      .SEED(3)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .passed(pick_passed),
      .failed(pick_failed),
      .finished(pick_done)
  );


  initial begin
    static int limit = 400000;
    static int timeouts = 0;
    static int top_failed = 0;
    $display("walk_engine: %0d walks, %0d record slots", ALB_WALK_N, ALB_REC_N);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    while (!(main_done && pool_done && pick_done) && limit > 0) begin
      @(negedge clk);
      limit--;
    end
    if (limit == 0) begin
      $display("walk_engine: time-out, main %0d pool %0d picks %0d", main_done, pool_done, pick_done);
      timeouts++;
    end
    // Count the failed assertions of the bound checkers
    // The environments drive their own counts through their ports, so this block keeps its own.
    top_failed += alb_chk_pkg::failures();
    $display("walk_engine: %0d recoverable and %0d unrecoverable single-stage faults checked",
             u_main.recov_by_kind[1], u_main.recov_by_kind[0]);
    if (u_main.recov_by_kind[1] == 0 || u_main.recov_by_kind[0] == 0) begin
      $display("walk_engine: both kinds of fault must be seen");
      top_failed++;
    end
    $display("walk_engine: %0d checks passed, %0d failed", main_passed + pool_passed + pick_passed,
             main_failed + pool_failed + pick_failed + timeouts + top_failed);
    if (main_failed + pool_failed + pick_failed + timeouts + top_failed != 0) begin
      $fatal(1, "walk_engine: failures");
    end
    $finish;
  end

endmodule
