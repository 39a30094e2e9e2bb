// Walk engine AtomicCompare stage

module alb_walk_amo (
    clk,
    rst_n,
    sn_we_inv_valid,
    ax_we_amo_ready,
    ax_we_amo_done,
    ax_we_amo_done_walk,
    wk_state_flat,
    wk_upd_perm_flat,
    wk_addr_flat,
    wk_pte_flat,
    amo_req,
    wk_hstep,
    hash_amo_sel,
    hash_amo_entry,
    we_ax_amo_valid,
    we_ax_amo_walk,
    we_ax_amo_addr,
    we_ax_amo_cmp,
    we_ax_amo_swap,
    we_cq_amo_new,
    we_cq_amo_new_walk,
    amo_live,
    amo_inv_valid_q,
    amo_inv_line_q,
    amo_inv_spare,
    amo_close_q,
    amo_grant,
    amo_idx,
    amo_load,
    amo_accessed
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_walk_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Snoop
  input wire sn_we_inv_valid;

  // AtomicCompare
  input wire ax_we_amo_ready;
  input wire ax_we_amo_done;
  input wire [ALB_WALK_W-1:0] ax_we_amo_done_walk;
  output wire we_ax_amo_valid;
  output wire [ALB_WALK_W-1:0] we_ax_amo_walk;
  output wire [ALB_PA_W-1:0] we_ax_amo_addr;
  output wire [ALB_PTE_W-1:0] we_ax_amo_cmp;
  output wire [ALB_PTE_W-1:0] we_ax_amo_swap;
  output wire we_cq_amo_new;
  output wire [ALB_WALK_W-1:0] we_cq_amo_new_walk;

  // Walk contexts
  input wire [ALB_WALK_N*ST_W-1:0] wk_state_flat;
  input wire [ALB_WALK_N*ALB_PERM_W-1:0] wk_upd_perm_flat;
  input wire [ALB_WALK_N*ALB_PA_W-1:0] wk_addr_flat;
  input wire [ALB_WALK_N*ALB_PTE_W-1:0] wk_pte_flat;
  input wire [ALB_WALK_N-1:0] wk_hstep;

  // Hashed walks
  input wire [1:0] hash_amo_sel;
  input wire [ALB_PTE_W-1:0] hash_amo_entry;

  // AtomicCompare stage
  input wire [ALB_WALK_N-1:0] amo_req;
  output wire [ALB_WALK_N-1:0] amo_live;
  output reg amo_inv_valid_q;
  output wire [ALB_LINE_W-1:0] amo_inv_line_q;
  output wire [ALB_WALK_N-1:0] amo_inv_spare;
  output reg amo_close_q;
  output wire [ALB_WALK_N-1:0] amo_grant;
  output wire [ALB_WALK_W-1:0] amo_idx;
  output wire amo_load;
  output wire amo_accessed;

  reg [ALB_WALK_N-1:0] amo_out;
  reg [ALB_WALK_N-1:0] amo_stale;
  wire [ALB_WALK_N-1:0] amo_ask;
  wire amo_fire;
  wire [ALB_PTE_W-1:0] amo_word;
  reg amo_valid_q;
  reg [ALB_WALK_W-1:0] amo_walk_q;
  reg amo_close_d1;
  reg [ALB_PA_W-1:0] amo_addr_q;
  reg [ALB_PTE_W-1:0] amo_cmp_q;
  reg [ALB_PTE_W-1:0] amo_swap_q;
  wire [ALB_PA_W-1:0] amo_next_addr;
  reg [ALB_LINE_W-1:0] amo_inv_line_r;
  wire [ST_W-1:0] wk_state[0:ALB_WALK_N-1];
  wire [ALB_PERM_W-1:0] wk_upd_perm[0:ALB_WALK_N-1];
  wire [ALB_PA_W-1:0] wk_addr[0:ALB_WALK_N-1];
  wire [ALB_PTE_W-1:0] wk_pte[0:ALB_WALK_N-1];

  integer i;
  genvar g;

  // Unpack the per-walk fields
  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_unpack
      assign wk_state[g] = wk_state_flat[g*ST_W+:ST_W];
      assign wk_upd_perm[g] = wk_upd_perm_flat[g*ALB_PERM_W+:ALB_PERM_W];
      assign wk_addr[g] = wk_addr_flat[g*ALB_PA_W+:ALB_PA_W];
      assign wk_pte[g] = wk_pte_flat[g*ALB_PTE_W+:ALB_PTE_W];
    end
  endgenerate

  // Arbitrate AtomicCompares
  alb_rr_arb #(
      .N  (ALB_WALK_N),
      .N_W(ALB_WALK_W)
  ) u_amo_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (amo_ask),
      .advance  (amo_load),
      .grant    (amo_grant),
      .grant_idx(amo_idx)
  );
  assign amo_ask = amo_req & ~amo_out;
  assign amo_fire = (amo_ask != 0);
  assign amo_word = wk_hstep[amo_idx] ? hash_amo_entry : wk_pte[amo_idx];
  assign amo_accessed = amo_word[ALB_PTE_A];
  assign amo_load = amo_fire && (!amo_valid_q || ax_we_amo_ready);
  assign amo_next_addr = wk_hstep[amo_idx] ?
                         {wk_addr[amo_idx][ALB_PA_W-1:ALB_LINE_SHIFT], hash_amo_sel, {(ALB_LINE_SHIFT - 2) {1'b0}}} :
                         wk_addr[amo_idx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_valid_q <= 1'b0;
      amo_walk_q  <= {ALB_WALK_W{1'b0}};
      amo_addr_q  <= {ALB_PA_W{1'b0}};
      amo_cmp_q   <= {ALB_PTE_W{1'b0}};
      amo_swap_q  <= {ALB_PTE_W{1'b0}};
    end else if (amo_load) begin
      amo_valid_q <= 1'b1;
      amo_walk_q  <= amo_idx;
      amo_addr_q  <= amo_next_addr;
      amo_cmp_q   <= amo_word;
      amo_swap_q  <= {amo_word[ALB_PTE_W-1:ALB_PERM_W], wk_upd_perm[amo_idx]};
    end else if (ax_we_amo_ready) begin
      amo_valid_q <= 1'b0;
    end
  end

  // Keep one AtomicCompare per walk from its creation to its response
  // A walk that leaves its wait before the response has replayed or restarted, so the response
  // only frees the ID and the SYNC tracking and never reaches the walk.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_out   <= {ALB_WALK_N{1'b0}};
      amo_stale <= {ALB_WALK_N{1'b0}};
    end else begin
      for (i = 0; i < ALB_WALK_N; i = i + 1) begin
        if (amo_load && (amo_idx == i[ALB_WALK_W-1:0])) begin
          amo_out[i]   <= 1'b1;
          amo_stale[i] <= 1'b0;
        end else if (ax_we_amo_done && (ax_we_amo_done_walk == i[ALB_WALK_W-1:0])) begin
          amo_out[i]   <= 1'b0;
          amo_stale[i] <= 1'b0;
        end else if (amo_out[i] && (wk_state[i] != ST_AMO_WAIT)) begin
          amo_stale[i] <= 1'b1;
        end
      end
    end
  end

  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_amo_live
      assign amo_live[g] = amo_out[g] && !amo_stale[g] && (wk_state[g] == ST_AMO_WAIT);
    end
  endgenerate

  // Count the AtomicCompare for SYNC from its creation
  assign {we_cq_amo_new, we_cq_amo_new_walk} = {amo_load, amo_idx};

  // Snoop the line of an AtomicCompare for the other walks in the cycle after its issue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_inv_valid_q <= 1'b0;
      amo_inv_line_r  <= {ALB_LINE_W{1'b0}};
    end else begin
      amo_inv_valid_q <= amo_valid_q && ax_we_amo_ready;
      if (amo_valid_q && ax_we_amo_ready) begin
        amo_inv_line_r <= amo_addr_q[ALB_PA_W-1:ALB_LINE_SHIFT];
      end
    end
  end
  assign amo_inv_line_q = amo_inv_line_r;

  // Spare the walks that still wait for their own AtomicCompare to any PTE of the line
  // Such a walk is decided by its own response. The sender of a stale AtomicCompare is not
  // spared, because its walk context may by then hold another walk that read the line. The mask
  // is formed one cycle after the issue from flops, so a walk that creates its AtomicCompare in
  // the issue cycle is spared too, and the record registers the mask before it selects.
  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_spare
      assign amo_inv_spare[g] = amo_live[g];
    end
  endgenerate

  // Mark the cycle in which the record answers for the line of an AtomicCompare
  // The record answers two cycles after it takes the line, and a snoop in the same cycle takes
  // the record instead. The walks named in that cycle are closed to joins and keep their PTEs
  // rather than replay.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_close_d1 <= 1'b0;
      amo_close_q  <= 1'b0;
    end else begin
      amo_close_d1 <= amo_inv_valid_q && !sn_we_inv_valid;
      amo_close_q  <= amo_close_d1;
    end
  end

  assign we_ax_amo_valid = amo_valid_q;
  assign we_ax_amo_walk  = amo_walk_q;
  assign we_ax_amo_addr  = amo_addr_q;
  assign we_ax_amo_cmp   = amo_cmp_q;
  assign we_ax_amo_swap  = amo_swap_q;

endmodule
