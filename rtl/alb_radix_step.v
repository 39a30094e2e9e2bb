// Radix step checks

module alb_radix_step (
    rs_pte,
    rs_err,
    rs_level,
    rs_va,
    rs_acc,
    rs_umode,
    rs_adue,
    rs_stage2,
    rs_table,
    rs_next,
    rs_leaf,
    rs_fault,
    rs_update,
    rs_new_perm,
    rs_ppn,
    rs_size,
    rs_next_level,
    rs_next_addr,
    rs_fill_part,
    rs_pass,
    rs_recov,
    cn_va,
    cn_mode,
    cn_ok
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam VPN_PART_W = 9;
  localparam ACC_N = 3;
  localparam ACC_R = 0;
  localparam ACC_W = 1;
  localparam ACC_X = 2;
  localparam LEVEL_TOP = 3'd4;

  input wire [ALB_PTE_W-1:0] rs_pte;
  input wire rs_err;
  input wire [ALB_LEVEL_W-1:0] rs_level;
  // Only the VPN bits below the leaf are used, and the canonical check uses the upper bits
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_VA_W-1:0] rs_va;
  input wire [ACC_N-1:0] rs_acc;
  input wire rs_umode;
  input wire rs_adue;
  input wire rs_stage2;
  input wire rs_table;
  output wire rs_next;
  output wire rs_leaf;
  output reg [ALB_FAULT_W-1:0] rs_fault;
  output wire rs_update;
  output wire [ALB_PERM_W-1:0] rs_new_perm;
  output reg [ALB_PPN_W-1:0] rs_ppn;
  output reg [ALB_SIZE_W-1:0] rs_size;
  output wire [ALB_LEVEL_W-1:0] rs_next_level;
  output wire [ALB_PA_W-1:0] rs_next_addr;
  output reg [ALB_WC_PART_W-1:0] rs_fill_part;
  output wire rs_pass;
  output wire rs_recov;
  input wire [ALB_VA_W-1:0] cn_va;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_S1MODE_W-1:0] cn_mode;
  output reg cn_ok;

  wire pte_v;
  wire pte_r;
  wire pte_w;
  wire pte_x;
  wire pte_u;
  wire pte_a;
  wire pte_d;
  wire pte_n;
  wire [ALB_PPN_W-1:0] pte_ppn;
  wire rsvd_bad;
  wire pointer;
  wire pointer_bad;
  wire leaf_bad;
  wire leaf_form;
  wire table_bad;
  reg misaligned;
  wire napot;
  wire napot_bad;
  wire user_ok;
  wire pass_r;
  wire pass_w;
  wire pass_x;
  wire pass_any;
  wire [ALB_PERM_W-1:0] perm_set;
  reg [VPN_PART_W-1:0] next_vpn;

  // Split the PTE
  assign pte_v = rs_pte[ALB_PTE_V];
  assign pte_r = rs_pte[ALB_PTE_R];
  assign pte_w = rs_pte[ALB_PTE_WRITE];
  assign pte_x = rs_pte[ALB_PTE_X];
  assign pte_u = rs_pte[ALB_PTE_U];
  assign pte_a = rs_pte[ALB_PTE_A];
  assign pte_d = rs_pte[ALB_PTE_D];
  assign pte_n = rs_pte[ALB_PTE_N];
  assign pte_ppn = rs_pte[ALB_PTE_PPN_HI:ALB_PTE_PPN_LO];

  // Check fields common to both kinds
  assign rsvd_bad = (rs_pte[ALB_PTE_RSVD_HI:ALB_PTE_RSVD_LO] != 0) ||
                    (rs_pte[ALB_PTE_PBMT_HI:ALB_PTE_PBMT_LO] != 0);
  assign pointer = pte_v && !pte_r && !pte_w && !pte_x;
  assign pointer_bad = pte_a || pte_d || pte_u || pte_n || (rs_level == 0);

  // Check superpage alignment and Svnapot encoding
  always @(*) begin
    case (rs_level)
      3'd1: misaligned = (pte_ppn[VPN_PART_W-1:0] != 0);
      3'd2: misaligned = (pte_ppn[2*VPN_PART_W-1:0] != 0);
      3'd3: misaligned = (pte_ppn[3*VPN_PART_W-1:0] != 0);
      default: misaligned = 1'b0;
    endcase
  end
  assign napot = pte_n && (rs_level == 0) && (pte_ppn[3:0] == 4'b1000);
  assign napot_bad = pte_n && !napot;
  assign leaf_bad = (pte_w && !pte_r) || (rs_level == LEVEL_TOP) || misaligned || napot_bad;

  assign rs_next = !rs_err && pointer && !rsvd_bad && !pointer_bad;
  assign leaf_form = !rs_err && pte_v && !pointer && !rsvd_bad && !leaf_bad;

  // A second-stage leaf of a guest table must allow the read and carry A, or get it by update
  assign table_bad = rs_table && !(pass_r && (pte_a || rs_adue));
  assign rs_leaf = leaf_form && !table_bad;

  // Classify the fault, a guest-page fault in the second stage
  always @(*) begin
    if (rs_err) begin
      rs_fault = ALB_FAULT_ACCESS;
    end else if (rs_next || rs_leaf) begin
      rs_fault = ALB_FAULT_NONE;
    end else if (rs_stage2) begin
      rs_fault = ALB_FAULT_GUEST_PAGE;
    end else begin
      rs_fault = ALB_FAULT_PAGE;
    end
  end

  // Mark a fault that software can fix by mapping the page: V clear, or a well-formed guest
  // table leaf that refuses the read or lacks A with update off
  assign rs_recov = !rs_err && (!pte_v || (leaf_form && table_bad));

  // Decide the A/D update from the attached accesses that pass; the second stage needs U
  assign user_ok = rs_stage2 ? pte_u : (pte_u == rs_umode);
  assign pass_r = rs_acc[ACC_R] && pte_r && user_ok;
  assign pass_w = rs_acc[ACC_W] && pte_w && user_ok;
  assign pass_x = rs_acc[ACC_X] && pte_x && user_ok;
  assign pass_any = pass_r || pass_w || pass_x;
  assign perm_set = ({{(ALB_PERM_W - 1) {1'b0}}, pass_any} << ALB_PTE_A) |
                    ({{(ALB_PERM_W - 1) {1'b0}}, pass_w} << ALB_PTE_D);
  assign rs_pass = pass_any;
  assign rs_update = rs_leaf && rs_adue && ((pass_any && !pte_a) || (pass_w && !pte_d));
  assign rs_new_perm = rs_leaf ? (rs_pte[ALB_PERM_W-1:0] | (rs_adue ? perm_set : 0)) : 0;

  // Form the 4 KiB page of the VA and the leaf size
  always @(*) begin
    rs_ppn  = 0;
    rs_size = ALB_SIZE_4K;
    if (rs_leaf) begin
      case (rs_level)
        3'd0: begin
          if (napot) begin
            rs_ppn  = {pte_ppn[ALB_PPN_W-1:4], rs_va[ALB_PAGE_SHIFT+:4]};
            rs_size = ALB_SIZE_64K;
          end else begin
            rs_ppn  = pte_ppn;
            rs_size = ALB_SIZE_4K;
          end
        end
        3'd1: begin
          rs_ppn  = {pte_ppn[ALB_PPN_W-1:VPN_PART_W], rs_va[ALB_PAGE_SHIFT+:VPN_PART_W]};
          rs_size = ALB_SIZE_2M;
        end
        3'd2: begin
          rs_ppn  = {pte_ppn[ALB_PPN_W-1:2*VPN_PART_W], rs_va[ALB_PAGE_SHIFT+:2*VPN_PART_W]};
          rs_size = ALB_SIZE_1G;
        end
        default: begin
          rs_ppn  = {pte_ppn[ALB_PPN_W-1:3*VPN_PART_W], rs_va[ALB_PAGE_SHIFT+:3*VPN_PART_W]};
          rs_size = ALB_SIZE_512G;
        end
      endcase
    end
  end

  // Form the next PTE address by concatenation
  assign rs_next_level = rs_level - 1'b1;
  always @(*) begin
    case (rs_level)
      3'd1: next_vpn = rs_va[ALB_PAGE_SHIFT+:VPN_PART_W];
      3'd2: next_vpn = rs_va[ALB_PAGE_SHIFT+VPN_PART_W+:VPN_PART_W];
      3'd3: next_vpn = rs_va[ALB_PAGE_SHIFT+2*VPN_PART_W+:VPN_PART_W];
      default: next_vpn = rs_va[ALB_PAGE_SHIFT+3*VPN_PART_W+:VPN_PART_W];
    endcase
  end
  assign rs_next_addr = {pte_ppn, next_vpn, 3'b000};

  // Pick the walk-cache partition of the pointer
  always @(*) begin
    case ({rs_stage2, rs_level})
      4'b0100: rs_fill_part = ALB_WCP_S1_L3;
      4'b0011: rs_fill_part = ALB_WCP_S1_L2;
      4'b0010: rs_fill_part = ALB_WCP_S1_L1;
      4'b1100: rs_fill_part = ALB_WCP_S2_L32;
      4'b1011: rs_fill_part = ALB_WCP_S2_L32;
      4'b1010: rs_fill_part = ALB_WCP_S2_L1;
      4'b1001: rs_fill_part = ALB_WCP_S2_L0;
      default: rs_fill_part = ALB_WCP_S1_L0;
    endcase
  end

  // Check the VA is canonical for the mode
  always @(*) begin
    case (cn_mode)
      ALB_S1_BARE: cn_ok = 1'b1;
      ALB_S1_SV39:
      cn_ok = (cn_va[ALB_VA_W-1:38] == {26{1'b0}}) || (cn_va[ALB_VA_W-1:38] == {26{1'b1}});
      ALB_S1_SV48:
      cn_ok = (cn_va[ALB_VA_W-1:47] == {17{1'b0}}) || (cn_va[ALB_VA_W-1:47] == {17{1'b1}});
      default: cn_ok = (cn_va[ALB_VA_W-1:56] == {8{1'b0}}) || (cn_va[ALB_VA_W-1:56] == {8{1'b1}});
    endcase
  end

endmodule
