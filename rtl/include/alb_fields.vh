// Alberta-PTW field layouts and encodings

// Access types
localparam ALB_ACC_READ = 2'd0;
localparam ALB_ACC_WRITE = 2'd1;
localparam ALB_ACC_EXEC = 2'd2;

// First-stage modes
localparam ALB_S1MODE_W = 3;
localparam ALB_S1_BARE = 3'd0;
localparam ALB_S1_SV39 = 3'd1;
localparam ALB_S1_SV48 = 3'd2;
localparam ALB_S1_SV57 = 3'd3;
localparam ALB_S1_HASHED = 3'd4;

// Second-stage modes
localparam ALB_S2MODE_W = 2;
localparam ALB_S2_BARE = 2'd0;
localparam ALB_S2_SV39X4 = 2'd1;
localparam ALB_S2_SV48X4 = 2'd2;
localparam ALB_S2_SV57X4 = 2'd3;

// Page sizes
localparam ALB_SIZE_4K = 3'd0;
localparam ALB_SIZE_64K = 3'd1;
localparam ALB_SIZE_2M = 3'd2;
localparam ALB_SIZE_1G = 3'd3;
localparam ALB_SIZE_512G = 3'd4;

// Fault causes
localparam ALB_FAULT_NONE = 4'd0;
localparam ALB_FAULT_PAGE = 4'd1;
localparam ALB_FAULT_GUEST_PAGE = 4'd2;
localparam ALB_FAULT_ACCESS = 4'd3;
localparam ALB_FAULT_CONTEXT = 4'd4;
localparam ALB_FAULT_HASH_CHAIN = 4'd5;
localparam ALB_FAULT_DISABLED = 4'd6;

// PTE bits
localparam ALB_PTE_V = 0;
localparam ALB_PTE_R = 1;
localparam ALB_PTE_WRITE = 2;
localparam ALB_PTE_X = 3;
localparam ALB_PTE_U = 4;
localparam ALB_PTE_G = 5;
localparam ALB_PTE_A = 6;
localparam ALB_PTE_D = 7;
localparam ALB_PTE_RSW_LO = 8;
localparam ALB_PTE_RSW_HI = 9;
localparam ALB_PTE_PPN_LO = 10;
localparam ALB_PTE_PPN_HI = 53;
localparam ALB_PTE_RSVD_LO = 54;
localparam ALB_PTE_RSVD_HI = 60;
localparam ALB_PTE_PBMT_LO = 61;
localparam ALB_PTE_PBMT_HI = 62;
localparam ALB_PTE_N = 63;

// Device-context entry, beat 0 (bytes 0 to 15, fetched first)
localparam ALB_CTX_ENTRY_BYTES = 64;
localparam ALB_CTX_V = 0;
localparam ALB_CTX_S1MODE_LO = 1;
localparam ALB_CTX_S1MODE_HI = 3;
localparam ALB_CTX_S2MODE_LO = 4;
localparam ALB_CTX_S2MODE_HI = 5;
localparam ALB_CTX_S1ADUE = 6;
localparam ALB_CTX_S2ADUE = 7;
localparam ALB_CTX_ASID_LO = 8;
localparam ALB_CTX_ASID_HI = 23;
localparam ALB_CTX_VMID_LO = 24;
localparam ALB_CTX_VMID_HI = 37;
localparam ALB_CTX_S1ROOT_LO = 38;
localparam ALB_CTX_S1ROOT_HI = 81;
localparam ALB_CTX_S2ROOT_LO = 82;
localparam ALB_CTX_S2ROOT_HI = 125;
localparam ALB_CTX_UMODE = 126;
localparam ALB_CTX_RSVD0 = 127;

// Device-context entry, beat 1 (bytes 16 to 31), bit positions within the beat
localparam ALB_CTX_HBASE_LO = 0;
localparam ALB_CTX_HBASE_HI = 43;
localparam ALB_CTX_HLOG2_LO = 44;
localparam ALB_CTX_HLOG2_HI = 48;
localparam ALB_CTX_HBOUND_LO = 49;
localparam ALB_CTX_HBOUND_HI = 52;
localparam ALB_CTX_HNPROBE_LO = 53;
localparam ALB_CTX_HNPROBE_HI = 55;
localparam ALB_CTX_HORDER_LO = 56;
localparam ALB_CTX_HORDER_HI = 70;
localparam ALB_CTX_STALL = 71;
localparam ALB_CTX_B1_USED_W = 72;

// Context bundle passed between units: {beat 1 [71:0], beat 0 [127:0]}
localparam ALB_CTXB_W = 200;
localparam ALB_CTXB_B1 = 128;
localparam ALB_CTXB_STALL = ALB_CTXB_B1 + ALB_CTX_STALL;

// Hashed table entry (16 bytes, four to a 64-byte bucket)
localparam ALB_HE_BITS = 128;
localparam ALB_HE_V = 0;
localparam ALB_HE_R = 1;
localparam ALB_HE_W = 2;
localparam ALB_HE_X = 3;
localparam ALB_HE_U = 4;
localparam ALB_HE_G = 5;
localparam ALB_HE_A = 6;
localparam ALB_HE_D = 7;
localparam ALB_HE_SIZE_LO = 8;
localparam ALB_HE_SIZE_HI = 10;
localparam ALB_HE_RSVD0 = 11;
localparam ALB_HE_PPN_LO = 12;
localparam ALB_HE_PPN_HI = 55;
localparam ALB_HE_NEXT_LO = 56;
localparam ALB_HE_NEXT_HI = 63;
localparam ALB_HE_CTXID_LO = 64;
localparam ALB_HE_CTXID_HI = 79;
localparam ALB_HE_TAG_LO = 80;
localparam ALB_HE_TAG_HI = 124;
localparam ALB_HE_RSVD1_LO = 125;
localparam ALB_HE_RSVD1_HI = 127;

// Overflow pointer, gathered from the NEXT byte of entries 0 to 3 (entry 0 holds bits 7:0)
localparam ALB_HNEXT_W = 32;
localparam ALB_HNEXT_IDX_LO = 0;
localparam ALB_HNEXT_IDX_HI = 23;
localparam ALB_HNEXT_V = 31;

// Command (16 bytes)
localparam ALB_CMD_OP_LO = 0;
localparam ALB_CMD_OP_HI = 7;
localparam ALB_CMD_SCOPE_LO = 8;
localparam ALB_CMD_SCOPE_HI = 10;
localparam ALB_CMD_CTXID_LO = 16;
localparam ALB_CMD_CTXID_HI = 31;
localparam ALB_CMD_ASID_LO = 32;
localparam ALB_CMD_ASID_HI = 47;
localparam ALB_CMD_VMID_LO = 48;
localparam ALB_CMD_VMID_HI = 61;
localparam ALB_CMD_VA_LO = 64;
localparam ALB_CMD_VA_HI = 127;
localparam ALB_CMD_SYNC_WR = 8;
localparam ALB_CMD_SYNC_IRQ = 9;
localparam ALB_CMD_SYNC_DATA_LO = 32;
localparam ALB_CMD_SYNC_DATA_HI = 63;
localparam ALB_CMD_SYNC_ADDR_LO = 64;
localparam ALB_CMD_SYNC_ADDR_HI = 127;
localparam ALB_CMD_RESUME_ABORT = 8;
localparam ALB_CMD_STAG_LO = 32;
localparam ALB_CMD_STAG_HI = 45;

// Command opcodes
localparam ALB_OP_W = 8;
localparam ALB_OP_INVAL = 8'h01;
localparam ALB_OP_SYNC = 8'h02;
localparam ALB_OP_RESUME = 8'h03;
localparam ALB_OP_STALL_TERM = 8'h04;

// Releases of stalled entries by command
localparam ALB_REL_RETRY = 2'd0;
localparam ALB_REL_ABORT = 2'd1;
localparam ALB_REL_TERM = 2'd2;

// INVAL scopes, also the shootdown kind
localparam ALB_SCOPE_W = 3;
localparam ALB_SCOPE_VA = 3'd0;
localparam ALB_SCOPE_ASID = 3'd1;
localparam ALB_SCOPE_VMID = 3'd2;
localparam ALB_SCOPE_CTX = 3'd3;
localparam ALB_SCOPE_ALL = 3'd4;

// Fault record (32 bytes)
localparam ALB_FR_CAUSE_LO = 0;
localparam ALB_FR_CAUSE_HI = 3;
localparam ALB_FR_ACC_LO = 4;
localparam ALB_FR_ACC_HI = 5;
localparam ALB_FR_S2 = 6;
localparam ALB_FR_PR = 7;
localparam ALB_FR_CLIENT_LO = 8;
localparam ALB_FR_CLIENT_HI = 11;
localparam ALB_FR_LEVEL_LO = 12;
localparam ALB_FR_LEVEL_HI = 14;
localparam ALB_FR_TAG_LO = 16;
localparam ALB_FR_TAG_HI = 23;
localparam ALB_FR_CTXID_LO = 32;
localparam ALB_FR_CTXID_HI = 47;
localparam ALB_FR_STAG_LO = 48;
localparam ALB_FR_STAG_HI = 61;
localparam ALB_FR_VA_LO = 64;
localparam ALB_FR_VA_HI = 127;
localparam ALB_FR_GPA_LO = 128;
localparam ALB_FR_GPA_HI = 191;
localparam ALB_FR_ADDR_LO = 192;
localparam ALB_FR_ADDR_HI = 255;

// Snoop kinds
localparam ALB_SNP_OBSERVE = 1'b0;
localparam ALB_SNP_INVALIDATE = 1'b1;

// AXI encodings
localparam ALB_AXI_BURST_INCR = 2'b01;
localparam ALB_AXI_BURST_WRAP = 2'b10;
localparam ALB_AXI_SIZE_16B = 3'd4;
localparam ALB_AXI_RESP_OKAY = 2'b00;
localparam ALB_AXI_RESP_SLVERR = 2'b10;
localparam ALB_AXI_RESP_DECERR = 2'b11;
localparam ALB_AXI_ATOP_NONE = 6'b000000;
localparam ALB_AXI_ATOP_COMPARE = 6'b110001;

// Walk-cache partitions
localparam ALB_WCP_S1_L3 = 3'd0;
localparam ALB_WCP_S1_L2 = 3'd1;
localparam ALB_WCP_S1_L1 = 3'd2;
localparam ALB_WCP_S1_L0 = 3'd3;
localparam ALB_WCP_S2_L32 = 3'd4;
localparam ALB_WCP_S2_L1 = 3'd5;
localparam ALB_WCP_S2_L0 = 3'd6;
localparam ALB_WCP_S2_GT = 3'd7;

// Table-line buffer answers (alb_line_buf)
localparam ALB_LB_ST_W = 2;
localparam ALB_LB_HIT = 2'd0;
localparam ALB_LB_WAIT = 2'd1;
localparam ALB_LB_RETRY = 2'd2;

// Walk engine restart points, earliest first (alb_walk_engine)
// A radix level L has the sub-walk of its table at 10 - 2L and its read at 11 - 2L. Bucket k of
// a hashed walk (probe * 8 + place in the chain) has the sub-walk of its page at 2 + 2k and its
// read at 3 + 2k.
localparam ALB_RP_W = 7;
localparam [ALB_RP_W-1:0] ALB_RP_CTX = 0;
localparam [ALB_RP_W-1:0] ALB_RP_START = 1;
localparam [ALB_RP_W-1:0] ALB_RP_FIRST = 2;
localparam [ALB_RP_W-1:0] ALB_RP_FINAL = {ALB_RP_W{1'b1}};

// Bucket of a hashed walk: probe, then place in the chain
localparam ALB_HPOS_W = 6;

// Walk restart count, wide enough for the restarts of one snoop compare
localparam ALB_RC_W = 2;

// Specification: fixed AXI attributes of every transaction
localparam ALB_AXI_CACHE = 4'b0011;
localparam ALB_AXI_PROT = 3'b001;
localparam ALB_AXI_LEN_LINE = 8'd3;
