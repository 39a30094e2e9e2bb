// Walk-cache links of a walk

module alb_walk_links (
    clk,
    rst_n,
    start_valid,
    restart,
    s1_answer,
    s1_top,
    s2_answer,
    s2_top,
    lk_hit,
    lk_gt,
    lk_level,
    lk_index,
    sub_start,
    next_valid,
    next_stage,
    next_level,
    fill_sent,
    fill_sent_gt,
    fill_done,
    fill_done_stage,
    fill_done_gt,
    fill_done_level,
    fill_ok,
    fill_index,
    wk_par_valid,
    wk_par_root,
    wk_par_index,
    wk_par2_valid,
    wk_par2_root,
    wk_par2_index,
    wk_gt_v,
    wk_gt_index,
    wk_fill_count
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LEVEL_N = 5;

  input wire clk;
  input wire rst_n;
  input wire start_valid;
  input wire restart;
  input wire s1_answer;
  input wire [ALB_LEVEL_W-1:0] s1_top;
  input wire s2_answer;
  input wire [ALB_LEVEL_W-1:0] s2_top;
  input wire lk_hit;
  input wire lk_gt;
  input wire [ALB_LEVEL_W-1:0] lk_level;
  input wire [ALB_WC_W-1:0] lk_index;
  input wire sub_start;
  input wire next_valid;
  input wire next_stage;
  input wire [ALB_LEVEL_W-1:0] next_level;
  input wire fill_sent;
  input wire fill_sent_gt;
  input wire fill_done;
  input wire fill_done_stage;
  input wire fill_done_gt;
  input wire [ALB_LEVEL_W-1:0] fill_done_level;
  input wire fill_ok;
  input wire [ALB_WC_W-1:0] fill_index;

  output reg [LEVEL_N-1:0] wk_par_valid;
  output reg [LEVEL_N-1:0] wk_par_root;
  output reg [LEVEL_N*ALB_WC_W-1:0] wk_par_index;
  output reg [LEVEL_N-1:0] wk_par2_valid;
  output reg [LEVEL_N-1:0] wk_par2_root;
  output reg [LEVEL_N*ALB_WC_W-1:0] wk_par2_index;
  output reg wk_gt_v;
  output reg [ALB_WC_W-1:0] wk_gt_index;
  output reg [1:0] wk_fill_count;

  reg gt_wait;
  wire [ALB_LEVEL_W-1:0] done_parent;

  assign done_parent = fill_done_level - 1'b1;

  // First-stage links, kept across sub-walks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_par_valid <= {LEVEL_N{1'b0}};
      wk_par_root  <= {LEVEL_N{1'b0}};
      wk_par_index <= {(LEVEL_N * ALB_WC_W) {1'b0}};
    end else if (start_valid) begin
      wk_par_valid <= {LEVEL_N{1'b0}};
      wk_par_root  <= {LEVEL_N{1'b0}};
    end else begin
      if (s1_answer && lk_hit) begin
        wk_par_valid[lk_level] <= 1'b1;
        wk_par_root[lk_level] <= 1'b0;
        wk_par_index[lk_level*ALB_WC_W+:ALB_WC_W] <= lk_index;
      end else if (s1_answer) begin
        wk_par_valid[s1_top] <= 1'b0;
        wk_par_root[s1_top]  <= 1'b1;
      end
      if (next_valid && !next_stage) begin
        wk_par_valid[next_level] <= 1'b0;
        wk_par_root[next_level]  <= 1'b0;
      end
      if (fill_done && !fill_done_stage) begin
        wk_par_valid[done_parent] <= fill_ok;
        wk_par_root[done_parent] <= 1'b0;
        wk_par_index[done_parent*ALB_WC_W+:ALB_WC_W] <= fill_index;
      end
    end
  end

  // Second-stage links, cleared at each sub-walk; a start wins over a late answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_par2_valid <= {LEVEL_N{1'b0}};
      wk_par2_root  <= {LEVEL_N{1'b0}};
      wk_par2_index <= {(LEVEL_N * ALB_WC_W) {1'b0}};
    end else if (start_valid || sub_start) begin
      wk_par2_valid <= {LEVEL_N{1'b0}};
      wk_par2_root  <= {LEVEL_N{1'b0}};
    end else begin
      if (s2_answer && lk_hit && !lk_gt) begin
        wk_par2_valid[lk_level] <= 1'b1;
        wk_par2_root[lk_level] <= 1'b0;
        wk_par2_index[lk_level*ALB_WC_W+:ALB_WC_W] <= lk_index;
      end else if (s2_answer && !lk_hit) begin
        wk_par2_valid[s2_top] <= 1'b0;
        wk_par2_root[s2_top]  <= 1'b1;
      end
      if (next_valid && next_stage) begin
        wk_par2_valid[next_level] <= 1'b0;
        wk_par2_root[next_level]  <= 1'b0;
      end
      if (fill_done && fill_done_stage && !fill_done_gt) begin
        wk_par2_valid[done_parent] <= fill_ok;
        wk_par2_root[done_parent] <= 1'b0;
        wk_par2_index[done_parent*ALB_WC_W+:ALB_WC_W] <= fill_index;
      end
    end
  end

  // Guest-table link of the current first-stage table; an answer for an earlier table is dropped
  // A replay can go back to a table whose link is no longer held, so it drops the link and the
  // fills that would need it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_gt_v <= 1'b0;
      wk_gt_index <= {ALB_WC_W{1'b0}};
      gt_wait <= 1'b0;
    end else if (start_valid || sub_start || restart) begin
      wk_gt_v <= 1'b0;
      gt_wait <= 1'b0;
    end else if (s2_answer && lk_hit && lk_gt) begin
      wk_gt_v <= 1'b1;
      wk_gt_index <= lk_index;
      gt_wait <= 1'b0;
    end else if (fill_done && fill_done_gt && gt_wait) begin
      wk_gt_v <= fill_ok;
      wk_gt_index <= fill_index;
      gt_wait <= 1'b0;
    end else if (fill_sent && fill_sent_gt) begin
      gt_wait <= 1'b1;
    end
  end

  // Count fills outstanding
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_fill_count <= 2'd0;
    end else if (fill_sent && !fill_done) begin
      wk_fill_count <= wk_fill_count + 2'd1;
    end else if (!fill_sent && fill_done) begin
      wk_fill_count <= wk_fill_count - 2'd1;
    end
  end

endmodule
