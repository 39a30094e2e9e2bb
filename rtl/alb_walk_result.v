// Walk engine result stage

module alb_walk_result (
    clk,
    rst_n,
    pb_we_start_ctxid,
    pb_we_start_va,
    pb_we_start_ctx,
    cq_inv_valid,
    cq_inv_scope,
    cq_inv_ctxid,
    cq_inv_asid,
    cq_inv_vmid,
    cq_inv_va,
    wk_ctxid_flat,
    wk_va_flat,
    wk_mode_flat,
    wk_asid_flat,
    wk_vmid_flat,
    wk_s2mode_flat,
    wk_gpa_flat,
    wk_s1_perm_flat,
    wk_s1_size_flat,
    wk_s1_bare,
    wk_res_span_flat,
    wk_res_perm2_flat,
    wk_res_s2,
    wk_res_gpa_flat,
    wk_res_addr_flat,
    wk_send,
    wk_kind,
    wk_res_fault_flat,
    wk_res_ppn_flat,
    wk_res_size_flat,
    wk_res_perm_flat,
    wk_res_level_flat,
    st_free,
    chk_idx,
    out_req,
    chk_fault,
    chk_recov,
    chk_perm,
    chk_ppn,
    chk_size,
    chk_direct,
    chk_sub_gpa,
    chk_rec_level,
    chk_rec_addr,
    wk_leaf_level_flat,
    wk_leaf_addr_flat,
    chk_s2,
    chk_final,
    chk_rewalk_bad,
    wk_rewalk,
    wk_rewalk_dirty_only,
    wk_amo_dirty,
    chk_gpa_bad,
    start_bare,
    start_mode,
    start_s2mode,
    start_vmid,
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
    we_wc_rel_valid,
    we_wc_rel_walk,
    inv_now,
    out_grant,
    out_fire,
    start_inv
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_walk_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Start and join
  input wire [ALB_CTXID_W-1:0] pb_we_start_ctxid;
  input wire [ALB_VA_W-1:0] pb_we_start_va;
  // The start bundle is taken whole, its ASID by the INVAL match
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_CTXB_W-1:0] pb_we_start_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  // Results
  output wire we_pb_res_valid;
  output wire [ALB_WALK_W-1:0] we_pb_res_walk;
  output wire we_pb_res_kind;
  output wire [ALB_FAULT_W-1:0] we_pb_res_fault;
  output wire we_pb_res_recov;
  output wire [ALB_PPN_W-1:0] we_pb_res_ppn;
  output wire [ALB_SIZE_W-1:0] we_pb_res_size;
  output wire [ALB_SIZE_W-1:0] we_pb_res_span;
  output wire [ALB_PERM_W-1:0] we_pb_res_perm;
  output wire [ALB_PERM_W-1:0] we_pb_res_perm2;
  output wire [ALB_GPA_W-1:0] we_pb_res_gpa;
  output wire [ALB_LEVEL_W-1:0] we_pb_res_level;
  output wire we_pb_res_s2;
  output wire [ALB_PA_W-1:0] we_pb_res_addr;
  output wire [ALB_LEVEL_W-1:0] we_pb_res_leaf_level;
  output wire [ALB_PA_W-1:0] we_pb_res_leaf_addr;
  output wire we_pb_res_write_only;

  // Walk-cache fill and release
  output wire we_wc_rel_valid;
  output wire [ALB_WALK_W-1:0] we_wc_rel_walk;

  // INVAL and snoop
  input wire cq_inv_valid;
  input wire [ALB_SCOPE_W-1:0] cq_inv_scope;
  input wire [ALB_CTXID_W-1:0] cq_inv_ctxid;
  input wire [ALB_ASID_W-1:0] cq_inv_asid;
  input wire [ALB_VMID_W-1:0] cq_inv_vmid;
  input wire [ALB_VA_W-1:0] cq_inv_va;

  // Walk contexts
  input wire [ALB_WALK_N*ALB_CTXID_W-1:0] wk_ctxid_flat;
  input wire [ALB_WALK_N*ALB_VA_W-1:0] wk_va_flat;
  input wire [ALB_WALK_N*ALB_S1MODE_W-1:0] wk_mode_flat;
  input wire [ALB_WALK_N*ALB_ASID_W-1:0] wk_asid_flat;
  input wire [ALB_WALK_N*ALB_VMID_W-1:0] wk_vmid_flat;
  input wire [ALB_WALK_N*ALB_S2MODE_W-1:0] wk_s2mode_flat;
  input wire [ALB_WALK_N*ALB_VA_W-1:0] wk_gpa_flat;
  input wire [ALB_WALK_N*ALB_PERM_W-1:0] wk_s1_perm_flat;
  input wire [ALB_WALK_N*ALB_SIZE_W-1:0] wk_s1_size_flat;
  input wire [ALB_WALK_N-1:0] wk_s1_bare;
  input wire [ALB_WALK_N*ALB_SIZE_W-1:0] wk_res_span_flat;
  input wire [ALB_WALK_N*ALB_PERM_W-1:0] wk_res_perm2_flat;
  input wire [ALB_WALK_N-1:0] wk_res_s2;
  input wire [ALB_WALK_N*ALB_GPA_W-1:0] wk_res_gpa_flat;
  input wire [ALB_WALK_N*ALB_PA_W-1:0] wk_res_addr_flat;
  input wire [ALB_WALK_N-1:0] wk_send;
  input wire [ALB_WALK_N-1:0] wk_kind;
  input wire [ALB_WALK_N*ALB_FAULT_W-1:0] wk_res_fault_flat;
  input wire [ALB_WALK_N*ALB_PPN_W-1:0] wk_res_ppn_flat;
  input wire [ALB_WALK_N*ALB_SIZE_W-1:0] wk_res_size_flat;
  input wire [ALB_WALK_N*ALB_PERM_W-1:0] wk_res_perm_flat;
  input wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_res_level_flat;
  input wire [ALB_WALK_N-1:0] st_free;
  input wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_leaf_level_flat;
  input wire [ALB_WALK_N*ALB_PA_W-1:0] wk_leaf_addr_flat;
  input wire [ALB_WALK_N-1:0] wk_rewalk;
  input wire [ALB_WALK_N-1:0] wk_rewalk_dirty_only;
  input wire [ALB_WALK_N-1:0] wk_amo_dirty;
  input wire start_bare;
  input wire [ALB_S1MODE_W-1:0] start_mode;
  input wire [ALB_S2MODE_W-1:0] start_s2mode;
  input wire [ALB_VMID_W-1:0] start_vmid;
  output wire start_inv;

  // Check stage
  input wire [ALB_WALK_W-1:0] chk_idx;
  input wire [ALB_FAULT_W-1:0] chk_fault;
  input wire chk_recov;
  input wire [ALB_PERM_W-1:0] chk_perm;
  input wire [ALB_PPN_W-1:0] chk_ppn;
  input wire [ALB_SIZE_W-1:0] chk_size;
  input wire chk_direct;
  // The sub-walk GPA is taken whole, its low bits by the result
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_VA_W-1:0] chk_sub_gpa;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_LEVEL_W-1:0] chk_rec_level;
  input wire [ALB_PA_W-1:0] chk_rec_addr;
  input wire chk_s2;
  input wire chk_final;
  input wire chk_rewalk_bad;
  input wire chk_gpa_bad;

  // Result stage
  input wire [ALB_WALK_N-1:0] out_req;
  output wire [ALB_WALK_N-1:0] inv_now;
  output wire [ALB_WALK_N-1:0] out_grant;
  output wire out_fire;

  wire [ALB_WALK_N-1:0] inv_scope;
  reg [ALB_WALK_N-1:0] inv_prev;
  wire [ALB_WALK_W-1:0] out_idx;
  wire [ALB_WALK_N-1:0] wk_write_only;
  wire [ALB_FAULT_W-1:0] dir_fault;
  wire dir_recov;
  wire dir_final;
  wire dir_wide;
  wire [ALB_SIZE_W-1:0] dir_size;
  wire [ALB_SIZE_W-1:0] dir_span;
  wire [ALB_PERM_W-1:0] dir_perm;
  wire [ALB_PERM_W-1:0] dir_perm2;
  reg out_res_q;
  reg out_rel_q;
  reg [ALB_WALK_W-1:0] out_walk_q;
  reg out_kind_q;
  reg [ALB_FAULT_W-1:0] out_fault_q;
  reg out_recov_q;
  reg [ALB_PPN_W-1:0] out_ppn_q;
  reg [ALB_SIZE_W-1:0] out_size_q;
  reg [ALB_PERM_W-1:0] out_perm_q;
  reg [ALB_LEVEL_W-1:0] out_level_q;
  reg [ALB_SIZE_W-1:0] out_span_q;
  reg [ALB_PERM_W-1:0] out_perm2_q;
  reg out_s2_q;
  reg [ALB_GPA_W-1:0] out_gpa_q;
  reg [ALB_PA_W-1:0] out_addr_q;
  reg [ALB_LEVEL_W-1:0] out_leaf_level_q;
  reg [ALB_PA_W-1:0] out_leaf_addr_q;
  reg out_write_only_q;
  wire [ALB_CTXID_W-1:0] wk_ctxid[0:ALB_WALK_N-1];
  wire [ALB_VA_W-1:0] wk_va[0:ALB_WALK_N-1];
  wire [ALB_S1MODE_W-1:0] wk_mode[0:ALB_WALK_N-1];
  wire [ALB_ASID_W-1:0] wk_asid[0:ALB_WALK_N-1];
  wire [ALB_VMID_W-1:0] wk_vmid[0:ALB_WALK_N-1];
  wire [ALB_S2MODE_W-1:0] wk_s2mode[0:ALB_WALK_N-1];
  wire [ALB_VA_W-1:0] wk_gpa[0:ALB_WALK_N-1];
  wire [ALB_PERM_W-1:0] wk_s1_perm[0:ALB_WALK_N-1];
  wire [ALB_SIZE_W-1:0] wk_s1_size[0:ALB_WALK_N-1];
  wire [ALB_SIZE_W-1:0] wk_res_span[0:ALB_WALK_N-1];
  wire [ALB_PERM_W-1:0] wk_res_perm2[0:ALB_WALK_N-1];
  wire [ALB_GPA_W-1:0] wk_res_gpa[0:ALB_WALK_N-1];
  wire [ALB_PA_W-1:0] wk_res_addr[0:ALB_WALK_N-1];
  wire [ALB_FAULT_W-1:0] wk_res_fault[0:ALB_WALK_N-1];
  wire [ALB_PPN_W-1:0] wk_res_ppn[0:ALB_WALK_N-1];
  wire [ALB_SIZE_W-1:0] wk_res_size[0:ALB_WALK_N-1];
  wire [ALB_PERM_W-1:0] wk_res_perm[0:ALB_WALK_N-1];
  wire [ALB_LEVEL_W-1:0] wk_res_level[0:ALB_WALK_N-1];
  wire [ALB_LEVEL_W-1:0] wk_leaf_level[0:ALB_WALK_N-1];
  wire [ALB_PA_W-1:0] wk_leaf_addr[0:ALB_WALK_N-1];

  genvar g;

  // Functions take whole fields and use the bits they need
  /* verilator lint_off UNUSEDSIGNAL */

  // INVAL scope against one walk, with VAs matched at the largest leaf of the mode, which is
  // 1 GiB for Sv39 and for a bare first stage over Sv39x4
  function inv_match;
    input [ALB_CTXID_W-1:0] ctxid;
    input [ALB_ASID_W-1:0] asid;
    input [ALB_VMID_W-1:0] vmid;
    input leaf_1g;
    input [ALB_VA_W-1:0] va;
    input [ALB_SCOPE_W-1:0] inv_scope_in;
    input [ALB_CTXID_W-1:0] inv_ctxid_in;
    input [ALB_ASID_W-1:0] inv_asid_in;
    input [ALB_VMID_W-1:0] inv_vmid_in;
    input [ALB_VA_W-1:0] inv_va_in;
    reg va_hit;
    begin
      va_hit = (va[ALB_VA_W-1:39] == inv_va_in[ALB_VA_W-1:39]) &&
               (!leaf_1g || (va[38:30] == inv_va_in[38:30]));
      case (inv_scope_in)
        ALB_SCOPE_VA: inv_match = (asid == inv_asid_in) && (vmid == inv_vmid_in) && va_hit;
        ALB_SCOPE_ASID: inv_match = (asid == inv_asid_in) && (vmid == inv_vmid_in);
        ALB_SCOPE_VMID: inv_match = (vmid == inv_vmid_in);
        ALB_SCOPE_CTX: inv_match = (ctxid == inv_ctxid_in);
        default: inv_match = 1'b1;
      endcase
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Unpack the per-walk fields
  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_unpack
      assign wk_ctxid[g] = wk_ctxid_flat[g*ALB_CTXID_W+:ALB_CTXID_W];
      assign wk_va[g] = wk_va_flat[g*ALB_VA_W+:ALB_VA_W];
      assign wk_mode[g] = wk_mode_flat[g*ALB_S1MODE_W+:ALB_S1MODE_W];
      assign wk_asid[g] = wk_asid_flat[g*ALB_ASID_W+:ALB_ASID_W];
      assign wk_vmid[g] = wk_vmid_flat[g*ALB_VMID_W+:ALB_VMID_W];
      assign wk_s2mode[g] = wk_s2mode_flat[g*ALB_S2MODE_W+:ALB_S2MODE_W];
      assign wk_gpa[g] = wk_gpa_flat[g*ALB_VA_W+:ALB_VA_W];
      assign wk_s1_perm[g] = wk_s1_perm_flat[g*ALB_PERM_W+:ALB_PERM_W];
      assign wk_s1_size[g] = wk_s1_size_flat[g*ALB_SIZE_W+:ALB_SIZE_W];
      assign wk_res_span[g] = wk_res_span_flat[g*ALB_SIZE_W+:ALB_SIZE_W];
      assign wk_res_perm2[g] = wk_res_perm2_flat[g*ALB_PERM_W+:ALB_PERM_W];
      assign wk_res_gpa[g] = wk_res_gpa_flat[g*ALB_GPA_W+:ALB_GPA_W];
      assign wk_res_addr[g] = wk_res_addr_flat[g*ALB_PA_W+:ALB_PA_W];
      assign wk_res_fault[g] = wk_res_fault_flat[g*ALB_FAULT_W+:ALB_FAULT_W];
      assign wk_res_ppn[g] = wk_res_ppn_flat[g*ALB_PPN_W+:ALB_PPN_W];
      assign wk_res_size[g] = wk_res_size_flat[g*ALB_SIZE_W+:ALB_SIZE_W];
      assign wk_res_perm[g] = wk_res_perm_flat[g*ALB_PERM_W+:ALB_PERM_W];
      assign wk_res_level[g] = wk_res_level_flat[g*ALB_LEVEL_W+:ALB_LEVEL_W];
      assign wk_leaf_level[g] = wk_leaf_level_flat[g*ALB_LEVEL_W+:ALB_LEVEL_W];
      assign wk_leaf_addr[g] = wk_leaf_addr_flat[g*ALB_PA_W+:ALB_PA_W];
    end
  endgenerate

  // Match an INVAL against the starting walk and every walk in flight
  assign start_inv = cq_inv_valid && inv_match(
      pb_we_start_ctxid,
      pb_we_start_ctx[ALB_CTX_ASID_HI:ALB_CTX_ASID_LO],
      start_vmid,
      (start_mode == ALB_S1_SV39) || (start_bare && (start_s2mode == ALB_S2_SV39X4)),
      pb_we_start_va,
      cq_inv_scope,
      cq_inv_ctxid,
      cq_inv_asid,
      cq_inv_vmid,
      cq_inv_va
  );

  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_inv
      assign inv_scope[g] = inv_match(
          wk_ctxid[g],
          wk_asid[g],
          wk_vmid[g],
          (wk_mode[g] == ALB_S1_SV39) || (wk_s1_bare[g] && (wk_s2mode[g] == ALB_S2_SV39X4)),
          wk_va[g],
          cq_inv_scope,
          cq_inv_ctxid,
          cq_inv_asid,
          cq_inv_vmid,
          cq_inv_va
      );
      assign inv_now[g] = cq_inv_valid && inv_scope[g] && !st_free[g];
    end
  endgenerate

  // Form a direct result; the final second-stage leaf merges with the saved first-stage leaf
  assign dir_wide = chk_gpa_bad;
  assign dir_fault = (dir_wide || chk_rewalk_bad) ? ALB_FAULT_GUEST_PAGE : chk_fault;
  assign dir_final = chk_s2 && chk_final;
  // A guest table page that refuses the write of a first-stage update can be fixed by software,
  // a GPA too wide for the second stage cannot
  assign dir_recov = !dir_wide && (chk_rewalk_bad || chk_recov);
  assign dir_size = !dir_final || wk_s1_bare[chk_idx] || (chk_size < wk_s1_size[chk_idx]) ?
                    chk_size : wk_s1_size[chk_idx];
  assign dir_span = (dir_final && !wk_s1_bare[chk_idx]) ? wk_s1_size[chk_idx] : chk_size;
  // A fault found after the first-stage leaf check carries that leaf, so a request that fails
  // the check still gets its page fault
  assign dir_perm = (dir_final || wk_rewalk[chk_idx]) ? wk_s1_perm[chk_idx] : chk_perm;
  assign dir_perm2 = dir_final ? chk_perm : {ALB_PERM_W{1'b1}};

  // Mark a fault that ends the walk of a guest table page again as a write for a D update
  // alone, or an AXI error on an AtomicCompare made only for D. A read or execute request would
  // not make that update on its own, so the pending buffer gives the fault to the writes and
  // sends the other requests back to dispatch.
  assign wk_write_only = (wk_rewalk & wk_rewalk_dirty_only) | wk_amo_dirty;

  // Arbitrate the result stage, a direct result from the check stage first
  alb_rr_arb #(
      .N  (ALB_WALK_N),
      .N_W(ALB_WALK_W)
  ) u_out_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (out_req),
      .advance  (out_fire && !chk_direct),
      .grant    (out_grant),
      .grant_idx(out_idx)
  );
  assign out_fire = (out_req != 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_res_q   <= 1'b0;
      out_rel_q   <= 1'b0;
      out_walk_q  <= {ALB_WALK_W{1'b0}};
      out_kind_q  <= KIND_DONE;
      out_fault_q <= ALB_FAULT_NONE;
      out_recov_q <= 1'b0;
      out_ppn_q   <= {ALB_PPN_W{1'b0}};
      out_size_q  <= ALB_SIZE_4K;
      out_perm_q  <= {ALB_PERM_W{1'b0}};
      out_level_q <= {ALB_LEVEL_W{1'b0}};
      out_span_q  <= ALB_SIZE_4K;
      out_perm2_q <= {ALB_PERM_W{1'b1}};
      out_s2_q    <= 1'b0;
      out_gpa_q   <= {ALB_GPA_W{1'b0}};
      out_addr_q  <= {ALB_PA_W{1'b0}};
      out_leaf_level_q <= {ALB_LEVEL_W{1'b0}};
      out_leaf_addr_q <= {ALB_PA_W{1'b0}};
      out_write_only_q <= 1'b0;
    end else if (chk_direct) begin
      out_res_q   <= 1'b1;
      out_rel_q   <= 1'b1;
      out_walk_q  <= chk_idx;
      out_kind_q  <= KIND_DONE;
      out_fault_q <= dir_fault;
      out_recov_q <= dir_recov;
      out_ppn_q   <= (dir_fault != ALB_FAULT_NONE) ? {ALB_PPN_W{1'b0}} : chk_ppn;
      out_size_q  <= dir_size;
      out_perm_q  <= dir_perm;
      out_level_q <= dir_wide ? {ALB_LEVEL_W{1'b0}} : chk_rec_level;
      out_span_q  <= dir_span;
      out_perm2_q <= dir_perm2;
      out_s2_q    <= chk_s2 || dir_wide;
      out_gpa_q   <= chk_gpa_bad ? chk_sub_gpa[ALB_GPA_W-1:0] :
                     chk_s2 ? wk_gpa[chk_idx][ALB_GPA_W-1:0] : {ALB_GPA_W{1'b0}};
      out_addr_q  <= dir_wide ? {ALB_PA_W{1'b0}} : chk_rec_addr;
      out_leaf_level_q <= chk_s2 ? wk_leaf_level[chk_idx] : chk_rec_level;
      out_leaf_addr_q <= chk_s2 ? wk_leaf_addr[chk_idx] : chk_rec_addr;
      out_write_only_q <= wk_write_only[chk_idx];
    end else if (out_fire) begin
      out_res_q   <= wk_send[out_idx];
      out_rel_q   <= 1'b1;
      out_walk_q  <= out_idx;
      out_kind_q  <= wk_kind[out_idx];
      out_fault_q <= wk_res_fault[out_idx];
      // Faults kept in a walk come from its start, a wide GPA or an AXI error, none recoverable
      out_recov_q <= 1'b0;
      out_ppn_q   <= wk_res_ppn[out_idx];
      out_size_q  <= wk_res_size[out_idx];
      out_perm_q  <= wk_res_perm[out_idx];
      out_level_q <= wk_res_level[out_idx];
      out_span_q  <= wk_res_span[out_idx];
      out_perm2_q <= wk_res_perm2[out_idx];
      out_s2_q    <= wk_res_s2[out_idx];
      out_gpa_q   <= wk_res_gpa[out_idx];
      out_addr_q  <= wk_res_addr[out_idx];
      out_leaf_level_q <= wk_leaf_level[out_idx];
      out_leaf_addr_q <= wk_leaf_addr[out_idx];
      out_write_only_q <= wk_write_only[out_idx];
    end else begin
      out_res_q <= 1'b0;
      out_rel_q <= 1'b0;
    end
  end

  // A result meeting an INVAL of its walk, now or in the cycle it was built, leaves as REDO
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_prev <= {ALB_WALK_N{1'b0}};
    end else begin
      inv_prev <= cq_inv_valid ? inv_scope : {ALB_WALK_N{1'b0}};
    end
  end
  assign we_pb_res_valid = out_res_q;
  assign we_pb_res_walk = out_walk_q;
  assign we_pb_res_kind = out_kind_q || inv_prev[out_walk_q] ||
                          (cq_inv_valid && inv_scope[out_walk_q]);
  assign we_pb_res_fault = out_fault_q;
  assign we_pb_res_recov = out_recov_q && (out_fault_q != ALB_FAULT_NONE);
  assign we_pb_res_ppn = out_ppn_q;
  assign we_pb_res_size = out_size_q;
  assign we_pb_res_span = out_span_q;
  assign we_pb_res_perm = out_perm_q;
  assign we_pb_res_perm2 = out_perm2_q;
  assign we_pb_res_gpa = out_s2_q ? out_gpa_q : {ALB_GPA_W{1'b0}};
  assign we_pb_res_level = out_level_q;
  assign we_pb_res_s2 = out_s2_q && (out_fault_q != ALB_FAULT_NONE);
  assign we_pb_res_addr = out_addr_q;
  assign we_pb_res_leaf_level = out_leaf_level_q;
  assign we_pb_res_leaf_addr = out_leaf_addr_q;
  assign we_pb_res_write_only = out_write_only_q && (out_fault_q != ALB_FAULT_NONE);
  assign we_wc_rel_valid = out_rel_q;
  assign we_wc_rel_walk = out_walk_q;

endmodule
