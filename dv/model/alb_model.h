/* Alberta-PTW reference model */

#ifndef ALB_MODEL_H
#define ALB_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Access types */
#define ALB_ACC_READ 0u
#define ALB_ACC_WRITE 1u
#define ALB_ACC_EXEC 2u

/* First-stage modes */
#define ALB_S1_BARE 0u
#define ALB_S1_SV39 1u
#define ALB_S1_SV48 2u
#define ALB_S1_SV57 3u
#define ALB_S1_HASHED 4u

/* Second-stage modes */
#define ALB_S2_BARE 0u
#define ALB_S2_SV39X4 1u
#define ALB_S2_SV48X4 2u
#define ALB_S2_SV57X4 3u

/* Page sizes */
#define ALB_SIZE_4K 0u
#define ALB_SIZE_64K 1u
#define ALB_SIZE_2M 2u
#define ALB_SIZE_1G 3u
#define ALB_SIZE_512G 4u

/* Fault causes */
#define ALB_FAULT_NONE 0u
#define ALB_FAULT_PAGE 1u
#define ALB_FAULT_GUEST_PAGE 2u
#define ALB_FAULT_ACCESS 3u
#define ALB_FAULT_CONTEXT 4u
#define ALB_FAULT_HASH_CHAIN 5u
#define ALB_FAULT_DISABLED 6u

/* INVAL scopes */
#define ALB_SCOPE_VA 0u
#define ALB_SCOPE_ASID 1u
#define ALB_SCOPE_VMID 2u
#define ALB_SCOPE_CTX 3u
#define ALB_SCOPE_ALL 4u

/* Registers the model follows */
#define ALB_REG_CTRL 0x004u
#define ALB_REG_CTX_BASE_LO 0x010u
#define ALB_REG_CTX_BASE_HI 0x014u
#define ALB_REG_CTX_NUM 0x018u
#define ALB_REG_CMDQ_BASE_LO 0x020u
#define ALB_REG_CMDQ_BASE_HI 0x024u
#define ALB_REG_CMDQ_LOG2 0x028u
#define ALB_REG_CMDQ_TAIL 0x030u
#define ALB_REG_CMDQ_CTRL 0x034u

/*
 * Memory image and registers. Every write and every successful
 * AtomicCompare is kept with its cycle, and a write takes effect at its own
 * cycle. Register writes carry the register's new 32-bit value. A write of
 * CMDQ_TAIL logs the INVAL and SYNC commands that it makes visible, read
 * from the ring as it stands at that call. An INVAL with an illegal scope is
 * not logged.
 */
void alb_model_reset(void);
void alb_mem_write64(uint64_t addr, uint64_t data, uint64_t cycle);
uint64_t alb_mem_read64(uint64_t addr);
uint64_t alb_mem_amo_compare64(uint64_t addr, uint64_t cmp, uint64_t swap, uint64_t cycle);
void alb_model_reg_write(uint32_t offset, uint32_t value, uint64_t cycle);

/*
 * An AXI error returned for a read of the line that holds addr, at the cycle
 * of the error beat. A response may then be an access fault (table line) or a
 * context fault (context entry) when its walk over the image at some instant
 * of its window reads that line and the error comes at or after that instant,
 * before the response.
 */
void alb_mem_error(uint64_t addr, uint64_t cycle);

/*
 * An AXI error on R or B of an AtomicCompare to the word at addr, which
 * memory did not perform. A response may then be an access fault only when
 * its own walk over the image at some instant of its window makes an A/D
 * update of that word and the error comes at or after that instant, before
 * the response. A walk that only reads the word is not excused.
 */
void alb_mem_amo_error(uint64_t addr, uint64_t cycle);

/*
 * Checking and prediction. alb_model_check returns 0 when the response
 * equals the walk over the image at some cycle from t_accept to t_rsp, and 1
 * with a one-line reason otherwise. The window starts later, at its tail
 * write, for an INVAL in the response's scope whose shootdown this client
 * took, or whose SYNC completed, before t_rsp. alb_model_expect gives the
 * answer over the image at one cycle and returns the number of A/D updates
 * that the block must make to give it.
 */
int alb_model_check(uint32_t client, uint32_t ctxid, uint64_t va, uint32_t acc,
                    uint64_t t_accept, uint64_t t_rsp,
                    uint32_t fault, uint64_t ppn, uint32_t size, uint32_t span,
                    uint32_t perm);
const char *alb_model_last_error(void);
int alb_model_expect(uint32_t ctxid, uint64_t va, uint32_t acc, uint64_t cycle,
                     uint32_t *fault, uint64_t *ppn, uint32_t *size, uint32_t *span,
                     uint32_t *perm);

/* Word of update index of the last alb_model_expect, or all ones past the last */
uint64_t alb_model_update_word(uint32_t index);

/*
 * Fault record check. The four words are the 32-byte record as written,
 * word 0 lowest. Returns 0 when the record is the one that the walk over the
 * image at some cycle from t_accept to t_rsp gives.
 */
int alb_model_check_record(uint32_t client, uint32_t tag, uint32_t ctxid, uint64_t va,
                           uint32_t acc, uint64_t t_accept, uint64_t t_rsp, uint64_t word0,
                           uint64_t word1, uint64_t word2, uint64_t word3);

/*
 * Page requests. A fault is recoverable when a STALL context may stall it
 * instead of answering it: a page or guest-page fault from a PTE or hashed
 * entry with V clear, a privilege or permission failure (a first-stage A/D
 * update through a guest page without W included), A clear, or D clear on a
 * write, with the stage's update disabled, or a hashed miss on every size.
 * alb_model_last_recoverable and alb_model_last_stall give the classification
 * of the last alb_model_expect and the STALL bit (beat 1 bit 71) of its
 * context. After alb_model_check accepts a fault response,
 * alb_model_check_stalls returns 1 when every instant whose walk gives that
 * response has a recoverable fault in a context with STALL set, so that the
 * block must have stalled the request unless a stall was refused or
 * suppressed. alb_model_check_prq_record checks a page-request record like a
 * fault record over the window t_from to t_to, with its PR and STAG fields
 * left to the caller, and accepts only a recoverable fault of a STALL
 * context.
 */
int alb_model_last_recoverable(void);
int alb_model_last_stall(void);
int alb_model_check_stalls(void);
int alb_model_check_prq_record(uint32_t client, uint32_t tag, uint32_t ctxid, uint64_t va,
                               uint32_t acc, uint64_t t_from, uint64_t t_to, uint64_t word0,
                               uint64_t word1, uint64_t word2, uint64_t word3);

/*
 * Invalidation. alb_model_inval logs an INVAL issued at a cycle (the tail
 * write) without the ring, so do not call it for commands that go through
 * the ring. alb_model_shootdown records the handshake of a shootdown on a
 * client port and returns 1 when it matches no INVAL still owed to that
 * client. alb_model_sync records the completion of the oldest SYNC.
 */
void alb_model_inval(uint32_t scope, uint32_t ctxid, uint32_t asid, uint32_t vmid,
                     uint64_t va, uint64_t cycle);
int alb_model_shootdown(uint32_t client, uint32_t scope, uint32_t ctxid, uint32_t asid,
                        uint32_t vmid, uint64_t va, uint64_t cycle);
void alb_model_sync(uint64_t cycle);

/*
 * Whether a response (context, VA, fault and span) lies in the scope of an
 * INVAL with the given fields, by the context as it stood at cycle. A
 * translation matches scope VA inside its span page, and a fault inside the
 * largest leaf of its context's mode. A context or disabled fault matches
 * only scopes context and all.
 */
int alb_model_in_scope(uint32_t scope, uint32_t cmd_ctxid, uint32_t asid, uint32_t vmid, uint64_t cmd_va,
                       uint32_t ctxid, uint64_t va, uint32_t fault, uint32_t span, uint64_t cycle);

/*
 * Block reset, options and other checks. alb_model_dut_reset returns the
 * registers to their reset values and drops commands in flight, and the
 * memory image stays. With the A/D rule relaxed, a response may show an
 * update that memory never received. alb_model_amo_violations counts
 * AtomicCompares that did more than set A or D.
 */
void alb_model_dut_reset(uint64_t cycle);
void alb_model_set_ad_strict(int on);

/*
 * Records of AXI errors. By default a record of an access or context fault
 * that an injected error explains is checked in its request fields only. In
 * strict mode every field is checked against the first read of the walk, in
 * walk order, whose line returned an error: ADDR is the PTE, the bucket's
 * first word or the context entry, LEVEL the level of that PTE (0 for a
 * bucket), and S2 and GPA are those of a second-stage read.
 */
void alb_model_set_error_records(int strict);
uint32_t alb_model_amo_violations(void);

/*
 * Requests outstanding in the block. Once alb_model_request has been
 * called, every AtomicCompare that succeeds must set only bits that an
 * outstanding request needs: the walk of that request over the image at some cycle from its
 * acceptance to the update reaches the updated word as the compare value,
 * passes its leaf with the stage's ADUE set, and finds A clear, or D clear
 * for a write. alb_model_amo_error gives the latest broken update rule.
 */
void alb_model_request(uint32_t client, uint32_t tag, uint32_t ctxid, uint64_t va, uint32_t acc,
                       uint64_t cycle);
void alb_model_request_done(uint32_t client, uint32_t tag);
const char *alb_model_amo_error(void);

#ifdef __cplusplus
}
#endif

#endif
