// Hashed bucket compare and step checks

module alb_hash_step (
    hc_line,
    hc_va,
    hc_size,
    hc_ctxid,
    hc_hit,
    hc_sel,
    hc_entry,
    hc_rsvd,
    hc_next_v,
    hc_next_index,
    hs_err,
    hs_hit,
    hs_entry,
    hs_rsvd,
    hs_next_v,
    hs_next_index,
    hs_index,
    hs_seen,
    hs_count,
    hs_probe,
    hs_hbase,
    hs_hrun,
    hs_hlog2,
    hs_hbound,
    hs_hnprobe,
    hs_horder,
    hs_ctxid,
    hs_va,
    hs_acc,
    hs_umode,
    hs_adue,
    hs_next,
    hs_new_probe,
    hs_to_index,
    hs_to_addr,
    hs_leaf,
    hs_fault,
    hs_update,
    hs_new_perm,
    hs_pass,
    hs_ppn,
    hs_size
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam VA_TOP = 56;
  localparam ENTRY_N = 4;
  localparam NEXT_BYTE = 8;
  localparam SEEN_N = ALB_HASH_BOUND_MAX - 1;
  localparam COUNT_W = 4;
  localparam PROBE_W = 3;
  localparam LOG2_W = ALB_CTX_HLOG2_HI - ALB_CTX_HLOG2_LO + 1;
  localparam HORDER_W = ALB_CTX_HORDER_HI - ALB_CTX_HORDER_LO + 1;
  localparam ORDER_PAD_W = (1 << PROBE_W) * ALB_SIZE_W;
  localparam ACC_N = 3;
  localparam ACC_R = 0;
  localparam ACC_W = 1;
  localparam ACC_X = 2;

  // Bucket compare, at the line answer
  input wire [ALB_LINE_BITS-1:0] hc_line;
  // Only VA[56:12] is compared
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_VA_W-1:0] hc_va;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_SIZE_W-1:0] hc_size;
  input wire [ALB_CTXID_W-1:0] hc_ctxid;
  output reg hc_hit;
  output reg [1:0] hc_sel;
  output reg [ALB_PTE_W-1:0] hc_entry;
  output reg hc_rsvd;
  output wire hc_next_v;
  output wire [ALB_HASH_IDX_W-1:0] hc_next_index;

  // Step checks, at the check stage
  input wire hs_err;
  input wire hs_hit;
  input wire [ALB_PTE_W-1:0] hs_entry;
  input wire hs_rsvd;
  input wire hs_next_v;
  input wire [ALB_HASH_IDX_W-1:0] hs_next_index;
  input wire [ALB_HASH_IDX_W-1:0] hs_index;
  input wire [SEEN_N*ALB_HASH_IDX_W-1:0] hs_seen;
  input wire [COUNT_W-1:0] hs_count;
  input wire [PROBE_W-1:0] hs_probe;
  input wire [ALB_PPN_W-1:0] hs_hbase;
  input wire [ALB_PPN_W-ALB_HASH_IDX_W+5:0] hs_hrun;
  input wire [LOG2_W-1:0] hs_hlog2;
  input wire [COUNT_W-1:0] hs_hbound;
  input wire [PROBE_W-1:0] hs_hnprobe;
  input wire [HORDER_W-1:0] hs_horder;
  input wire [ALB_CTXID_W-1:0] hs_ctxid;
  // Only VA[56:12] feeds the fold and the page
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_VA_W-1:0] hs_va;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ACC_N-1:0] hs_acc;
  input wire hs_umode;
  input wire hs_adue;
  output wire hs_next;
  output wire hs_new_probe;
  output wire [ALB_HASH_IDX_W-1:0] hs_to_index;
  output wire [ALB_PA_W-1:0] hs_to_addr;
  output wire hs_leaf;
  output reg [ALB_FAULT_W-1:0] hs_fault;
  output wire hs_update;
  output wire [ALB_PERM_W-1:0] hs_new_perm;
  output wire hs_pass;
  output reg [ALB_PPN_W-1:0] hs_ppn;
  output wire [ALB_SIZE_W-1:0] hs_size;

  reg [ALB_HASH_TAG_W-1:0] hc_vpn;
  wire [ENTRY_N-1:0] hc_match;
  wire [ALB_HNEXT_W-1:0] hc_pointer;
  integer e;
  integer s;
  genvar g;

  // Select VA[56:shift] for the probed size
  always @(*) begin
    case (hc_size)
      ALB_SIZE_4K: hc_vpn = hc_va[VA_TOP:12];
      ALB_SIZE_64K: hc_vpn = {4'd0, hc_va[VA_TOP:16]};
      ALB_SIZE_2M: hc_vpn = {9'd0, hc_va[VA_TOP:21]};
      ALB_SIZE_1G: hc_vpn = {18'd0, hc_va[VA_TOP:30]};
      default: hc_vpn = {27'd0, hc_va[VA_TOP:39]};
    endcase
  end

  // Compare the four entry tags
  generate
    for (g = 0; g < ENTRY_N; g = g + 1) begin : g_entry
      assign hc_match[g] = hc_line[g*ALB_HE_BITS+ALB_HE_V] &&
          (hc_line[g*ALB_HE_BITS+ALB_HE_SIZE_LO+:ALB_SIZE_W] == hc_size) &&
          (hc_line[g*ALB_HE_BITS+ALB_HE_CTXID_LO+:ALB_CTXID_W] == hc_ctxid) &&
          (hc_line[g*ALB_HE_BITS+ALB_HE_TAG_LO+:ALB_HASH_TAG_W] == hc_vpn);
      assign hc_pointer[g*NEXT_BYTE+:NEXT_BYTE] = hc_line[g*ALB_HE_BITS+ALB_HE_NEXT_LO+:NEXT_BYTE];
    end
  endgenerate

  // Take the lowest hit entry
  always @(*) begin
    hc_hit = 1'b0;
    hc_sel = 2'd0;
    for (e = ENTRY_N - 1; e >= 0; e = e - 1) begin
      if (hc_match[e]) begin
        hc_hit = 1'b1;
        hc_sel = e[1:0];
      end
    end
    hc_entry = hc_line[hc_sel*ALB_HE_BITS+:ALB_PTE_W];
    hc_rsvd  = hc_line[hc_sel*ALB_HE_BITS+ALB_HE_RSVD1_LO+:3] != 3'd0;
  end

  // Gather the overflow pointer from the NEXT bytes
  assign hc_next_v = hc_pointer[ALB_HNEXT_V];
  assign hc_next_index = hc_pointer[ALB_HNEXT_IDX_HI:ALB_HNEXT_IDX_LO];

  // Bound the chain and catch an index already read in this probe
  reg chain_seen;
  wire chain_over;
  wire chain_fault;
  wire probe_more;
  wire [PROBE_W-1:0] probe_next;
  wire [ALB_SIZE_W-1:0] probe_next_size;
  wire [ALB_HASH_IDX_W-1:0] probe_index;
  wire [ORDER_PAD_W-1:0] probe_order;

  always @(*) begin
    chain_seen = (hs_next_index == hs_index);
    for (s = 0; s < SEEN_N; s = s + 1) begin
      if ((s < hs_count) && (hs_seen[s*ALB_HASH_IDX_W+:ALB_HASH_IDX_W] == hs_next_index)) begin
        chain_seen = 1'b1;
      end
    end
  end
  assign chain_over = (hs_count + 1'b1) >= hs_hbound;
  assign chain_fault = !hs_err && !hs_hit && hs_next_v && (chain_over || chain_seen);

  // Move to the next size when the chain ends without a hit
  assign probe_next = hs_probe + 1'b1;
  assign probe_more = probe_next < hs_hnprobe;
  assign probe_order = {{(ORDER_PAD_W - HORDER_W) {1'b0}}, hs_horder};
  assign probe_next_size = probe_order[probe_next*ALB_SIZE_W+:ALB_SIZE_W];

  alb_hash_fold u_fold (
      .hf_va   (hs_va),
      .hf_size (probe_next_size),
      .hf_ctxid(hs_ctxid),
      .hf_log2 (hs_hlog2),
      .hf_index(probe_index)
  );

  assign hs_new_probe = !hs_err && !hs_hit && !hs_next_v && probe_more;
  assign hs_next = hs_new_probe || (!hs_err && !hs_hit && hs_next_v && !chain_over && !chain_seen);
  assign hs_to_index = hs_new_probe ? probe_index : hs_next_index;

  // Place the bucket at HBASE * 4096 + 64 * index. The index adds to the low 18 bits of the base,
  // and its carry flips each upper bit of the base whose lower upper bits are all set, a run that
  // the walk's registers keep beside the base, so that the late index reaches each upper bit
  // through one gate rather than a carry chain.
  localparam IDX_HI_W = ALB_HASH_IDX_W - 6;
  localparam BASE_HI_W = ALB_PPN_W - IDX_HI_W;

  wire [IDX_HI_W:0] to_low;

  assign to_low = {1'b0, hs_hbase[IDX_HI_W-1:0]} + {1'b0, hs_to_index[ALB_HASH_IDX_W-1:6]};
  assign hs_to_addr = {hs_hbase[ALB_PPN_W-1:IDX_HI_W] ^ (hs_hrun & {BASE_HI_W{to_low[IDX_HI_W]}}),
                       to_low[IDX_HI_W-1:0], hs_to_index[5:0], 6'd0};

  // Check the hit entry as a leaf
  wire ent_r;
  wire ent_w;
  wire ent_x;
  wire ent_u;
  wire ent_a;
  wire ent_d;
  wire [ALB_PPN_W-1:0] ent_ppn;
  wire [ALB_SIZE_W-1:0] ent_size;
  reg misaligned;
  wire entry_bad;

  assign ent_r = hs_entry[ALB_HE_R];
  assign ent_w = hs_entry[ALB_HE_W];
  assign ent_x = hs_entry[ALB_HE_X];
  assign ent_u = hs_entry[ALB_HE_U];
  assign ent_a = hs_entry[ALB_HE_A];
  assign ent_d = hs_entry[ALB_HE_D];
  assign ent_ppn = hs_entry[ALB_HE_PPN_HI:ALB_HE_PPN_LO];
  assign ent_size = hs_entry[ALB_HE_SIZE_HI:ALB_HE_SIZE_LO];

  always @(*) begin
    case (ent_size)
      ALB_SIZE_64K: misaligned = (ent_ppn[3:0] != 0);
      ALB_SIZE_2M: misaligned = (ent_ppn[8:0] != 0);
      ALB_SIZE_1G: misaligned = (ent_ppn[17:0] != 0);
      ALB_SIZE_512G: misaligned = (ent_ppn[26:0] != 0);
      default: misaligned = 1'b0;
    endcase
  end
  assign entry_bad = (ent_w && !ent_r) || hs_entry[ALB_HE_RSVD0] || hs_rsvd || misaligned;
  assign hs_leaf = !hs_err && hs_hit && !entry_bad;
  assign hs_size = hs_leaf ? ent_size : ALB_SIZE_4K;

  // Classify the fault
  always @(*) begin
    if (hs_err) begin
      hs_fault = ALB_FAULT_ACCESS;
    end else if (hs_leaf || hs_next) begin
      hs_fault = ALB_FAULT_NONE;
    end else if (chain_fault) begin
      hs_fault = ALB_FAULT_HASH_CHAIN;
    end else begin
      hs_fault = ALB_FAULT_PAGE;
    end
  end

  // Decide the A/D update from the attached accesses that pass
  wire user_ok;
  wire pass_r;
  wire pass_w;
  wire pass_x;
  wire pass_any;
  wire [ALB_PERM_W-1:0] perm_set;

  assign user_ok = (ent_u == hs_umode);
  assign pass_r = hs_acc[ACC_R] && ent_r && user_ok;
  assign pass_w = hs_acc[ACC_W] && ent_w && user_ok;
  assign pass_x = hs_acc[ACC_X] && ent_x && user_ok;
  assign pass_any = pass_r || pass_w || pass_x;
  assign perm_set = ({{(ALB_PERM_W - 1) {1'b0}}, pass_any} << ALB_HE_A) |
                    ({{(ALB_PERM_W - 1) {1'b0}}, pass_w} << ALB_HE_D);
  assign hs_update = hs_leaf && hs_adue && ((pass_any && !ent_a) || (pass_w && !ent_d));
  assign hs_pass = pass_any;
  assign hs_new_perm = hs_leaf ? (hs_entry[ALB_PERM_W-1:0] | (hs_adue ? perm_set : 0)) : 0;

  // Add the VA bits below the page size
  always @(*) begin
    hs_ppn = {ALB_PPN_W{1'b0}};
    if (hs_leaf) begin
      case (ent_size)
        ALB_SIZE_64K: hs_ppn = {ent_ppn[ALB_PPN_W-1:4], hs_va[15:12]};
        ALB_SIZE_2M: hs_ppn = {ent_ppn[ALB_PPN_W-1:9], hs_va[20:12]};
        ALB_SIZE_1G: hs_ppn = {ent_ppn[ALB_PPN_W-1:18], hs_va[29:12]};
        ALB_SIZE_512G: hs_ppn = {ent_ppn[ALB_PPN_W-1:27], hs_va[38:12]};
        default: hs_ppn = ent_ppn;
      endcase
    end
  end

endmodule
