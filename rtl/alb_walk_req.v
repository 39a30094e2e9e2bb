// Request fields of a walk

module alb_walk_req (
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
    start_canon,
    join_valid,
    join_acc,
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
    wk_noncanon,
    wk_older
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ACC_N = 3;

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
  input wire start_canon;
  input wire join_valid;
  input wire [ACC_N-1:0] join_acc;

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
  output reg wk_noncanon;
  output reg [ALB_WALK_N-1:0] wk_older;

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

endmodule
