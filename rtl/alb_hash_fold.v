// Hashed bucket index fold

module alb_hash_fold (
    hf_va,
    hf_size,
    hf_ctxid,
    hf_log2,
    hf_index
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam VA_TOP = 56;
  localparam LOG2_W = ALB_CTX_HLOG2_HI - ALB_CTX_HLOG2_LO + 1;

  // Only VA[56:12] takes part in the fold
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_VA_W-1:0] hf_va;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_SIZE_W-1:0] hf_size;
  input wire [ALB_CTXID_W-1:0] hf_ctxid;
  input wire [LOG2_W-1:0] hf_log2;
  output reg [ALB_HASH_IDX_W-1:0] hf_index;

  reg [ALB_HASH_TAG_W-1:0] hf_vpn;
  wire [ALB_HASH_TAG_W-1:0] hf_key;
  wire [ALB_HASH_LOG2_MAX*ALB_HASH_IDX_W-1:0] hf_fold_all;

  integer k;
  genvar gk;
  genvar gj;

  // Mark the key bits that land on index bit j for a chunk width of k
  function [ALB_HASH_TAG_W-1:0] chunk_mask;
    input integer width;
    input integer bit_pos;
    integer b;
    begin
      chunk_mask = {ALB_HASH_TAG_W{1'b0}};
      for (b = 0; b < ALB_HASH_TAG_W; b = b + 1) begin
        if ((b % width) == bit_pos) begin
          chunk_mask[b] = 1'b1;
        end
      end
    end
  endfunction

  // Select VA[56:shift] for the probed size
  always @(*) begin
    case (hf_size)
      ALB_SIZE_4K: hf_vpn = hf_va[VA_TOP:12];
      ALB_SIZE_64K: hf_vpn = {4'd0, hf_va[VA_TOP:16]};
      ALB_SIZE_2M: hf_vpn = {9'd0, hf_va[VA_TOP:21]};
      ALB_SIZE_1G: hf_vpn = {18'd0, hf_va[VA_TOP:30]};
      default: hf_vpn = {27'd0, hf_va[VA_TOP:39]};
    endcase
  end

  // Fold the VPN and the context ID together, because the fold is linear in XOR
  assign hf_key = hf_vpn ^ {{(ALB_HASH_TAG_W - ALB_CTXID_W) {1'b0}}, hf_ctxid};

  // Build one fixed fold per chunk width
  generate
    for (gk = 1; gk <= ALB_HASH_LOG2_MAX; gk = gk + 1) begin : g_width
      for (gj = 0; gj < ALB_HASH_IDX_W; gj = gj + 1) begin : g_bit
        if (gj < gk) begin : g_used
          localparam [ALB_HASH_TAG_W-1:0] MASK = chunk_mask(gk, gj);
          assign hf_fold_all[(gk-1)*ALB_HASH_IDX_W+gj] = ^(hf_key & MASK);
        end else begin : g_zero
          assign hf_fold_all[(gk-1)*ALB_HASH_IDX_W+gj] = 1'b0;
        end
      end
    end
  endgenerate

  // Pick the fold of the table's width; a width of 0 gives index 0
  always @(*) begin
    hf_index = {ALB_HASH_IDX_W{1'b0}};
    for (k = 1; k <= ALB_HASH_LOG2_MAX; k = k + 1) begin
      if (hf_log2 == k[LOG2_W-1:0]) begin
        hf_index = hf_index | hf_fold_all[(k-1)*ALB_HASH_IDX_W+:ALB_HASH_IDX_W];
      end
    end
  end

endmodule
