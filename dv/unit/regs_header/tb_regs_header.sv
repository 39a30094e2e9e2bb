// Register header check

module tb_regs_header;

  // Constants of every width are compared as 64-bit values on purpose
  /* verilator lint_off WIDTHEXPAND */

`include "alb_params.vh"
`include "alb_fields.vh"
`include "alb_regs.vh"

  import "DPI-C" function int alb_hdr_lookup(
    input string name,
    output longint value
  );
  import "DPI-C" function int alb_hdr_total();
  import "DPI-C" function string alb_hdr_unchecked_name(input int index);
  import "DPI-C" function int alb_hdr_bits_selftest();

  int passed = 0;
  int failed = 0;

  // Compare one header value with the RTL value
  function automatic void check(input string name, input longint expected);
    longint got;
    if (alb_hdr_lookup(name, got) == 0) begin
      $display("FAIL %s: not in the C header table", name);
      failed++;
    end else if (got != expected) begin
      $display("FAIL %s: header 0x%0h, RTL 0x%0h", name, got, expected);
      failed++;
    end else begin
      passed++;
    end
  endfunction

  // Build a mask from an RTL bit range
  function automatic longint range_mask(input int lo, input int hi);
    longint ones;
    ones = (hi - lo + 1 >= 64) ? -64'sd1 : ((64'sd1 <<< (hi - lo + 1)) - 64'sd1);
    return ones <<< lo;
  endfunction

  // Check an RTL bit range against _SHIFT and _MASK
  function automatic void check_reg_field(input string name, input int lo, input int hi);
    check({name, "_SHIFT"}, lo);
    check({name, "_MASK"}, range_mask(lo, hi));
  endfunction

  // Check an RTL bit range against _LSB and _WIDTH
  function automatic void check_mem_field(input string name, input int lo, input int hi);
    check({name, "_LSB"}, lo);
    check({name, "_WIDTH"}, hi - lo + 1);
  endfunction

  initial begin
    string name;
    int total;

    $display("regs_header: register offsets");
    check("ALB_REG_ID", ALB_REG_ID);
    check("ALB_REG_CTRL", ALB_REG_CTRL);
    check("ALB_REG_STATUS", ALB_REG_STATUS);
    check("ALB_REG_CTX_BASE_LO", ALB_REG_CTX_BASE_LO);
    check("ALB_REG_CTX_BASE_HI", ALB_REG_CTX_BASE_HI);
    check("ALB_REG_CTX_NUM", ALB_REG_CTX_NUM);
    check("ALB_REG_CMDQ_BASE_LO", ALB_REG_CMDQ_BASE_LO);
    check("ALB_REG_CMDQ_BASE_HI", ALB_REG_CMDQ_BASE_HI);
    check("ALB_REG_CMDQ_LOG2", ALB_REG_CMDQ_LOG2);
    check("ALB_REG_CMDQ_HEAD", ALB_REG_CMDQ_HEAD);
    check("ALB_REG_CMDQ_TAIL", ALB_REG_CMDQ_TAIL);
    check("ALB_REG_CMDQ_CTRL", ALB_REG_CMDQ_CTRL);
    check("ALB_REG_CMDQ_STATUS", ALB_REG_CMDQ_STATUS);
    check("ALB_REG_FQ_BASE_LO", ALB_REG_FQ_BASE_LO);
    check("ALB_REG_FQ_BASE_HI", ALB_REG_FQ_BASE_HI);
    check("ALB_REG_FQ_LOG2", ALB_REG_FQ_LOG2);
    check("ALB_REG_FQ_HEAD", ALB_REG_FQ_HEAD);
    check("ALB_REG_FQ_TAIL", ALB_REG_FQ_TAIL);
    check("ALB_REG_FQ_CTRL", ALB_REG_FQ_CTRL);
    check("ALB_REG_FQ_STATUS", ALB_REG_FQ_STATUS);
    check("ALB_REG_IRQ_STATUS", ALB_REG_IRQ_STATUS);
    check("ALB_REG_IRQ_ENABLE", ALB_REG_IRQ_ENABLE);
    check("ALB_REG_CLIENT_EN", ALB_REG_CLIENT_EN);
    check("ALB_REG_CLIENT_CFG0", ALB_REG_CLIENT_CFG0);
    check("ALB_REG_CLIENT_CFG_STRIDE", ALB_REG_CLIENT_CFG_STRIDE);
    check("ALB_REG_PRQ_BASE_LO", ALB_REG_PRQ_BASE_LO);
    check("ALB_REG_PRQ_BASE_HI", ALB_REG_PRQ_BASE_HI);
    check("ALB_REG_PRQ_LOG2", ALB_REG_PRQ_LOG2);
    check("ALB_REG_PRQ_HEAD", ALB_REG_PRQ_HEAD);
    check("ALB_REG_PRQ_TAIL", ALB_REG_PRQ_TAIL);
    check("ALB_REG_PRQ_CTRL", ALB_REG_PRQ_CTRL);
    check("ALB_REG_PRQ_STATUS", ALB_REG_PRQ_STATUS);
    check("ALB_REG_PRQ_LIMIT", ALB_REG_PRQ_LIMIT);
    check("ALB_ID_VALUE", ALB_ID_VALUE);

    $display("regs_header: register fields");
    check_reg_field("ALB_CTRL_EN", ALB_CTRL_EN, ALB_CTRL_EN);
    check_reg_field("ALB_STATUS_BUSY", ALB_STATUS_BUSY, ALB_STATUS_BUSY);
    check_reg_field("ALB_STATUS_CMDQ_ERR", ALB_STATUS_CMDQ_ERR, ALB_STATUS_CMDQ_ERR);
    check_reg_field("ALB_STATUS_FQ_OVF", ALB_STATUS_FQ_OVF, ALB_STATUS_FQ_OVF);
    check_reg_field("ALB_STATUS_FQ_ERR", ALB_STATUS_FQ_ERR, ALB_STATUS_FQ_ERR);
    check_reg_field("ALB_STATUS_PRQ_OVF", ALB_STATUS_PRQ_OVF, ALB_STATUS_PRQ_OVF);
    check_reg_field("ALB_STATUS_PRQ_ERR", ALB_STATUS_PRQ_ERR, ALB_STATUS_PRQ_ERR);
    check("ALB_BASE_LO_MASK", ALB_BASE_LO_MASK);
    check("ALB_BASE_HI_MASK", ALB_BASE_HI_MASK);
    check("ALB_CTX_NUM_MASK", range_mask(0, ALB_CTX_NUM_W - 1));
    check("ALB_CTX_NUM_MAX", ALB_CTX_NUM_MAX);
    check("ALB_RING_LOG2_MASK", range_mask(0, ALB_RING_LOG2_W - 1));
    check("ALB_CMDQ_LOG2_MIN", ALB_CMDQ_LOG2_MIN);
    check("ALB_CMDQ_LOG2_MAX", ALB_CMDQ_LOG2_MAX);
    check("ALB_CMDQ_LOG2_RESET", ALB_CMDQ_LOG2_RESET);
    check("ALB_FQ_LOG2_MIN", ALB_FQ_LOG2_MIN);
    check("ALB_FQ_LOG2_MAX", ALB_FQ_LOG2_MAX);
    check("ALB_FQ_LOG2_RESET", ALB_FQ_LOG2_RESET);
    check("ALB_PRQ_LOG2_MIN", ALB_PRQ_LOG2_MIN);
    check("ALB_PRQ_LOG2_MAX", ALB_PRQ_LOG2_MAX);
    check("ALB_PRQ_LOG2_RESET", ALB_PRQ_LOG2_RESET);
    check("ALB_RING_INDEX_MASK", range_mask(0, ALB_RING_IDX_W - 1));
    check_reg_field("ALB_QCTRL_EN", ALB_QCTRL_EN, ALB_QCTRL_EN);
    check_reg_field("ALB_CMDQ_STATUS_ERR", ALB_CMDQ_STATUS_ERR, ALB_CMDQ_STATUS_ERR);
    check_reg_field("ALB_CMDQ_STATUS_BUSY", ALB_CMDQ_STATUS_BUSY, ALB_CMDQ_STATUS_BUSY);
    check_reg_field("ALB_CMDQ_STATUS_CODE", ALB_CMDQ_STATUS_CODE_LO, ALB_CMDQ_STATUS_CODE_HI);
    check("ALB_CMDQ_ERR_NONE", ALB_CMDQ_ERR_NONE);
    check("ALB_CMDQ_ERR_FETCH", ALB_CMDQ_ERR_FETCH);
    check("ALB_CMDQ_ERR_OPCODE", ALB_CMDQ_ERR_OPCODE);
    check("ALB_CMDQ_ERR_WRITE", ALB_CMDQ_ERR_WRITE);
    check_reg_field("ALB_FQ_STATUS_OVF", ALB_FQ_STATUS_OVF, ALB_FQ_STATUS_OVF);
    check_reg_field("ALB_FQ_STATUS_ERR", ALB_FQ_STATUS_ERR, ALB_FQ_STATUS_ERR);
    check_reg_field("ALB_PRQ_STATUS_BUSY", ALB_PRQ_STATUS_BUSY, ALB_PRQ_STATUS_BUSY);
    check("ALB_PRQ_LIMIT_MASK", range_mask(0, ALB_PRQ_LIMIT_W - 1));
    check("ALB_PRQ_LIMIT_RESET", ALB_PRQ_LIMIT_RESET);
    check("ALB_PRQ_LIMIT_MAX", ALB_PRQ_LIMIT_MAX);
    check_reg_field("ALB_IRQ_CMD", ALB_IRQ_CMD, ALB_IRQ_CMD);
    check_reg_field("ALB_IRQ_FAULT", ALB_IRQ_FAULT, ALB_IRQ_FAULT);
    check_reg_field("ALB_IRQ_ERROR", ALB_IRQ_ERROR, ALB_IRQ_ERROR);
    check_reg_field("ALB_IRQ_PRQ", ALB_IRQ_PRQ, ALB_IRQ_PRQ);
    check("ALB_CLIENT_EN_MASK", range_mask(0, ALB_NCLI - 1));
    check("ALB_CLIENT_EN_RESET", ALB_CLIENT_EN_RESET);
    check_reg_field("ALB_CCFG_LIMIT", ALB_CCFG_LIMIT_LO, ALB_CCFG_LIMIT_HI);
    check_reg_field("ALB_CCFG_WEIGHT", ALB_CCFG_WEIGHT_LO, ALB_CCFG_WEIGHT_HI);
    check("ALB_CCFG_LIMIT_RESET", ALB_CCFG_LIMIT_RESET);
    check("ALB_CCFG_WEIGHT_RESET", ALB_CCFG_WEIGHT_RESET);

    $display("regs_header: encodings");
    check("ALB_ACC_READ", ALB_ACC_READ);
    check("ALB_ACC_WRITE", ALB_ACC_WRITE);
    check("ALB_ACC_EXEC", ALB_ACC_EXEC);
    check("ALB_S1_BARE", ALB_S1_BARE);
    check("ALB_S1_SV39", ALB_S1_SV39);
    check("ALB_S1_SV48", ALB_S1_SV48);
    check("ALB_S1_SV57", ALB_S1_SV57);
    check("ALB_S1_HASHED", ALB_S1_HASHED);
    check("ALB_S2_BARE", ALB_S2_BARE);
    check("ALB_S2_SV39X4", ALB_S2_SV39X4);
    check("ALB_S2_SV48X4", ALB_S2_SV48X4);
    check("ALB_S2_SV57X4", ALB_S2_SV57X4);
    check("ALB_SIZE_4K", ALB_SIZE_4K);
    check("ALB_SIZE_64K", ALB_SIZE_64K);
    check("ALB_SIZE_2M", ALB_SIZE_2M);
    check("ALB_SIZE_1G", ALB_SIZE_1G);
    check("ALB_SIZE_512G", ALB_SIZE_512G);
    check("ALB_FAULT_NONE", ALB_FAULT_NONE);
    check("ALB_FAULT_PAGE", ALB_FAULT_PAGE);
    check("ALB_FAULT_GUEST_PAGE", ALB_FAULT_GUEST_PAGE);
    check("ALB_FAULT_ACCESS", ALB_FAULT_ACCESS);
    check("ALB_FAULT_CONTEXT", ALB_FAULT_CONTEXT);
    check("ALB_FAULT_HASH_CHAIN", ALB_FAULT_HASH_CHAIN);
    check("ALB_FAULT_DISABLED", ALB_FAULT_DISABLED);
    check("ALB_OP_INVAL", ALB_OP_INVAL);
    check("ALB_OP_SYNC", ALB_OP_SYNC);
    check("ALB_OP_RESUME", ALB_OP_RESUME);
    check("ALB_OP_STALL_TERM", ALB_OP_STALL_TERM);
    check("ALB_SCOPE_VA", ALB_SCOPE_VA);
    check("ALB_SCOPE_ASID", ALB_SCOPE_ASID);
    check("ALB_SCOPE_VMID", ALB_SCOPE_VMID);
    check("ALB_SCOPE_CTX", ALB_SCOPE_CTX);
    check("ALB_SCOPE_ALL", ALB_SCOPE_ALL);

    $display("regs_header: device-context entry");
    check("ALB_CTX_ENTRY_BYTES", ALB_CTX_ENTRY_BYTES);
    check_mem_field("ALB_CTX_V", ALB_CTX_V, ALB_CTX_V);
    check_mem_field("ALB_CTX_S1MODE", ALB_CTX_S1MODE_LO, ALB_CTX_S1MODE_HI);
    check_mem_field("ALB_CTX_S2MODE", ALB_CTX_S2MODE_LO, ALB_CTX_S2MODE_HI);
    check_mem_field("ALB_CTX_S1ADUE", ALB_CTX_S1ADUE, ALB_CTX_S1ADUE);
    check_mem_field("ALB_CTX_S2ADUE", ALB_CTX_S2ADUE, ALB_CTX_S2ADUE);
    check_mem_field("ALB_CTX_ASID", ALB_CTX_ASID_LO, ALB_CTX_ASID_HI);
    check_mem_field("ALB_CTX_VMID", ALB_CTX_VMID_LO, ALB_CTX_VMID_HI);
    check_mem_field("ALB_CTX_S1ROOT", ALB_CTX_S1ROOT_LO, ALB_CTX_S1ROOT_HI);
    check_mem_field("ALB_CTX_S2ROOT", ALB_CTX_S2ROOT_LO, ALB_CTX_S2ROOT_HI);
    check_mem_field("ALB_CTX_UMODE", ALB_CTX_UMODE, ALB_CTX_UMODE);
    check_mem_field("ALB_CTX_RSVD0", ALB_CTX_RSVD0, ALB_CTX_RSVD0);
    check_mem_field("ALB_CTX_HBASE", ALB_CTXB_B1 + ALB_CTX_HBASE_LO, ALB_CTXB_B1 + ALB_CTX_HBASE_HI);
    check_mem_field("ALB_CTX_HLOG2", ALB_CTXB_B1 + ALB_CTX_HLOG2_LO, ALB_CTXB_B1 + ALB_CTX_HLOG2_HI);
    check_mem_field("ALB_CTX_HBOUND", ALB_CTXB_B1 + ALB_CTX_HBOUND_LO,
                    ALB_CTXB_B1 + ALB_CTX_HBOUND_HI);
    check_mem_field("ALB_CTX_HNPROBE", ALB_CTXB_B1 + ALB_CTX_HNPROBE_LO,
                    ALB_CTXB_B1 + ALB_CTX_HNPROBE_HI);
    check_mem_field("ALB_CTX_HORDER", ALB_CTXB_B1 + ALB_CTX_HORDER_LO,
                    ALB_CTXB_B1 + ALB_CTX_HORDER_HI);
    check("ALB_CTX_HORDER_CODE_WIDTH",
          (ALB_CTX_HORDER_HI - ALB_CTX_HORDER_LO + 1) / ALB_HASH_PROBE_MAX);
    check_mem_field("ALB_CTX_STALL", ALB_CTXB_STALL, ALB_CTXB_STALL);

    $display("regs_header: hashed table");
    check("ALB_HASH_LOG2_MAX", ALB_HASH_LOG2_MAX);
    check("ALB_HASH_BOUND_MAX", ALB_HASH_BOUND_MAX);
    check("ALB_HASH_PROBE_MAX", ALB_HASH_PROBE_MAX);
    check("ALB_HBUCKET_BYTES", ALB_LINE_BYTES);
    check("ALB_HE_BYTES", ALB_HE_BITS / 8);
    check("ALB_HE_V_LSB", ALB_HE_V);
    check("ALB_HE_R_LSB", ALB_HE_R);
    check("ALB_HE_W_LSB", ALB_HE_W);
    check("ALB_HE_X_LSB", ALB_HE_X);
    check("ALB_HE_U_LSB", ALB_HE_U);
    check("ALB_HE_G_LSB", ALB_HE_G);
    check("ALB_HE_A_LSB", ALB_HE_A);
    check("ALB_HE_D_LSB", ALB_HE_D);
    check_mem_field("ALB_HE_SIZE", ALB_HE_SIZE_LO, ALB_HE_SIZE_HI);
    check("ALB_HE_RSVD0_LSB", ALB_HE_RSVD0);
    check_mem_field("ALB_HE_PPN", ALB_HE_PPN_LO, ALB_HE_PPN_HI);
    check_mem_field("ALB_HE_NEXT", ALB_HE_NEXT_LO, ALB_HE_NEXT_HI);
    check_mem_field("ALB_HE_CTXID", ALB_HE_CTXID_LO, ALB_HE_CTXID_HI);
    check_mem_field("ALB_HE_TAG", ALB_HE_TAG_LO, ALB_HE_TAG_HI);
    check_mem_field("ALB_HE_RSVD1", ALB_HE_RSVD1_LO, ALB_HE_RSVD1_HI);
    check_reg_field("ALB_HNEXT_IDX", ALB_HNEXT_IDX_LO, ALB_HNEXT_IDX_HI);
    check_reg_field("ALB_HNEXT_V", ALB_HNEXT_V, ALB_HNEXT_V);

    $display("regs_header: commands");
    check("ALB_CMD_BYTES", ALB_CMD_BYTES);
    check_mem_field("ALB_CMD_OP", ALB_CMD_OP_LO, ALB_CMD_OP_HI);
    check_mem_field("ALB_CMD_SCOPE", ALB_CMD_SCOPE_LO, ALB_CMD_SCOPE_HI);
    check_mem_field("ALB_CMD_CTXID", ALB_CMD_CTXID_LO, ALB_CMD_CTXID_HI);
    check_mem_field("ALB_CMD_ASID", ALB_CMD_ASID_LO, ALB_CMD_ASID_HI);
    check_mem_field("ALB_CMD_VMID", ALB_CMD_VMID_LO, ALB_CMD_VMID_HI);
    check_mem_field("ALB_CMD_VA", ALB_CMD_VA_LO, ALB_CMD_VA_HI);
    check("ALB_CMD_SYNC_WR_LSB", ALB_CMD_SYNC_WR);
    check("ALB_CMD_SYNC_IRQ_LSB", ALB_CMD_SYNC_IRQ);
    check_mem_field("ALB_CMD_SYNC_DATA", ALB_CMD_SYNC_DATA_LO, ALB_CMD_SYNC_DATA_HI);
    check_mem_field("ALB_CMD_SYNC_ADDR", ALB_CMD_SYNC_ADDR_LO, ALB_CMD_SYNC_ADDR_HI);
    check("ALB_CMD_RESUME_ABORT_LSB", ALB_CMD_RESUME_ABORT);
    check_mem_field("ALB_CMD_STAG", ALB_CMD_STAG_LO, ALB_CMD_STAG_HI);

    $display("regs_header: fault record");
    check("ALB_FREC_BYTES", ALB_FREC_BYTES);
    check_mem_field("ALB_FR_CAUSE", ALB_FR_CAUSE_LO, ALB_FR_CAUSE_HI);
    check_mem_field("ALB_FR_ACC", ALB_FR_ACC_LO, ALB_FR_ACC_HI);
    check_mem_field("ALB_FR_S2", ALB_FR_S2, ALB_FR_S2);
    check_mem_field("ALB_FR_PR", ALB_FR_PR, ALB_FR_PR);
    check_mem_field("ALB_FR_CLIENT", ALB_FR_CLIENT_LO, ALB_FR_CLIENT_HI);
    check_mem_field("ALB_FR_LEVEL", ALB_FR_LEVEL_LO, ALB_FR_LEVEL_HI);
    check_mem_field("ALB_FR_TAG", ALB_FR_TAG_LO, ALB_FR_TAG_HI);
    check_mem_field("ALB_FR_CTXID", ALB_FR_CTXID_LO, ALB_FR_CTXID_HI);
    check_mem_field("ALB_FR_STAG", ALB_FR_STAG_LO, ALB_FR_STAG_HI);
    check_mem_field("ALB_FR_VA", ALB_FR_VA_LO, ALB_FR_VA_HI);
    check_mem_field("ALB_FR_GPA", ALB_FR_GPA_LO, ALB_FR_GPA_HI);
    check_mem_field("ALB_FR_ADDR", ALB_FR_ADDR_LO, ALB_FR_ADDR_HI);

    $display("regs_header: field access macros");
    if (alb_hdr_bits_selftest() == 0) begin
      passed++;
    end else begin
      $display("FAIL ALB_BITS_GET and ALB_BITS_SET round trip");
      failed++;
    end

    // Every header value must have been compared with the RTL
    total = alb_hdr_total();
    for (int i = 0; i < total; i++) begin
      name = alb_hdr_unchecked_name(i);
      if (name != "") begin
        $display("FAIL %s: in the C header table but never compared", name);
        failed++;
      end
    end

    $display("regs_header: %0d checks passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "regs_header: header differs from the RTL register map");
    end
    $finish;
  end

endmodule
