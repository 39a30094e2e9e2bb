// Line-buffer tag compare

module alb_lb_match (
    clk,
    lb_valid_q,
    lb_fill_q,
    lb_poison,
    lb_done_flat,
    lb_again_oh,
    lb_inv_hit_q,
    lb_new_valid,
    lb_new_idx,
    lb_new_oh,
    lb_new_line,
    we_lb_req_valid,
    we_lb_req_bucket,
    lb_req_line_s0,
    lb_req_beat_s0,
    lb_line_s1,
    lb_r_line_oh_s0,
    ax_lb_inv_valid,
    ax_lb_inv_line,
    sn_lb_inv_valid,
    sn_lb_inv_line,
    cq_inv_all,
    lb_tag_flat,
    lb_new_at,
    lb_valid,
    lb_fill,
    lb_inv_hit,
    lb_inv_apply,
    lb_inv_req_s0,
    lb_inv_s1,
    lb_match_idx_s0,
    lb_match_valid_s0,
    lb_match_fill_s0,
    lb_part_hit_s0,
    lb_attach_r_s0
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;

  // Line state
  input wire [ALB_LB_N-1:0] lb_valid_q;
  input wire [ALB_LB_N-1:0] lb_fill_q;
  input wire [ALB_LB_N-1:0] lb_poison;
  input wire [ALB_LB_N*ALB_BEATS-1:0] lb_done_flat;
  input wire [ALB_LB_N-1:0] lb_again_oh;
  input wire [ALB_LB_N-1:0] lb_inv_hit_q;

  // Allocation of the previous cycle
  input wire lb_new_valid;
  input wire [ALB_LB_W-1:0] lb_new_idx;
  input wire [ALB_LB_N-1:0] lb_new_oh;
  input wire [ALB_LINE_W-1:0] lb_new_line;

  // Request
  input wire we_lb_req_valid;
  input wire we_lb_req_bucket;
  input wire [ALB_LINE_W-1:0] lb_req_line_s0;
  input wire [ALB_BEAT_IDX_W-1:0] lb_req_beat_s0;
  input wire [ALB_LINE_W-1:0] lb_line_s1;

  // Line of the beat at the port
  input wire [ALB_LB_N-1:0] lb_r_line_oh_s0;

  // Invalidations
  input wire ax_lb_inv_valid;
  input wire [ALB_LINE_W-1:0] ax_lb_inv_line;
  input wire sn_lb_inv_valid;
  input wire [ALB_LINE_W-1:0] sn_lb_inv_line;
  input wire cq_inv_all;

  // Lines seen with this cycle's allocation
  output wire [ALB_LB_N*ALB_LINE_W-1:0] lb_tag_flat;
  output wire [ALB_LB_N-1:0] lb_new_at;
  output wire [ALB_LB_N-1:0] lb_valid;
  output wire [ALB_LB_N-1:0] lb_fill;

  // Invalidation matches
  output wire [ALB_LB_N-1:0] lb_inv_hit;
  output wire [ALB_LB_N-1:0] lb_inv_apply;
  output wire lb_inv_req_s0;
  output wire lb_inv_s1;

  // Request matches
  output reg [ALB_LB_W-1:0] lb_match_idx_s0;
  output wire lb_match_valid_s0;
  output wire lb_match_fill_s0;
  output wire lb_part_hit_s0;
  output wire lb_attach_r_s0;

  reg [ALB_LINE_W-1:0] lb_tag_mem[0:ALB_LB_N-1];
  wire [ALB_LINE_W-1:0] lb_tag[0:ALB_LB_N-1];
  wire [ALB_BEATS-1:0] lb_done[0:ALB_LB_N-1];
  wire [ALB_LB_N-1:0] lb_match_s0;
  wire [ALB_LB_N-1:0] lb_part_s0;

  integer i;
  genvar g;

  // Write the tag of an allocation at the end of its decision cycle
  always @(posedge clk) begin
    if (lb_new_valid) begin
      lb_tag_mem[lb_new_idx] <= lb_new_line;
    end
  end

  // See each line with the allocation decided in this cycle
  generate
    for (g = 0; g < ALB_LB_N; g = g + 1) begin : g_tag
      assign lb_new_at[g] = lb_new_valid && lb_new_oh[g];
      assign lb_tag[g] = lb_new_at[g] ? lb_new_line : lb_tag_mem[g];
      assign lb_tag_flat[g*ALB_LINE_W+:ALB_LINE_W] = lb_tag[g];
      assign lb_done[g] = lb_done_flat[g*ALB_BEATS+:ALB_BEATS];
    end
  endgenerate

  assign lb_valid = lb_valid_q & ~lb_new_at;
  assign lb_fill  = lb_fill_q | lb_new_at | lb_again_oh;

  // Match invalidations against every line and the request. The line state takes a match one
  // cycle later to keep the tag compare off the beat and allocation paths, and a line allocated
  // in the match cycle is spared because its read leaves after the invalidation.
  generate
    for (g = 0; g < ALB_LB_N; g = g + 1) begin : g_inv
      assign lb_inv_hit[g] = (lb_valid[g] || lb_fill[g]) &&
          (cq_inv_all || (ax_lb_inv_valid && (lb_tag[g] == ax_lb_inv_line)) ||
           (sn_lb_inv_valid && (lb_tag[g] == sn_lb_inv_line)));
      assign lb_inv_apply[g] = lb_inv_hit_q[g] && !lb_new_at[g];
    end
  endgenerate

  assign lb_inv_req_s0 = cq_inv_all || (ax_lb_inv_valid && (ax_lb_inv_line == lb_req_line_s0)) ||
      (sn_lb_inv_valid && (sn_lb_inv_line == lb_req_line_s0));
  assign lb_inv_s1 = cq_inv_all || (ax_lb_inv_valid && (ax_lb_inv_line == lb_line_s1)) ||
      (sn_lb_inv_valid && (sn_lb_inv_line == lb_line_s1));

  // Compare tags; a valid line whose invalidation is being applied no longer matches, while a
  // filling one still takes waiters for its read again
  generate
    for (g = 0; g < ALB_LB_N; g = g + 1) begin : g_match
      assign lb_match_s0[g] = ((lb_valid[g] && !lb_inv_apply[g]) || lb_fill[g]) &&
          (lb_tag[g] == lb_req_line_s0);
      assign lb_part_s0[g] = lb_fill[g] && !lb_poison[g] && !lb_inv_apply[g] &&
          lb_done[g][lb_req_beat_s0];
    end
  endgenerate

  always @(*) begin
    lb_match_idx_s0 = {ALB_LB_W{1'b0}};
    for (i = 0; i < ALB_LB_N; i = i + 1) begin
      lb_match_idx_s0 = lb_match_idx_s0 | (lb_match_s0[i] ? i[ALB_LB_W-1:0] : {ALB_LB_W{1'b0}});
    end
  end

  // Reduce the matches in the request cycle and decide the answer and the allocation from them
  // in the next, which keeps the decision off the end of the path from the R beat
  assign lb_match_valid_s0 = |(lb_match_s0 & lb_valid);
  assign lb_match_fill_s0 = |(lb_match_s0 & lb_fill);
  assign lb_part_hit_s0 = |(lb_match_s0 & lb_part_s0);

  // Find a request attaching to the line of the beat at the port by selecting that line's match,
  // which keeps the match index off the read queue. A beat's line is filling, so no other line
  // can match. The beat itself is written to the line state only at the end of this cycle, so a
  // request for its PTE attaches and takes the beat through the answer's bypass.
  assign lb_attach_r_s0 = we_lb_req_valid &&
      |(lb_r_line_oh_s0 & lb_match_s0 & ({ALB_LB_N{lb_inv_req_s0 || we_lb_req_bucket}} | ~lb_part_s0));

endmodule
