// Walk state and result registers

module alb_walk_state (
    clk,
    rst_n,
    start_valid,
    start_va,
    start_mode,
    start_root,
    start_s2mode,
    start_s2root,
    start_umode,
    start_lk,
    start_canon,
    lk_grant,
    lk_hit,
    lk_level,
    lk_ppn,
    lk_gt,
    step_grant,
    step_addr,
    rsp_status,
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
    chk_rewalk,
    chk_resume,
    chk_gpa,
    chk_issue_addr,
    chk_rec_level,
    chk_rec_addr,
    hash_gpa,
    hash_restore_addr,
    amo_grant,
    amo_ok,
    amo_err,
    out_grant,
    wk_mode,
    wk_va,
    wk_root,
    wk_s2mode,
    wk_s2root,
    wk_noncanon,
    wk_hashed,
    nested,
    wk_rewalk,
    wk_s1_addr,
    wk_s1_upd,
    wk_s1_gppn,
    wk_leaf_level,
    wk_leaf_addr,
    wk_redir,
    wk_rsp,
    ev_lookup,
    ev_hit,
    ev_beat,
    ev_line,
    ev_amo_done,
    redirect,
    apply,
    wk_rs_point,
    wk_rs_table,
    rs_bucket,
    rs_read,
    rs_level,
    rs_gpa,
    wk_state,
    wk_level,
    wk_table,
    wk_addr,
    wk_s2,
    wk_final,
    wk_gpa,
    wk_s1_level,
    wk_s1_perm,
    wk_s1_size,
    wk_s1_bare,
    wk_upd_perm,
    top,
    s2top,
    lk_start_level,
    lk_table_gpa,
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
    wk_res_addr
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_walk_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam VPN_PART_W = 9;

  // Bare first-stage leaf bits, U taken from the context
  localparam [ALB_PERM_W-1:0] BARE_PERM = 8'b1100_1111;

  input wire clk;
  input wire rst_n;

  // Start
  input wire start_valid;
  input wire [ALB_VA_W-1:0] start_va;
  input wire [ALB_S1MODE_W-1:0] start_mode;
  input wire [ALB_PPN_W-1:0] start_root;
  input wire [ALB_S2MODE_W-1:0] start_s2mode;
  input wire [ALB_PPN_W-1:0] start_s2root;
  input wire start_umode;
  input wire start_lk;
  input wire start_canon;

  // Walk-cache lookup and line buffer
  input wire lk_grant;
  input wire lk_hit;
  input wire [ALB_LEVEL_W-1:0] lk_level;
  input wire [ALB_PPN_W-1:0] lk_ppn;
  input wire lk_gt;
  input wire step_grant;
  input wire [ALB_PA_W-1:0] step_addr;
  input wire [ALB_LB_ST_W-1:0] rsp_status;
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
  input wire [ALB_PA_W-1:0] chk_next_addr;
  input wire [ALB_PPN_W-1:0] chk_table;
  input wire chk_sub;
  input wire chk_rewalk;
  input wire chk_resume;
  input wire [ALB_VA_W-1:0] chk_gpa;
  input wire [ALB_PA_W-1:0] chk_issue_addr;
  input wire [ALB_LEVEL_W-1:0] chk_rec_level;
  input wire [ALB_PA_W-1:0] chk_rec_addr;

  // Hashed bucket, AtomicCompare and result stages
  input wire [ALB_PA_W-1:0] hash_gpa;
  input wire [ALB_PA_W-1:0] hash_restore_addr;
  input wire amo_grant;
  input wire amo_ok;
  input wire amo_err;
  input wire out_grant;

  // Walk request and events
  input wire [ALB_S1MODE_W-1:0] wk_mode;
  input wire [ALB_VA_W-1:0] wk_va;
  input wire [ALB_PPN_W-1:0] wk_root;
  input wire [ALB_S2MODE_W-1:0] wk_s2mode;
  input wire [ALB_PPN_W-1:0] wk_s2root;
  input wire wk_noncanon;
  input wire wk_hashed;
  input wire nested;
  input wire wk_rewalk;
  input wire [ALB_PA_W-1:0] wk_s1_addr;
  input wire [ALB_PERM_W-1:0] wk_s1_upd;
  input wire [ALB_PPN_W-1:0] wk_s1_gppn;
  input wire [ALB_LEVEL_W-1:0] wk_leaf_level;
  input wire [ALB_PA_W-1:0] wk_leaf_addr;
  input wire wk_redir;
  input wire wk_rsp;
  input wire ev_lookup;
  input wire ev_hit;
  input wire ev_beat;
  input wire ev_line;
  input wire ev_amo_done;
  input wire redirect;

  // Pending restart
  input wire apply;
  input wire [ALB_RP_W-1:0] wk_rs_point;
  input wire [ALB_PPN_W-1:0] wk_rs_table;
  input wire rs_bucket;
  input wire rs_read;
  input wire [ALB_LEVEL_W-1:0] rs_level;
  input wire [ALB_PA_W-1:0] rs_gpa;

  // Walk progress
  output reg [ST_W-1:0] wk_state;
  output reg [ALB_LEVEL_W-1:0] wk_level;
  output reg [ALB_PPN_W-1:0] wk_table;
  output reg [ALB_PA_W-1:0] wk_addr;
  output reg wk_s2;
  output reg wk_final;
  output reg [ALB_VA_W-1:0] wk_gpa;
  output reg [ALB_LEVEL_W-1:0] wk_s1_level;
  output reg [ALB_PERM_W-1:0] wk_s1_perm;
  output reg [ALB_SIZE_W-1:0] wk_s1_size;
  output wire wk_s1_bare;
  output reg [ALB_PERM_W-1:0] wk_upd_perm;
  output wire [ALB_LEVEL_W-1:0] top;
  output wire [ALB_LEVEL_W-1:0] s2top;
  output wire [ALB_LEVEL_W-1:0] lk_start_level;
  output wire [ALB_PA_W-1:0] lk_table_gpa;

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

  wire [ALB_LEVEL_W-1:0] start_top;
  wire [ALB_PPN_W-1:0] lk_start_table;
  wire [ALB_VA_W-1:0] lk_start_gpa;
  wire [ALB_VA_W-1:0] amo_gpa;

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

  // Top table levels
  assign top = s1_top_of(wk_mode);
  assign s2top = s2_top_of(wk_s2mode);
  assign start_top = s1_top_of(start_mode);
  assign wk_s1_bare = (wk_mode == ALB_S1_BARE);

  // Start table and GPA of a sub-walk after the first-stage lookup
  assign lk_start_level = lk_hit ? lk_level : top;
  assign lk_start_table = lk_hit ? lk_ppn : wk_root;
  // A hashed walk translates its first bucket
  assign lk_start_gpa = wk_hashed ? {{(ALB_VA_W - ALB_PA_W) {1'b0}}, hash_gpa} :
                                    {{(ALB_VA_W - ALB_PA_W) {1'b0}}, lk_start_table,
                                     vpn_at(wk_va, lk_start_level), 3'b000};
  assign lk_table_gpa = lk_start_gpa[ALB_PA_W-1:0];
  assign amo_gpa = {{(ALB_VA_W - ALB_PA_W) {1'b0}}, wk_res_ppn, {ALB_PAGE_SHIFT{1'b0}}};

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
      // Drop the final second-stage leaf, which a later fault must not carry
      wk_res_perm2 <= {ALB_PERM_W{1'b1}};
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
          wk_gpa <= {{(ALB_VA_W - ALB_PA_W) {1'b0}}, rs_gpa};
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
          wk_gpa <= {{(ALB_VA_W - ALB_PA_W) {1'b0}}, rs_gpa};
        end
      end
    end else if (chk_grant) begin
      // Take the outcome of the check stage
      wk_res_fault <= chk_fault;
      wk_res_level <= chk_rec_level;
      wk_res_addr  <= chk_rec_addr;
      if (chk_direct) begin
        wk_state <= ST_FREE;
      end else if (chk_rewalk) begin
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
      end else if (chk_resume && wk_rewalk) begin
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
        wk_res_level <= wk_leaf_level;
        wk_res_addr <= wk_leaf_addr;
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
          // The second-stage D update of a guest table page serves the saved first-stage leaf
          wk_res_perm <= wk_rewalk ? wk_s1_perm : {ALB_PERM_W{1'b0}};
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
          if (ev_amo_done && amo_ok && wk_s2 && wk_rewalk) begin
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
            wk_res_level <= wk_leaf_level;
            wk_res_addr <= wk_leaf_addr;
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
