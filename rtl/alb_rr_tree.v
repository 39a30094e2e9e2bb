// Two-level round-robin arbiter

module alb_rr_tree (
    clk,
    rst_n,
    req,
    advance,
    grant_valid,
    grant_idx
);

  parameter N = 64;
  parameter N_W = 6;
  parameter GROUPS = 4;
  parameter GROUP_W = 2;

  localparam MEMBERS = N / GROUPS;
  localparam MEMBER_W = N_W - GROUP_W;

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  input wire advance;
  output wire grant_valid;
  output wire [N_W-1:0] grant_idx;

  wire [GROUPS-1:0] tree_group_req;
  wire [GROUPS*MEMBER_W-1:0] tree_member_idx;
  wire [GROUP_W-1:0] tree_group_idx;
  // Only the index outputs of the arbiters are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N-1:0] tree_member_grant;
  wire [GROUPS-1:0] tree_group_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  genvar g;

  // Pick within each group
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      assign tree_group_req[g] = |req[g*MEMBERS+:MEMBERS];

      alb_rr_arb #(
          .N  (MEMBERS),
          .N_W(MEMBER_W)
      ) u_member (
          .clk      (clk),
          .rst_n    (rst_n),
          .req      (req[g*MEMBERS+:MEMBERS]),
          .advance  (advance && (tree_group_idx == g)),
          .grant    (tree_member_grant[g*MEMBERS+:MEMBERS]),
          .grant_idx(tree_member_idx[g*MEMBER_W+:MEMBER_W])
      );
    end
  endgenerate

  // Pick among groups with a request
  alb_rr_arb #(
      .N  (GROUPS),
      .N_W(GROUP_W)
  ) u_group (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (tree_group_req),
      .advance  (advance),
      .grant    (tree_group_grant),
      .grant_idx(tree_group_idx)
  );

  assign grant_valid = |tree_group_req;
  assign grant_idx   = {tree_group_idx, tree_member_idx[tree_group_idx*MEMBER_W+:MEMBER_W]};

endmodule
