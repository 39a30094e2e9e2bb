/* Alberta-PTW software interface */

#ifndef ALB_REGS_H
#define ALB_REGS_H

/* Register offsets */
#define ALB_REG_ID 0x000u
#define ALB_REG_CTRL 0x004u
#define ALB_REG_STATUS 0x008u
#define ALB_REG_CTX_BASE_LO 0x010u
#define ALB_REG_CTX_BASE_HI 0x014u
#define ALB_REG_CTX_NUM 0x018u
#define ALB_REG_CMDQ_BASE_LO 0x020u
#define ALB_REG_CMDQ_BASE_HI 0x024u
#define ALB_REG_CMDQ_LOG2 0x028u
#define ALB_REG_CMDQ_HEAD 0x02Cu
#define ALB_REG_CMDQ_TAIL 0x030u
#define ALB_REG_CMDQ_CTRL 0x034u
#define ALB_REG_CMDQ_STATUS 0x038u
#define ALB_REG_FQ_BASE_LO 0x040u
#define ALB_REG_FQ_BASE_HI 0x044u
#define ALB_REG_FQ_LOG2 0x048u
#define ALB_REG_FQ_HEAD 0x04Cu
#define ALB_REG_FQ_TAIL 0x050u
#define ALB_REG_FQ_CTRL 0x054u
#define ALB_REG_FQ_STATUS 0x058u
#define ALB_REG_IRQ_STATUS 0x060u
#define ALB_REG_IRQ_ENABLE 0x064u
#define ALB_REG_CLIENT_EN 0x070u
#define ALB_REG_CLIENT_CFG0 0x080u
#define ALB_REG_CLIENT_CFG_STRIDE 0x004u
#define ALB_REG_CLIENT_CFG(i) (ALB_REG_CLIENT_CFG0 + ALB_REG_CLIENT_CFG_STRIDE * (unsigned)(i))
#define ALB_REG_PRQ_BASE_LO 0x0C0u
#define ALB_REG_PRQ_BASE_HI 0x0C4u
#define ALB_REG_PRQ_LOG2 0x0C8u
#define ALB_REG_PRQ_HEAD 0x0CCu
#define ALB_REG_PRQ_TAIL 0x0D0u
#define ALB_REG_PRQ_CTRL 0x0D4u
#define ALB_REG_PRQ_STATUS 0x0D8u
#define ALB_REG_PRQ_LIMIT 0x0DCu

/* Identification */
#define ALB_ID_VALUE 0x414C4201u

/* CTRL */
#define ALB_CTRL_EN_SHIFT 0
#define ALB_CTRL_EN_MASK 0x00000001u

/* STATUS */
#define ALB_STATUS_BUSY_SHIFT 0
#define ALB_STATUS_BUSY_MASK 0x00000001u
#define ALB_STATUS_CMDQ_ERR_SHIFT 1
#define ALB_STATUS_CMDQ_ERR_MASK 0x00000002u
#define ALB_STATUS_FQ_OVF_SHIFT 2
#define ALB_STATUS_FQ_OVF_MASK 0x00000004u
#define ALB_STATUS_FQ_ERR_SHIFT 3
#define ALB_STATUS_FQ_ERR_MASK 0x00000008u
#define ALB_STATUS_PRQ_OVF_SHIFT 4
#define ALB_STATUS_PRQ_OVF_MASK 0x00000010u
#define ALB_STATUS_PRQ_ERR_SHIFT 5
#define ALB_STATUS_PRQ_ERR_MASK 0x00000020u

/* Base registers: LO holds PA bits 31:6, HI holds PA bits 55:32 */
#define ALB_BASE_LO_MASK 0xFFFFFFC0u
#define ALB_BASE_HI_MASK 0x00FFFFFFu
#define ALB_BASE_LO(pa) ((unsigned)((unsigned long long)(pa) & ALB_BASE_LO_MASK))
#define ALB_BASE_HI(pa) ((unsigned)(((unsigned long long)(pa) >> 32) & ALB_BASE_HI_MASK))

/* CTX_NUM */
#define ALB_CTX_NUM_MASK 0x0001FFFFu
#define ALB_CTX_NUM_MAX 65536u

/* Ring sizes and indices */
#define ALB_RING_LOG2_MASK 0x0000001Fu
#define ALB_CMDQ_LOG2_MIN 2
#define ALB_CMDQ_LOG2_MAX 16
#define ALB_CMDQ_LOG2_RESET 2
#define ALB_FQ_LOG2_MIN 1
#define ALB_FQ_LOG2_MAX 16
#define ALB_FQ_LOG2_RESET 1
#define ALB_PRQ_LOG2_MIN 1
#define ALB_PRQ_LOG2_MAX 16
#define ALB_PRQ_LOG2_RESET 1
#define ALB_RING_INDEX_MASK 0x0000FFFFu

/* CMDQ_CTRL, FQ_CTRL and PRQ_CTRL */
#define ALB_QCTRL_EN_SHIFT 0
#define ALB_QCTRL_EN_MASK 0x00000001u

/* CMDQ_STATUS */
#define ALB_CMDQ_STATUS_ERR_SHIFT 0
#define ALB_CMDQ_STATUS_ERR_MASK 0x00000001u
#define ALB_CMDQ_STATUS_BUSY_SHIFT 1
#define ALB_CMDQ_STATUS_BUSY_MASK 0x00000002u
#define ALB_CMDQ_STATUS_CODE_SHIFT 8
#define ALB_CMDQ_STATUS_CODE_MASK 0x00000F00u

/* Command processor error codes */
#define ALB_CMDQ_ERR_NONE 0
#define ALB_CMDQ_ERR_FETCH 1
#define ALB_CMDQ_ERR_OPCODE 2
#define ALB_CMDQ_ERR_WRITE 3

/* FQ_STATUS and PRQ_STATUS */
#define ALB_FQ_STATUS_OVF_SHIFT 0
#define ALB_FQ_STATUS_OVF_MASK 0x00000001u
#define ALB_FQ_STATUS_ERR_SHIFT 1
#define ALB_FQ_STATUS_ERR_MASK 0x00000002u
#define ALB_PRQ_STATUS_BUSY_SHIFT 2
#define ALB_PRQ_STATUS_BUSY_MASK 0x00000004u

/* PRQ_LIMIT */
#define ALB_PRQ_LIMIT_MASK 0x0000007Fu
#define ALB_PRQ_LIMIT_RESET 32
#define ALB_PRQ_LIMIT_MAX 64

/* IRQ_STATUS and IRQ_ENABLE */
#define ALB_IRQ_CMD_SHIFT 0
#define ALB_IRQ_CMD_MASK 0x00000001u
#define ALB_IRQ_FAULT_SHIFT 1
#define ALB_IRQ_FAULT_MASK 0x00000002u
#define ALB_IRQ_ERROR_SHIFT 2
#define ALB_IRQ_ERROR_MASK 0x00000004u
#define ALB_IRQ_PRQ_SHIFT 3
#define ALB_IRQ_PRQ_MASK 0x00000008u

/* CLIENT_EN */
#define ALB_CLIENT_EN_MASK 0x0000FFFFu
#define ALB_CLIENT_EN_RESET 0x0000FFFFu

/* CLIENT_CFG */
#define ALB_CCFG_LIMIT_SHIFT 0
#define ALB_CCFG_LIMIT_MASK 0x0000000Fu
#define ALB_CCFG_WEIGHT_SHIFT 8
#define ALB_CCFG_WEIGHT_MASK 0x00000F00u
#define ALB_CCFG_LIMIT_RESET 4
#define ALB_CCFG_WEIGHT_RESET 1

/*
 * Memory structures are little-endian bit fields. Each field is given by the
 * number of its lowest bit counted from bit 0 of byte 0 (_LSB) and its
 * width in bits (_WIDTH). Read and write them with ALB_BITS_GET and
 * ALB_BITS_SET on an array of 64-bit words.
 */
#define ALB_MASK64(width) ((width) >= 64 ? ~0ull : ((1ull << (width)) - 1ull))
#define ALB_BITS_GET(words, lsb, width)                                              \
  ((((words)[(lsb) / 64] >> ((lsb) % 64)) |                                          \
    (((lsb) % 64 + (width) > 64) ? ((words)[(lsb) / 64 + 1] << (64 - (lsb) % 64))   \
                                 : 0ull)) &                                          \
   ALB_MASK64(width))
#define ALB_BITS_SET(words, lsb, width, value)                                       \
  do {                                                                               \
    unsigned long long alb_v_ = (unsigned long long)(value) & ALB_MASK64(width);     \
    (words)[(lsb) / 64] = ((words)[(lsb) / 64] &                                     \
                           ~(ALB_MASK64(width) << ((lsb) % 64))) |                   \
                          (alb_v_ << ((lsb) % 64));                                  \
    if ((lsb) % 64 + (width) > 64) {                                                 \
      unsigned alb_s_ = 64 - (lsb) % 64;                                             \
      (words)[(lsb) / 64 + 1] = ((words)[(lsb) / 64 + 1] &                           \
                                 ~(ALB_MASK64(width) >> alb_s_)) |                   \
                                (alb_v_ >> alb_s_);                                  \
    }                                                                                \
  } while (0)

/* Access types */
#define ALB_ACC_READ 0
#define ALB_ACC_WRITE 1
#define ALB_ACC_EXEC 2

/* First-stage modes */
#define ALB_S1_BARE 0
#define ALB_S1_SV39 1
#define ALB_S1_SV48 2
#define ALB_S1_SV57 3
#define ALB_S1_HASHED 4

/* Second-stage modes */
#define ALB_S2_BARE 0
#define ALB_S2_SV39X4 1
#define ALB_S2_SV48X4 2
#define ALB_S2_SV57X4 3

/* Page size codes */
#define ALB_SIZE_4K 0
#define ALB_SIZE_64K 1
#define ALB_SIZE_2M 2
#define ALB_SIZE_1G 3
#define ALB_SIZE_512G 4
#define ALB_SIZE_SHIFT(code) ((code) == 0 ? 12 : (code) == 1 ? 16 : (code) == 2 ? 21 : (code) == 3 ? 30 : 39)

/* Fault causes */
#define ALB_FAULT_NONE 0
#define ALB_FAULT_PAGE 1
#define ALB_FAULT_GUEST_PAGE 2
#define ALB_FAULT_ACCESS 3
#define ALB_FAULT_CONTEXT 4
#define ALB_FAULT_HASH_CHAIN 5
#define ALB_FAULT_DISABLED 6

/* Device-context entry (64 bytes, entry i at CTX_BASE + 64 * i) */
#define ALB_CTX_ENTRY_BYTES 64
#define ALB_CTX_V_LSB 0
#define ALB_CTX_V_WIDTH 1
#define ALB_CTX_S1MODE_LSB 1
#define ALB_CTX_S1MODE_WIDTH 3
#define ALB_CTX_S2MODE_LSB 4
#define ALB_CTX_S2MODE_WIDTH 2
#define ALB_CTX_S1ADUE_LSB 6
#define ALB_CTX_S1ADUE_WIDTH 1
#define ALB_CTX_S2ADUE_LSB 7
#define ALB_CTX_S2ADUE_WIDTH 1
#define ALB_CTX_ASID_LSB 8
#define ALB_CTX_ASID_WIDTH 16
#define ALB_CTX_VMID_LSB 24
#define ALB_CTX_VMID_WIDTH 14
#define ALB_CTX_S1ROOT_LSB 38
#define ALB_CTX_S1ROOT_WIDTH 44
#define ALB_CTX_S2ROOT_LSB 82
#define ALB_CTX_S2ROOT_WIDTH 44
#define ALB_CTX_UMODE_LSB 126
#define ALB_CTX_UMODE_WIDTH 1
#define ALB_CTX_RSVD0_LSB 127
#define ALB_CTX_RSVD0_WIDTH 1
#define ALB_CTX_HBASE_LSB 128
#define ALB_CTX_HBASE_WIDTH 44
#define ALB_CTX_HLOG2_LSB 172
#define ALB_CTX_HLOG2_WIDTH 5
#define ALB_CTX_HBOUND_LSB 177
#define ALB_CTX_HBOUND_WIDTH 4
#define ALB_CTX_HNPROBE_LSB 181
#define ALB_CTX_HNPROBE_WIDTH 3
#define ALB_CTX_HORDER_LSB 184
#define ALB_CTX_HORDER_WIDTH 15
#define ALB_CTX_HORDER_CODE_WIDTH 3
#define ALB_CTX_HORDER_CODE_LSB(k) (ALB_CTX_HORDER_LSB + ALB_CTX_HORDER_CODE_WIDTH * (k))
#define ALB_CTX_STALL_LSB 199
#define ALB_CTX_STALL_WIDTH 1

/* Hashed table limits */
#define ALB_HASH_LOG2_MAX 24
#define ALB_HASH_BOUND_MAX 8
#define ALB_HASH_PROBE_MAX 5

/* Hashed table entry (16 bytes, four to a 64-byte bucket) */
#define ALB_HBUCKET_BYTES 64
#define ALB_HE_BYTES 16
#define ALB_HE_V_LSB 0
#define ALB_HE_R_LSB 1
#define ALB_HE_W_LSB 2
#define ALB_HE_X_LSB 3
#define ALB_HE_U_LSB 4
#define ALB_HE_G_LSB 5
#define ALB_HE_A_LSB 6
#define ALB_HE_D_LSB 7
#define ALB_HE_SIZE_LSB 8
#define ALB_HE_SIZE_WIDTH 3
#define ALB_HE_RSVD0_LSB 11
#define ALB_HE_PPN_LSB 12
#define ALB_HE_PPN_WIDTH 44
#define ALB_HE_NEXT_LSB 56
#define ALB_HE_NEXT_WIDTH 8
#define ALB_HE_CTXID_LSB 64
#define ALB_HE_CTXID_WIDTH 16
#define ALB_HE_TAG_LSB 80
#define ALB_HE_TAG_WIDTH 45
#define ALB_HE_RSVD1_LSB 125
#define ALB_HE_RSVD1_WIDTH 3

/* Overflow pointer, gathered from the NEXT byte of entries 0 to 3 */
#define ALB_HNEXT_IDX_SHIFT 0
#define ALB_HNEXT_IDX_MASK 0x00FFFFFFu
#define ALB_HNEXT_V_SHIFT 31
#define ALB_HNEXT_V_MASK 0x80000000u

/* Commands (16 bytes) */
#define ALB_CMD_BYTES 16
#define ALB_CMD_OP_LSB 0
#define ALB_CMD_OP_WIDTH 8
#define ALB_CMD_SCOPE_LSB 8
#define ALB_CMD_SCOPE_WIDTH 3
#define ALB_CMD_CTXID_LSB 16
#define ALB_CMD_CTXID_WIDTH 16
#define ALB_CMD_ASID_LSB 32
#define ALB_CMD_ASID_WIDTH 16
#define ALB_CMD_VMID_LSB 48
#define ALB_CMD_VMID_WIDTH 14
#define ALB_CMD_VA_LSB 64
#define ALB_CMD_VA_WIDTH 64
#define ALB_CMD_SYNC_WR_LSB 8
#define ALB_CMD_SYNC_IRQ_LSB 9
#define ALB_CMD_SYNC_DATA_LSB 32
#define ALB_CMD_SYNC_DATA_WIDTH 32
#define ALB_CMD_SYNC_ADDR_LSB 64
#define ALB_CMD_SYNC_ADDR_WIDTH 64
#define ALB_CMD_RESUME_ABORT_LSB 8
#define ALB_CMD_STAG_LSB 32
#define ALB_CMD_STAG_WIDTH 14

/* Command opcodes */
#define ALB_OP_INVAL 0x01
#define ALB_OP_SYNC 0x02
#define ALB_OP_RESUME 0x03
#define ALB_OP_STALL_TERM 0x04

/* INVAL scopes, also the shootdown kind */
#define ALB_SCOPE_VA 0
#define ALB_SCOPE_ASID 1
#define ALB_SCOPE_VMID 2
#define ALB_SCOPE_CTX 3
#define ALB_SCOPE_ALL 4

/* Fault record (32 bytes) */
#define ALB_FREC_BYTES 32
#define ALB_FR_CAUSE_LSB 0
#define ALB_FR_CAUSE_WIDTH 4
#define ALB_FR_ACC_LSB 4
#define ALB_FR_ACC_WIDTH 2
#define ALB_FR_S2_LSB 6
#define ALB_FR_S2_WIDTH 1
#define ALB_FR_PR_LSB 7
#define ALB_FR_PR_WIDTH 1
#define ALB_FR_CLIENT_LSB 8
#define ALB_FR_CLIENT_WIDTH 4
#define ALB_FR_LEVEL_LSB 12
#define ALB_FR_LEVEL_WIDTH 3
#define ALB_FR_TAG_LSB 16
#define ALB_FR_TAG_WIDTH 8
#define ALB_FR_CTXID_LSB 32
#define ALB_FR_CTXID_WIDTH 16
#define ALB_FR_STAG_LSB 48
#define ALB_FR_STAG_WIDTH 14
#define ALB_FR_VA_LSB 64
#define ALB_FR_VA_WIDTH 64
#define ALB_FR_GPA_LSB 128
#define ALB_FR_GPA_WIDTH 64
#define ALB_FR_ADDR_LSB 192
#define ALB_FR_ADDR_WIDTH 64

#endif
