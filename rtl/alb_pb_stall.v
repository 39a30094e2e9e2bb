// Pending-buffer stall decision and release

module alb_pb_stall (
    clk,
    rst_n,
    rg_prq_en,
    rg_pb_prq_limit,
    cq_inv_valid,
    cq_pb_rel_valid,
    cq_pb_rel_kind,
    cq_pb_rel_stag,
    fq_pb_prq_room,
    fq_pb_prq_err_valid,
    fq_pb_prq_err_stag,
    st_cand,
    st_stalled,
    rl_ctx_match,
    rec_fault_now,
    sd_busy,
    sd_stall,
    sd_refuse,
    sd_entry,
    sd_stag,
    rl_retry,
    rl_answer,
    rl_suppress,
    sc_count,
    pb_fq_prq_ovf
);

  // Shared definitions, of which this unit uses a part
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Groups of the candidate picker
  localparam SP_PICK_GROUPS = 4;
  localparam SP_PICK_GROUP_W = 2;

  input wire clk;
  input wire rst_n;

  // Ring enable and stall limit
  input wire rg_prq_en;
  input wire [ALB_PRQ_LIMIT_W-1:0] rg_pb_prq_limit;
  input wire cq_inv_valid;

  // Releases by command and by record error
  input wire cq_pb_rel_valid;
  input wire [ALB_REL_W-1:0] cq_pb_rel_kind;
  input wire [ALB_STAG_W-1:0] cq_pb_rel_stag;
  input wire fq_pb_prq_room;
  input wire fq_pb_prq_err_valid;
  input wire [ALB_STAG_W-1:0] fq_pb_prq_err_stag;

  // Entry conditions
  input wire [ALB_PEND_N-1:0] st_cand;
  input wire [ALB_PEND_N-1:0] st_stalled;
  input wire [ALB_PEND_N-1:0] rl_ctx_match;
  input wire rec_fault_now;

  // Stall decision
  output reg sd_busy;
  output wire sd_stall;
  output wire sd_refuse;
  output reg [ALB_PEND_W-1:0] sd_entry;
  output wire [ALB_STAG_W-1:0] sd_stag;

  // Releases of stalled entries
  output wire [ALB_PEND_N-1:0] rl_retry;
  output wire [ALB_PEND_N-1:0] rl_answer;
  output wire [ALB_PEND_N-1:0] rl_suppress;
  output reg [ALB_PRQ_LIMIT_W-1:0] sc_count;
  output wire pb_fq_prq_ovf;

  // Generation of each entry, advanced on every stall
  reg [ALB_GEN_W-1:0] sc_gen_q[0:ALB_PEND_N-1];

  // Candidate pick
  wire [ALB_PEND_N-1:0] sp_req;
  wire sp_valid;
  wire [ALB_PEND_W-1:0] sp_entry;
  wire sp_load;

  // Decision
  wire sd_live;
  wire sd_go;
  wire sd_ok;
  wire [ALB_GEN_W-1:0] sd_gen_next;

  // Release decode
  wire rl_cmd_retry;
  wire rl_cmd_abort;
  wire rl_cmd_term;
  wire [ALB_PEND_W-1:0] rl_cmd_entry;
  wire [ALB_GEN_W-1:0] rl_cmd_gen;
  wire [ALB_PEND_W-1:0] rl_err_entry;
  wire [ALB_GEN_W-1:0] rl_err_gen;
  wire [ALB_PEND_N-1:0] rl_any;
  reg [ALB_PRQ_LIMIT_W-1:0] rl_count;

  integer i;
  genvar e;

  // Candidate pick, one entry per cycle into the decision register

  // Leave out the entry under decision, so that it is not picked twice
  assign sp_req = st_cand & ~(sd_busy ? ({{(ALB_PEND_N - 1) {1'b0}}, 1'b1} << sd_entry)
      : {ALB_PEND_N{1'b0}});

  alb_rr_tree #(
      .N      (ALB_PEND_N),
      .N_W    (ALB_PEND_W),
      .GROUPS (SP_PICK_GROUPS),
      .GROUP_W(SP_PICK_GROUP_W)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (sp_req),
      .advance    (sp_load && sp_valid),
      .grant_valid(sp_valid),
      .grant_idx  (sp_entry)
  );

  // Decide at the head
  // An INVAL may turn the entry back into a request in this cycle, so no decision is made then.
  // The record path carries one record per cycle, so a stall waits while a fault record leaves.
  assign sd_live = sd_busy && st_cand[sd_entry];
  assign sd_go = sd_live && !rec_fault_now && !cq_inv_valid;
  assign sd_ok = rg_prq_en && ({1'b0, sc_count} < {1'b0, rg_pb_prq_limit}) && fq_pb_prq_room;
  assign sd_stall = sd_go && sd_ok;
  assign sd_refuse = sd_go && !sd_ok;
  assign sd_gen_next = sc_gen_q[sd_entry] + 1'b1;
  assign sd_stag = {sd_gen_next, sd_entry};
  assign sp_load = !sd_live || sd_go;

  // Flag a page request lost to the limit or the ring's room
  assign pb_fq_prq_ovf = sd_refuse && rg_prq_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sd_busy  <= 1'b0;
      sd_entry <= {ALB_PEND_W{1'b0}};
    end else if (sp_load) begin
      sd_busy  <= sp_valid;
      sd_entry <= sp_entry;
    end
  end

  // Advance the generation of a stalling entry
  generate
    for (e = 0; e < ALB_PEND_N; e = e + 1) begin : g_gen
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sc_gen_q[e] <= {ALB_GEN_W{1'b0}};
        end else if (sd_stall && (sd_entry == e)) begin
          sc_gen_q[e] <= sd_gen_next;
        end
      end
    end
  endgenerate

  // Releases

  // Split the tags of the command and of the record error
  assign rl_cmd_retry = cq_pb_rel_valid && (cq_pb_rel_kind == ALB_REL_RETRY);
  assign rl_cmd_abort = cq_pb_rel_valid && (cq_pb_rel_kind == ALB_REL_ABORT);
  assign rl_cmd_term  = cq_pb_rel_valid && (cq_pb_rel_kind == ALB_REL_TERM);
  assign rl_cmd_entry = cq_pb_rel_stag[ALB_PEND_W-1:0];
  assign rl_cmd_gen   = cq_pb_rel_stag[ALB_STAG_W-1:ALB_PEND_W];
  assign rl_err_entry = fq_pb_prq_err_stag[ALB_PEND_W-1:0];
  assign rl_err_gen   = fq_pb_prq_err_stag[ALB_STAG_W-1:ALB_PEND_W];

  // Match each stalled entry; a tag of another generation names no stalled entry
  generate
    for (e = 0; e < ALB_PEND_N; e = e + 1) begin : g_release
      wire cmd_tag_hit;
      wire err_tag_hit;

      assign cmd_tag_hit = (rl_cmd_entry == e) && (rl_cmd_gen == sc_gen_q[e]);
      assign err_tag_hit = fq_pb_prq_err_valid && (rl_err_entry == e) && (rl_err_gen == sc_gen_q[e]);
      assign rl_answer[e] = st_stalled[e]
          && ((rl_cmd_abort && cmd_tag_hit) || (rl_cmd_term && rl_ctx_match[e]));
      assign rl_retry[e] = st_stalled[e] && rl_cmd_retry && cmd_tag_hit;
      assign rl_suppress[e] = st_stalled[e] && (!rg_prq_en || err_tag_hit);
      assign rl_any[e] = rl_answer[e] || rl_retry[e] || rl_suppress[e];
    end
  endgenerate

  // Count the stalled entries
  always @(*) begin
    rl_count = {ALB_PRQ_LIMIT_W{1'b0}};
    for (i = 0; i < ALB_PEND_N; i = i + 1) begin
      rl_count = rl_count + {{(ALB_PRQ_LIMIT_W - 1) {1'b0}}, rl_any[i]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_count <= {ALB_PRQ_LIMIT_W{1'b0}};
    end else begin
      sc_count <= sc_count + {{(ALB_PRQ_LIMIT_W - 1) {1'b0}}, sd_stall} - rl_count;
    end
  end

endmodule
