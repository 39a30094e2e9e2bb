/* Alberta-PTW reference model */

#include "alb_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define NEVER UINT64_MAX
#define UPDATES_MAX 16
#define PA_MASK ((1ull << 56) - 1)
#define PPN_MASK ((1ull << 44) - 1)
#define REG_KEY(offset) ((1ull << 63) | (uint64_t)(offset))
#define ERROR_KEY(addr) ((1ull << 62) | (((addr) & PA_MASK) >> 6))
#define AMO_ERROR_KEY(addr) ((1ull << 61) | (((addr) & PA_MASK) >> 3))

/* Page-request fields of record word 0 */
#define PRQ_PR_BIT (1ull << 7)
#define PRQ_STAG_MASK (0x3FFFull << 48)

/* PTE bits */
#define PTE_V (1ull << 0)
#define PTE_R (1ull << 1)
#define PTE_W (1ull << 2)
#define PTE_X (1ull << 3)
#define PTE_U (1ull << 4)
#define PTE_G (1ull << 5)
#define PTE_A (1ull << 6)
#define PTE_D (1ull << 7)
#define PTE_N (1ull << 63)
#define PTE_PPN(pte) (((pte) >> 10) & PPN_MASK)
#define PTE_RSVD(pte) (((pte) >> 54) & 0x7Full)
#define PTE_PBMT(pte) (((pte) >> 61) & 0x3ull)

/* Bits that a bare first stage gives, with U from UMODE */
#define BARE_S1_PERM (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)

static const unsigned size_shift[5] = {12, 16, 21, 30, 39};

static uint64_t mask_bits(unsigned width)
{
    return width >= 64 ? ~0ull : ((1ull << width) - 1);
}

/* ------------------------------------------------------------------------ */
/* Versioned sparse image */

typedef struct {
    uint64_t cycle;
    uint64_t value;
} version_t;

typedef struct {
    uint64_t key;
    version_t *versions;
    uint32_t count;
    uint32_t capacity;
    int used;
} slot_t;

static slot_t *image;
static uint64_t image_size;
static uint64_t image_used;

static uint64_t key_hash(uint64_t key)
{
    key ^= key >> 33;
    key *= 0xff51afd7ed558ccdull;
    key ^= key >> 33;
    key *= 0xc4ceb9fe1a85ec53ull;
    key ^= key >> 33;
    return key;
}

static void image_free(void)
{
    uint64_t i;

    for (i = 0; i < image_size; i++)
        free(image[i].versions);
    free(image);
    image = NULL;
    image_size = 0;
    image_used = 0;
}

static slot_t *image_find(uint64_t key, int create);

static void image_grow(void)
{
    slot_t *old = image;
    uint64_t old_size = image_size;
    uint64_t i;

    image_size = old_size ? old_size * 2 : 4096;
    image = (slot_t *)calloc(image_size, sizeof(slot_t));
    if (!image) {
        fprintf(stderr, "alb_model: out of memory\n");
        exit(2);
    }
    image_used = 0;
    for (i = 0; i < old_size; i++) {
        if (old[i].used) {
            slot_t *slot = image_find(old[i].key, 1);
            *slot = old[i];
        }
    }
    free(old);
}

static slot_t *image_find(uint64_t key, int create)
{
    uint64_t index;

    if (image_size == 0) {
        if (!create)
            return NULL;
        image_grow();
    }
    if (create && (image_used + 1) * 2 > image_size)
        image_grow();
    index = key_hash(key) & (image_size - 1);
    while (image[index].used) {
        if (image[index].key == key)
            return &image[index];
        index = (index + 1) & (image_size - 1);
    }
    if (!create)
        return NULL;
    image[index].used = 1;
    image[index].key = key;
    image[index].versions = NULL;
    image[index].count = 0;
    image[index].capacity = 0;
    image_used++;
    return &image[index];
}

static void image_write(uint64_t key, uint64_t value, uint64_t cycle)
{
    slot_t *slot = image_find(key, 1);
    uint32_t position;

    if (slot->count == slot->capacity) {
        uint32_t capacity = slot->capacity ? slot->capacity * 2 : 4;
        version_t *grown = (version_t *)realloc(slot->versions, capacity * sizeof(version_t));
        if (!grown) {
            fprintf(stderr, "alb_model: out of memory\n");
            exit(2);
        }
        slot->versions = grown;
        slot->capacity = capacity;
    }

    /* Keep versions in cycle order, a later call winning within one cycle */
    position = slot->count;
    while (position > 0 && slot->versions[position - 1].cycle > cycle) {
        slot->versions[position] = slot->versions[position - 1];
        position--;
    }
    slot->versions[position].cycle = cycle;
    slot->versions[position].value = value;
    slot->count++;
}

/* Index of the last version at or before t, or -1 */
static int64_t image_version_at(const slot_t *slot, uint64_t t)
{
    int64_t low = 0;
    int64_t high = (int64_t)slot->count - 1;
    int64_t found = -1;

    while (low <= high) {
        int64_t middle = (low + high) / 2;
        if (slot->versions[middle].cycle <= t) {
            found = middle;
            low = middle + 1;
        } else {
            high = middle - 1;
        }
    }
    return found;
}

static uint64_t image_value_at(uint64_t key, uint64_t t)
{
    const slot_t *slot = image_find(key, 0);
    int64_t index;

    if (!slot)
        return 0;
    index = image_version_at(slot, t);
    return index < 0 ? 0 : slot->versions[index].value;
}

static uint64_t image_next_change(uint64_t key, uint64_t t)
{
    const slot_t *slot = image_find(key, 0);
    int64_t index;

    if (!slot)
        return NEVER;
    index = image_version_at(slot, t) + 1;
    return index < (int64_t)slot->count ? slot->versions[index].cycle : NEVER;
}

static uint64_t image_current(uint64_t key)
{
    const slot_t *slot = image_find(key, 0);

    if (!slot || slot->count == 0)
        return 0;
    return slot->versions[slot->count - 1].value;
}

/* ------------------------------------------------------------------------ */
/* Invalidation log */

#define CLIENTS 16
#define KIND_INVAL 0
#define KIND_SYNC 1

typedef struct {
    uint32_t kind;
    uint32_t scope;
    uint32_t ctxid;
    uint32_t asid;
    uint32_t vmid;
    uint64_t va;
    uint64_t cycle;
    uint64_t sync;
    uint64_t shootdown[CLIENTS];
    int dropped;
} inval_t;

static inval_t *invals;
static uint32_t inval_count;
static uint32_t inval_capacity;
static int inval_unordered;
static uint32_t client_next[CLIENTS];
static uint32_t ring_tail;
static uint32_t amo_violations;
static int ad_strict = 1;
static int error_records_strict;
static char last_error[768];

/* ------------------------------------------------------------------------ */
/* Walk evaluation over the image at one instant */

typedef struct {
    uint64_t t;
    uint64_t *reads;
    uint32_t read_count;
    uint32_t read_capacity;
    int record;

    uint32_t fault;
    uint64_t ppn;
    uint32_t size;
    uint32_t span;
    uint32_t perm;
    int recov;
    uint32_t stall;
    uint32_t updates;
    uint32_t updates_kept;
    uint64_t update_addr;
    uint64_t update_word[UPDATES_MAX];
    uint64_t update_bits[UPDATES_MAX];
    uint64_t update_value[UPDATES_MAX];
    char why[200];

    uint64_t error_from;
    uint64_t error_to;
    int error_table;
    int error_context;

    uint32_t record_level;
    uint32_t record_s2;
    uint64_t record_gpa;
    uint64_t record_addr;

    /* Where the walk stands, and the first read whose line returned an error */
    int read_level;
    uint32_t read_s2;
    uint64_t read_gpa;
    int error_seen;
    uint32_t error_level;
    uint32_t error_s2;
    uint64_t error_gpa;
    uint64_t error_addr;
} eval_t;

typedef struct {
    uint64_t word[4];
    uint64_t addr;
    uint32_t v;
    uint32_t s1mode;
    uint32_t s2mode;
    uint32_t s1adue;
    uint32_t s2adue;
    uint32_t asid;
    uint32_t vmid;
    uint64_t s1root;
    uint64_t s2root;
    uint32_t umode;
    uint32_t rsvd;
    uint32_t stall;
    uint64_t hbase;
    uint32_t hlog2;
    uint32_t hbound;
    uint32_t hnprobe;
    uint32_t horder;
} ctx_t;

typedef struct {
    uint64_t pte;
    uint64_t addr;
    uint64_t gpa;
    int level;
    uint32_t size;
} leaf_t;

static uint64_t read_key(eval_t *ev, uint64_t key)
{
    if (ev->record) {
        if (ev->read_count == ev->read_capacity) {
            uint32_t capacity = ev->read_capacity ? ev->read_capacity * 2 : 64;
            uint64_t *grown = (uint64_t *)realloc(ev->reads, capacity * sizeof(uint64_t));
            if (!grown) {
                fprintf(stderr, "alb_model: out of memory\n");
                exit(2);
            }
            ev->reads = grown;
            ev->read_capacity = capacity;
        }
        ev->reads[ev->read_count++] = key;
    }
    return image_value_at(key, ev->t);
}

/* Whether an error was recorded under a key inside the window */
static int erred_in_window(const eval_t *ev, uint64_t key)
{
    const slot_t *slot;
    int64_t index;

    if (ev->error_to == 0)
        return 0;
    slot = image_find(key, 0);
    if (!slot)
        return 0;
    index = image_version_at(slot, ev->error_to);
    return index >= 0 && slot->versions[index].cycle >= ev->error_from;
}

/* Whether a read of the line returned an error inside the window */
static int line_erred(const eval_t *ev, uint64_t addr)
{
    return erred_in_window(ev, ERROR_KEY(addr));
}

/* Whether an AtomicCompare to the word returned an error inside the window */
static int amo_erred(const eval_t *ev, uint64_t addr)
{
    return erred_in_window(ev, AMO_ERROR_KEY(addr));
}

static uint64_t read_mem(eval_t *ev, uint64_t addr)
{
    if (line_erred(ev, addr)) {
        ev->error_table = 1;
        if (!ev->error_seen) {
            ev->error_seen = 1;
            ev->error_level = (uint32_t)ev->read_level;
            ev->error_s2 = ev->read_s2;
            ev->error_gpa = ev->read_gpa;
            ev->error_addr = addr & PA_MASK & ~7ull;
        }
    }
    return read_key(ev, addr & PA_MASK & ~7ull);
}

static uint64_t read_context(eval_t *ev, uint64_t addr)
{
    if (line_erred(ev, addr)) {
        ev->error_context = 1;
        if (!ev->error_seen) {
            ev->error_seen = 1;
            ev->error_level = 0;
            ev->error_s2 = 0;
            ev->error_gpa = 0;
            ev->error_addr = (addr & PA_MASK) & ~63ull;
        }
    }
    return read_key(ev, addr & PA_MASK & ~7ull);
}

static uint32_t read_reg(eval_t *ev, uint32_t offset)
{
    return (uint32_t)read_key(ev, REG_KEY(offset));
}

/* Note where a fault was found, for its fault record */
static eval_t *at(eval_t *ev, int level, uint32_t s2, uint64_t gpa, uint64_t addr)
{
    ev->record_level = (uint32_t)level;
    ev->record_s2 = s2;
    ev->record_gpa = gpa;
    ev->record_addr = addr;
    return ev;
}

/* Mark the fault about to be raised as recoverable, so that a STALL context may stall it */
static eval_t *recoverable(eval_t *ev)
{
    ev->recov = 1;
    return ev;
}

static uint32_t fail(eval_t *ev, uint32_t fault, const char *format, ...)
{
    va_list args;

    ev->fault = fault;
    va_start(args, format);
    vsnprintf(ev->why, sizeof(ev->why), format, args);
    va_end(args);
    return fault;
}

/*
 * Note an A/D update of the PTE at addr, found at a level of one stage. Only
 * an error on this walk's own update can end it with an access fault, and
 * the record then names the PTE that the update was for.
 */
static void note_update(eval_t *ev, uint64_t addr, uint64_t bits, int level, uint32_t s2, uint64_t gpa)
{
    if (line_erred(ev, addr) || amo_erred(ev, addr)) {
        ev->error_table = 1;
        if (!ev->error_seen) {
            ev->error_seen = 1;
            ev->error_level = (uint32_t)level;
            ev->error_s2 = s2;
            ev->error_gpa = gpa;
            ev->error_addr = addr & PA_MASK & ~7ull;
        }
    }
    if (ev->updates == 0)
        ev->update_addr = addr;
    if (ev->updates < UPDATES_MAX) {
        ev->update_word[ev->updates] = addr & PA_MASK & ~7ull;
        ev->update_bits[ev->updates] = bits;
        ev->update_value[ev->updates] = image_value_at(addr & PA_MASK & ~7ull, ev->t);
    }
    ev->updates++;
}

static int access_allowed(uint64_t bits, uint32_t acc)
{
    switch (acc) {
    case ALB_ACC_READ:
        return (bits & PTE_R) != 0;
    case ALB_ACC_WRITE:
        return (bits & PTE_W) != 0;
    case ALB_ACC_EXEC:
        return (bits & PTE_X) != 0;
    default:
        return 0;
    }
}

/* Fetch and check the context entry */
static uint32_t context_read(eval_t *ev, uint32_t ctxid, ctx_t *c, int check_enable)
{
    uint64_t base;
    uint32_t num;
    uint32_t probe;

    memset(c, 0, sizeof(*c));
    if (check_enable && (read_reg(ev, ALB_REG_CTRL) & 1u) == 0)
        return fail(ev, ALB_FAULT_DISABLED, "CTRL.EN clear");

    base = ((uint64_t)(read_reg(ev, ALB_REG_CTX_BASE_HI) & 0x00FFFFFFu) << 32) |
           (read_reg(ev, ALB_REG_CTX_BASE_LO) & 0xFFFFFFC0u);
    num = read_reg(ev, ALB_REG_CTX_NUM) & 0x1FFFFu;
    if (ctxid >= num)
        return fail(ev, ALB_FAULT_CONTEXT, "context %u beyond CTX_NUM %u", ctxid, num);

    c->addr = (base + 64ull * ctxid) & PA_MASK;
    c->word[0] = read_context(ev, c->addr);
    c->word[1] = read_context(ev, c->addr + 8);
    c->v = (uint32_t)(c->word[0] & 1);
    c->s1mode = (uint32_t)((c->word[0] >> 1) & 7);
    c->s2mode = (uint32_t)((c->word[0] >> 4) & 3);
    c->s1adue = (uint32_t)((c->word[0] >> 6) & 1);
    c->s2adue = (uint32_t)((c->word[0] >> 7) & 1);
    c->asid = (uint32_t)((c->word[0] >> 8) & 0xFFFF);
    c->vmid = (uint32_t)((c->word[0] >> 24) & 0x3FFF);
    c->s1root = ((c->word[0] >> 38) | (c->word[1] << 26)) & PPN_MASK;
    c->s2root = (c->word[1] >> 18) & PPN_MASK;
    c->umode = (uint32_t)((c->word[1] >> 62) & 1);
    c->rsvd = (uint32_t)((c->word[1] >> 63) & 1);

    if (!c->v)
        return fail(at(ev, 0, 0, 0, c->addr), ALB_FAULT_CONTEXT, "context %u entry at 0x%llx has V clear", ctxid,
                    (unsigned long long)c->addr);
    if (c->s1mode > ALB_S1_HASHED)
        return fail(at(ev, 0, 0, 0, c->addr), ALB_FAULT_CONTEXT, "context %u S1MODE %u", ctxid, c->s1mode);
    if (c->rsvd)
        return fail(at(ev, 0, 0, 0, c->addr), ALB_FAULT_CONTEXT, "context %u bit 127 set", ctxid);

    /* STALL is read for every mode and never faults */
    c->word[3] = read_context(ev, c->addr + 24);
    c->stall = (uint32_t)((c->word[3] >> 7) & 1);
    ev->stall = c->stall;
    if (c->s1mode != ALB_S1_HASHED)
        return ALB_FAULT_NONE;

    c->word[2] = read_context(ev, c->addr + 16);
    c->hbase = c->word[2] & PPN_MASK;
    c->hlog2 = (uint32_t)((c->word[2] >> 44) & 0x1F);
    c->hbound = (uint32_t)((c->word[2] >> 49) & 0xF);
    c->hnprobe = (uint32_t)((c->word[2] >> 53) & 7);
    c->horder = (uint32_t)(((c->word[2] >> 56) | (c->word[3] << 8)) & 0x7FFF);
    if (c->hlog2 > 24)
        return fail(at(ev, 0, 0, 0, c->addr), ALB_FAULT_CONTEXT, "context %u HLOG2 %u", ctxid, c->hlog2);
    if (c->hbound == 0 || c->hbound > 8)
        return fail(at(ev, 0, 0, 0, c->addr), ALB_FAULT_CONTEXT, "context %u HBOUND %u", ctxid, c->hbound);
    if (c->hnprobe == 0 || c->hnprobe > 5)
        return fail(at(ev, 0, 0, 0, c->addr), ALB_FAULT_CONTEXT, "context %u HNPROBE %u", ctxid, c->hnprobe);
    for (probe = 0; probe < c->hnprobe; probe++) {
        uint32_t code = (c->horder >> (3 * probe)) & 7;
        if (code > ALB_SIZE_512G)
            return fail(at(ev, 0, 0, 0, c->addr), ALB_FAULT_CONTEXT, "context %u HORDER[%u] code %u", ctxid, probe, code);
    }
    return ALB_FAULT_NONE;
}

static uint32_t context_fetch(eval_t *ev, uint32_t ctxid, ctx_t *c)
{
    return context_read(ev, ctxid, c, 1);
}

/*
 * Check one radix PTE. Returns 1 for a pointer to the next level, 0 for a
 * valid leaf and -1 for a fault, with the reason in why.
 */
static int pte_check(uint64_t pte, int level, const char **why)
{
    if (!(pte & PTE_V)) {
        *why = "V clear";
        return -1;
    }
    if ((pte & PTE_W) && !(pte & PTE_R)) {
        *why = "W without R";
        return -1;
    }
    if (PTE_RSVD(pte) || PTE_PBMT(pte)) {
        *why = "reserved bits or PBMT set";
        return -1;
    }

    /* Pointer to the next level */
    if (!(pte & (PTE_R | PTE_W | PTE_X))) {
        if (level == 0) {
            *why = "pointer at level 0";
            return -1;
        }
        if (pte & (PTE_A | PTE_D | PTE_U | PTE_N)) {
            *why = "pointer with A, D, U or N set";
            return -1;
        }
        return 1;
    }

    /* Leaf */
    if (level >= 4) {
        *why = "leaf at level 4";
        return -1;
    }
    if (pte & PTE_N) {
        if (level != 0 || (PTE_PPN(pte) & 0xF) != 0x8) {
            *why = "bad Svnapot encoding";
            return -1;
        }
        return 0;
    }
    if (level > 0 && (PTE_PPN(pte) & mask_bits(9u * (unsigned)level)) != 0) {
        *why = "misaligned superpage";
        return -1;
    }
    return 0;
}

static uint32_t leaf_size(uint64_t pte, int level)
{
    if (level == 0)
        return (pte & PTE_N) ? ALB_SIZE_64K : ALB_SIZE_4K;
    return (uint32_t)level + 1;
}

/* Physical 4 KiB page of an address inside a leaf */
static uint64_t leaf_ppn(uint64_t leaf_page, uint32_t size, uint64_t addr)
{
    uint64_t low = mask_bits(size_shift[size] - 12);

    return ((leaf_page & ~low) | ((addr >> 12) & low)) & PPN_MASK;
}

/*
 * Translate a guest-physical address through the second stage. acc is the
 * access type of the final translation, or -1 for a guest table read.
 */
static uint32_t stage2(eval_t *ev, const ctx_t *c, uint64_t gpa, int acc, uint64_t *pa,
                       leaf_t *leaf)
{
    unsigned width = c->s2mode == ALB_S2_SV39X4 ? 41 : c->s2mode == ALB_S2_SV48X4 ? 50 : 59;
    int levels = c->s2mode == ALB_S2_SV39X4 ? 3 : c->s2mode == ALB_S2_SV48X4 ? 4 : 5;
    uint64_t table = c->s2root & ~3ull;
    uint64_t record_gpa = acc < 0 ? gpa : (gpa & ~0xFFFull);
    const char *why = "";
    int level;

    if (gpa >> width)
        return fail(at(ev, 0, 1, record_gpa, 0), ALB_FAULT_GUEST_PAGE, "GPA 0x%llx wider than %u bits",
                    (unsigned long long)gpa, width);

    for (level = levels - 1; level >= 0; level--) {
        uint64_t index_mask = level == levels - 1 ? 0x7FF : 0x1FF;
        uint64_t index = (gpa >> (12 + 9 * level)) & index_mask;
        uint64_t addr = ((table << 12) + index * 8) & PA_MASK;
        uint64_t pte;
        int kind;

        ev->read_level = level;
        ev->read_s2 = 1;
        ev->read_gpa = record_gpa;
        pte = read_mem(ev, addr);
        kind = pte_check(pte, level, &why);

        if (kind < 0 && !(pte & PTE_V))
            recoverable(ev);
        if (kind < 0)
            return fail(at(ev, level, 1, record_gpa, addr), ALB_FAULT_GUEST_PAGE, "S2 level %d PTE 0x%016llx at 0x%llx: %s (GPA 0x%llx)",
                        level, (unsigned long long)pte, (unsigned long long)addr, why,
                        (unsigned long long)gpa);
        if (kind > 0) {
            table = PTE_PPN(pte);
            continue;
        }

        leaf->pte = pte;
        leaf->addr = addr;
        leaf->gpa = gpa;
        leaf->level = level;
        leaf->size = leaf_size(pte, level);

        /* Check privilege and permission */
        if (!(pte & PTE_U))
            return fail(recoverable(at(ev, level, 1, record_gpa, addr)), ALB_FAULT_GUEST_PAGE, "S2 leaf 0x%016llx at 0x%llx has U clear (GPA 0x%llx)",
                        (unsigned long long)pte, (unsigned long long)addr, (unsigned long long)gpa);
        if (!access_allowed(pte, acc < 0 ? ALB_ACC_READ : (uint32_t)acc))
            return fail(recoverable(at(ev, level, 1, record_gpa, addr)), ALB_FAULT_GUEST_PAGE, "S2 leaf 0x%016llx at 0x%llx denies %s (GPA 0x%llx)",
                        (unsigned long long)pte, (unsigned long long)addr,
                        acc < 0 ? "table read" : acc == 0 ? "read" : acc == 1 ? "write" : "execute",
                        (unsigned long long)gpa);

        /* Apply the A/D rule */
        if (!(pte & PTE_A) || (acc == (int)ALB_ACC_WRITE && !(pte & PTE_D))) {
            if (!c->s2adue)
                return fail(recoverable(at(ev, level, 1, record_gpa, addr)), ALB_FAULT_GUEST_PAGE, "S2 leaf 0x%016llx at 0x%llx needs %s with S2ADUE clear",
                            (unsigned long long)pte, (unsigned long long)addr,
                            !(pte & PTE_A) ? "A" : "D");
            note_update(ev, addr, PTE_A | (acc == (int)ALB_ACC_WRITE ? PTE_D : 0), level, 1, record_gpa);
            leaf->pte |= PTE_A;
            if (acc == (int)ALB_ACC_WRITE)
                leaf->pte |= PTE_D;
        }

        *pa = (leaf_ppn(PTE_PPN(pte), leaf->size, gpa) << 12) | (gpa & 0xFFF);
        return ALB_FAULT_NONE;
    }
    return fail(at(ev, 0, 1, record_gpa, 0), ALB_FAULT_GUEST_PAGE, "S2 walk ran out of levels");
}

/* Address of a first-stage table word, through the second stage when there is one */
static uint32_t table_address(eval_t *ev, const ctx_t *c, uint64_t gaddr, uint64_t *addr,
                              leaf_t *leaf)
{
    if (c->s2mode == ALB_S2_BARE) {
        *addr = gaddr & PA_MASK;
        leaf->pte = ~0ull;
        leaf->addr = 0;
        leaf->gpa = 0;
        leaf->level = 0;
        return ALB_FAULT_NONE;
    }
    return stage2(ev, c, gaddr, -1, addr, leaf);
}

/*
 * Finish a first-stage leaf: privilege, permission and A/D, then the final
 * second-stage translation. bits holds the leaf's bits 7:0 and table_leaf
 * the second-stage leaf of the page that holds it.
 */
static uint32_t finish(eval_t *ev, const ctx_t *c, uint64_t bits, uint64_t page, uint32_t size,
                       uint64_t va, uint32_t acc, uint64_t leaf_addr, int leaf_level, leaf_t *table_leaf)
{
    uint64_t gppn = leaf_ppn(page, size, va);
    uint64_t pa;
    leaf_t final_leaf;
    uint32_t fault;

    /* Check privilege and permission */
    if (c->umode ? !(bits & PTE_U) : (bits & PTE_U) != 0)
        return fail(recoverable(at(ev, leaf_level, 0, 0, leaf_addr)), ALB_FAULT_PAGE, "S1 leaf at 0x%llx has U=%u with UMODE=%u",
                    (unsigned long long)leaf_addr, (unsigned)((bits >> 4) & 1), c->umode);
    if (!access_allowed(bits, acc))
        return fail(recoverable(at(ev, leaf_level, 0, 0, leaf_addr)), ALB_FAULT_PAGE, "S1 leaf at 0x%llx (bits 0x%02llx) denies access type %u",
                    (unsigned long long)leaf_addr, (unsigned long long)(bits & 0xFF), acc);

    /* Apply the A/D rule */
    if (!(bits & PTE_A) || (acc == ALB_ACC_WRITE && !(bits & PTE_D))) {
        if (!c->s1adue)
            return fail(recoverable(at(ev, leaf_level, 0, 0, leaf_addr)), ALB_FAULT_PAGE, "S1 leaf at 0x%llx needs %s with S1ADUE clear",
                        (unsigned long long)leaf_addr, !(bits & PTE_A) ? "A" : "D");
        if (c->s2mode != ALB_S2_BARE) {
            if (!(table_leaf->pte & PTE_W))
                return fail(recoverable(at(ev, table_leaf->level, 1, table_leaf->gpa, table_leaf->addr)), ALB_FAULT_GUEST_PAGE, "S2 leaf 0x%016llx at 0x%llx denies the S1 A/D update",
                            (unsigned long long)table_leaf->pte, (unsigned long long)table_leaf->addr);
            if (!(table_leaf->pte & PTE_D)) {
                if (!c->s2adue)
                    return fail(recoverable(at(ev, table_leaf->level, 1, table_leaf->gpa, table_leaf->addr)), ALB_FAULT_GUEST_PAGE,
                                "S2 leaf at 0x%llx needs D for the S1 A/D update with S2ADUE clear",
                                (unsigned long long)table_leaf->addr);
                note_update(ev, table_leaf->addr, PTE_D, table_leaf->level, 1, table_leaf->gpa);
            }
        }
        note_update(ev, leaf_addr, PTE_A | (acc == ALB_ACC_WRITE ? PTE_D : 0), leaf_level, 0, 0);
        bits |= PTE_A;
        if (acc == ALB_ACC_WRITE)
            bits |= PTE_D;
    }

    /* Translate the final guest page */
    if (c->s2mode == ALB_S2_BARE) {
        ev->ppn = gppn;
        ev->size = size;
        ev->span = size;
        ev->perm = (uint32_t)(bits & 0xFF);
        return ALB_FAULT_NONE;
    }
    fault = stage2(ev, c, (gppn << 12) | (va & 0xFFF), (int)acc, &pa, &final_leaf);
    if (fault)
        return fault;
    ev->ppn = (pa >> 12) & PPN_MASK;
    ev->size = final_leaf.size < size ? final_leaf.size : size;
    ev->span = size;
    ev->perm = (uint32_t)((bits & (PTE_G | PTE_U)) | PTE_V | PTE_A |
                          (bits & final_leaf.pte & (PTE_R | PTE_W | PTE_X | PTE_D)));
    return ALB_FAULT_NONE;
}

static uint32_t walk_radix(eval_t *ev, const ctx_t *c, uint64_t va, uint32_t acc)
{
    int levels = c->s1mode == ALB_S1_SV39 ? 3 : c->s1mode == ALB_S1_SV48 ? 4 : 5;
    unsigned va_bits = 12 + 9 * (unsigned)levels;
    uint64_t top = va >> (va_bits - 1);
    uint64_t table = c->s1root;
    const char *why = "";
    int level;

    /* Check the canonical form */
    if (top != 0 && top != mask_bits(64 - (va_bits - 1)))
        return fail(ev, ALB_FAULT_PAGE, "VA 0x%llx not canonical for %u bits", (unsigned long long)va,
                    va_bits);

    for (level = levels - 1; level >= 0; level--) {
        uint64_t index = (va >> (12 + 9 * level)) & 0x1FF;
        uint64_t gaddr = (table << 12) + index * 8;
        uint64_t addr;
        leaf_t table_leaf;
        uint64_t pte;
        int kind;

        if (table_address(ev, c, gaddr, &addr, &table_leaf))
            return ev->fault;
        ev->read_level = level;
        ev->read_s2 = 0;
        ev->read_gpa = 0;
        pte = read_mem(ev, addr);
        kind = pte_check(pte, level, &why);
        if (kind < 0 && !(pte & PTE_V))
            recoverable(ev);
        if (kind < 0)
            return fail(at(ev, level, 0, 0, addr), ALB_FAULT_PAGE, "S1 level %d PTE 0x%016llx at 0x%llx: %s", level,
                        (unsigned long long)pte, (unsigned long long)addr, why);
        if (kind > 0) {
            table = PTE_PPN(pte);
            continue;
        }
        return finish(ev, c, pte & 0xFF, PTE_PPN(pte), leaf_size(pte, level), va, acc, addr, level,
                      &table_leaf);
    }
    return fail(ev, ALB_FAULT_PAGE, "S1 walk ran out of levels");
}

static uint32_t fold(uint64_t value, uint32_t width)
{
    uint32_t folded = 0;

    if (width == 0)
        return 0;
    while (value) {
        folded ^= (uint32_t)(value & mask_bits(width));
        value >>= width;
    }
    return folded;
}

static uint32_t walk_hashed(eval_t *ev, const ctx_t *c, uint32_t ctxid, uint64_t va, uint32_t acc)
{
    uint64_t top = va >> 56;
    uint32_t probe;

    /* Check the canonical form */
    if (top != 0 && top != 0xFF)
        return fail(ev, ALB_FAULT_PAGE, "VA 0x%llx not canonical for 57 bits", (unsigned long long)va);

    for (probe = 0; probe < c->hnprobe; probe++) {
        uint32_t size = (c->horder >> (3 * probe)) & 7;
        unsigned shift = size_shift[size];
        uint64_t vpn = (va & mask_bits(57)) >> shift;
        uint32_t index = fold(vpn, c->hlog2) ^ fold(ctxid, c->hlog2);
        uint32_t visited[8];
        uint32_t read = 0;
        uint64_t last_bucket = 0;

        for (;;) {
            uint64_t gaddr = (c->hbase << 12) + 64ull * index;
            uint64_t addr;
            uint64_t next = 0;
            leaf_t table_leaf;
            uint32_t i;
            int entry;

            /* Bound the chain and catch a loop */
            for (i = 0; i < read; i++) {
                if (visited[i] == index)
                    return fail(at(ev, 0, 0, 0, last_bucket), ALB_FAULT_HASH_CHAIN, "chain returns to bucket %u (size %u)", index,
                                size);
            }
            if (read == c->hbound)
                return fail(at(ev, 0, 0, 0, last_bucket), ALB_FAULT_HASH_CHAIN, "chain longer than %u buckets (size %u)", c->hbound,
                            size);
            visited[read++] = index;

            if (table_address(ev, c, gaddr, &addr, &table_leaf))
                return ev->fault;
            last_bucket = addr;
            ev->read_level = 0;
            ev->read_s2 = 0;
            ev->read_gpa = 0;

            /* Compare the four entries, lowest first */
            for (entry = 0; entry < 4; entry++) {
                uint64_t low = read_mem(ev, addr + 16ull * entry);
                uint64_t high = read_mem(ev, addr + 16ull * entry + 8);
                uint64_t page = (low >> 12) & PPN_MASK;

                next |= (low >> 56) << (8 * entry);
                if (!(low & PTE_V) || (high & 0xFFFF) != ctxid || ((low >> 8) & 7) != size ||
                    ((high >> 16) & mask_bits(45)) != vpn)
                    continue;

                /* Check the hit entry like a leaf */
                if ((low & PTE_W) && !(low & PTE_R))
                    return fail(at(ev, 0, 0, 0, addr + 16ull * entry), ALB_FAULT_PAGE, "hashed entry at 0x%llx: W without R",
                                (unsigned long long)(addr + 16ull * entry));
                if ((low & (1ull << 11)) || (high >> 61))
                    return fail(at(ev, 0, 0, 0, addr + 16ull * entry), ALB_FAULT_PAGE, "hashed entry at 0x%llx: reserved bits set",
                                (unsigned long long)(addr + 16ull * entry));
                if (page & mask_bits(shift - 12))
                    return fail(at(ev, 0, 0, 0, addr + 16ull * entry), ALB_FAULT_PAGE, "hashed entry at 0x%llx: PPN 0x%llx misaligned",
                                (unsigned long long)(addr + 16ull * entry), (unsigned long long)page);
                return finish(ev, c, low & 0xFF, page, size, va, acc, addr + 16ull * entry, 0,
                              &table_leaf);
            }

            /* Follow the overflow pointer */
            if (!(next & (1ull << 31)))
                break;
            index = (uint32_t)(next & 0xFFFFFF);
        }
    }
    return fail(recoverable(ev), ALB_FAULT_PAGE, "no hashed entry for VA 0x%llx in %u sizes", (unsigned long long)va,
                c->hnprobe);
}

static void evaluate(uint32_t ctxid, uint64_t va, uint32_t acc, uint64_t t, int record, eval_t *ev)
{
    ctx_t c;

    /* Handle the reserved access code as a read */
    if (acc > ALB_ACC_EXEC)
        acc = ALB_ACC_READ;

    ev->t = t;
    ev->read_count = 0;
    ev->record = record;
    ev->fault = ALB_FAULT_NONE;
    ev->ppn = 0;
    ev->size = 0;
    ev->span = 0;
    ev->perm = 0;
    ev->recov = 0;
    ev->stall = 0;
    ev->updates = 0;
    ev->updates_kept = 0;
    ev->update_addr = 0;
    ev->why[0] = 0;
    ev->error_table = 0;
    ev->error_context = 0;
    ev->read_level = 0;
    ev->read_s2 = 0;
    ev->read_gpa = 0;
    ev->error_seen = 0;
    at(ev, 0, 0, 0, 0);

    if (context_fetch(ev, ctxid, &c))
        goto faulted;

    /* Both stages bare */
    if (c.s1mode == ALB_S1_BARE && c.s2mode == ALB_S2_BARE) {
        if (va >> 56) {
            fail(ev, ALB_FAULT_ACCESS, "bare VA 0x%llx above 56 bits", (unsigned long long)va);
            goto faulted;
        }
        ev->ppn = (va >> 12) & PPN_MASK;
        ev->size = ALB_SIZE_4K;
        ev->span = ALB_SIZE_4K;
        ev->perm = (uint32_t)(BARE_S1_PERM | (c.umode ? PTE_U : 0));
        return;
    }

    /* Bare first stage over a second stage */
    if (c.s1mode == ALB_S1_BARE) {
        uint64_t pa;
        leaf_t final_leaf;

        if (stage2(ev, &c, va, (int)acc, &pa, &final_leaf))
            goto faulted;
        ev->ppn = (pa >> 12) & PPN_MASK;
        ev->size = final_leaf.size;
        ev->span = final_leaf.size;
        ev->perm = (uint32_t)((c.umode ? PTE_U : 0) | PTE_V | PTE_A |
                              (final_leaf.pte & (PTE_R | PTE_W | PTE_X | PTE_D)));
        return;
    }

    if (c.s1mode == ALB_S1_HASHED) {
        if (walk_hashed(ev, &c, ctxid, va, acc))
            goto faulted;
    } else if (walk_radix(ev, &c, va, acc)) {
        goto faulted;
    }
    return;

faulted:
    ev->ppn = 0;
    ev->size = 0;
    ev->span = 0;
    ev->perm = 0;

    /*
     * Keep the updates made ahead of the fault apart. The answer needs none of
     * them, but memory may hold them: a guest-page fault on the final page
     * leaves the first-stage A and D set.
     */
    ev->updates_kept = ev->updates;
    ev->updates = 0;
}

/* ------------------------------------------------------------------------ */
/* Interface */

static eval_t scratch;

/* Page-request classification of the last prediction and of the last accepted response */
static int last_recov;
static int last_stall;
static int check_stalls;

/* ------------------------------------------------------------------------ */
/* Requests outstanding in the block, for the A/D update rule */

typedef struct {
    uint32_t client;
    uint32_t tag;
    uint32_t ctxid;
    uint64_t va;
    uint32_t acc;
    uint64_t accept;
} request_t;

#define REQUESTS_MAX 1024

static request_t requests[REQUESTS_MAX];
static uint32_t request_count;
static int requests_followed;
static char amo_error[768];
static eval_t amo_scratch;

static const char *size_name(uint32_t size)
{
    static const char *names[8] = {"4K", "64K", "2M", "1G", "512G", "size5", "size6", "size7"};
    return names[size & 7];
}

static inval_t *inval_append(uint32_t kind, uint64_t cycle)
{
    inval_t *entry;
    uint32_t client;

    if (inval_count == inval_capacity) {
        uint32_t capacity = inval_capacity ? inval_capacity * 2 : 64;
        inval_t *grown = (inval_t *)realloc(invals, capacity * sizeof(inval_t));
        if (!grown) {
            fprintf(stderr, "alb_model: out of memory\n");
            exit(2);
        }
        invals = grown;
        inval_capacity = capacity;
    }
    if (inval_count > 0 && invals[inval_count - 1].cycle > cycle)
        inval_unordered = 1;
    entry = &invals[inval_count++];
    memset(entry, 0, sizeof(*entry));
    entry->kind = kind;
    entry->cycle = cycle;
    entry->sync = NEVER;
    for (client = 0; client < CLIENTS; client++)
        entry->shootdown[client] = NEVER;
    return entry;
}

void alb_model_reset(void)
{
    image_free();
    free(invals);
    invals = NULL;
    inval_count = 0;
    inval_capacity = 0;
    inval_unordered = 0;
    memset(client_next, 0, sizeof(client_next));
    ring_tail = 0;
    amo_violations = 0;
    last_error[0] = 0;
    amo_error[0] = 0;
    request_count = 0;
    requests_followed = 0;
    last_recov = 0;
    last_stall = 0;
    check_stalls = 0;
}

void alb_model_dut_reset(uint64_t cycle)
{
    static const uint32_t offsets[] = {ALB_REG_CTRL, ALB_REG_CTX_BASE_LO, ALB_REG_CTX_BASE_HI,
                                       ALB_REG_CTX_NUM, ALB_REG_CMDQ_BASE_LO, ALB_REG_CMDQ_BASE_HI,
                                       ALB_REG_CMDQ_TAIL, ALB_REG_CMDQ_CTRL};
    uint32_t client;
    uint32_t i;

    for (i = 0; i < sizeof(offsets) / sizeof(offsets[0]); i++)
        image_write(REG_KEY(offsets[i]), 0, cycle);
    image_write(REG_KEY(ALB_REG_CMDQ_LOG2), 2, cycle);
    ring_tail = 0;

    /* Drop commands that the reset took away before they completed */
    for (i = 0; i < inval_count; i++) {
        if (invals[i].sync == NEVER)
            invals[i].dropped = 1;
    }
    for (client = 0; client < CLIENTS; client++)
        client_next[client] = inval_count;

    /* Drop the requests that the reset took away */
    request_count = 0;
}

void alb_model_set_ad_strict(int on)
{
    ad_strict = on;
}

void alb_model_set_error_records(int strict)
{
    error_records_strict = strict;
}

void alb_mem_write64(uint64_t addr, uint64_t data, uint64_t cycle)
{
    image_write(addr & PA_MASK & ~7ull, data, cycle);
}

uint64_t alb_mem_read64(uint64_t addr)
{
    return image_current(addr & PA_MASK & ~7ull);
}

void alb_model_request(uint32_t client, uint32_t tag, uint32_t ctxid, uint64_t va, uint32_t acc,
                       uint64_t cycle)
{
    requests_followed = 1;
    if (request_count == REQUESTS_MAX) {
        fprintf(stderr, "alb_model: more than %u requests outstanding\n", REQUESTS_MAX);
        exit(2);
    }
    requests[request_count].client = client;
    requests[request_count].tag = tag;
    requests[request_count].ctxid = ctxid & 0xFFFF;
    requests[request_count].va = va;
    requests[request_count].acc = acc > ALB_ACC_EXEC ? ALB_ACC_READ : acc;
    requests[request_count].accept = cycle;
    request_count++;
}

void alb_model_request_done(uint32_t client, uint32_t tag)
{
    uint32_t i;

    for (i = 0; i < request_count; i++) {
        if (requests[i].client == client && requests[i].tag == tag) {
            requests[i] = requests[--request_count];
            return;
        }
    }
}

/*
 * Bits of an update at key that one request's walk needs at some instant
 * from its acceptance to the update, with the word read as cmp. A walk that
 * faults needs the updates it made before the fault.
 */
static uint64_t request_needs(const request_t *request, uint64_t key, uint64_t cmp, uint64_t cycle)
{
    uint64_t t = request->accept;
    uint64_t bits = 0;
    uint32_t i;

    for (;;) {
        uint64_t next = NEVER;

        amo_scratch.error_from = 0;
        amo_scratch.error_to = 0;
        evaluate(request->ctxid, request->va, request->acc, t, 1, &amo_scratch);
        for (i = 0; i < amo_scratch.updates + amo_scratch.updates_kept && i < UPDATES_MAX; i++) {
            if (amo_scratch.update_word[i] == key && amo_scratch.update_value[i] == cmp)
                bits |= amo_scratch.update_bits[i];
        }
        for (i = 0; i < amo_scratch.read_count; i++) {
            uint64_t change = image_next_change(amo_scratch.reads[i], t);
            if (change < next)
                next = change;
        }
        if (next == NEVER || next > cycle)
            break;
        t = next;
    }
    return bits;
}

uint64_t alb_mem_amo_compare64(uint64_t addr, uint64_t cmp, uint64_t swap, uint64_t cycle)
{
    uint64_t key = addr & PA_MASK & ~7ull;
    uint64_t old = image_current(key);
    uint64_t flags = PTE_A | PTE_D;
    uint64_t needed = (swap & ~cmp) & flags;
    uint64_t covered = 0;
    uint32_t i;

    /* Check that an update only sets A and D */
    if ((swap & ~flags) != (cmp & ~flags) || (cmp & ~swap & flags) != 0 || swap == cmp) {
        amo_violations++;
        snprintf(amo_error, sizeof(amo_error),
                 "AtomicCompare at 0x%llx cycle %llu changes more than setting A/D: compare 0x%016llx "
                 "swap 0x%016llx",
                 (unsigned long long)key, (unsigned long long)cycle, (unsigned long long)cmp,
                 (unsigned long long)swap);
        snprintf(last_error, sizeof(last_error), "%s", amo_error);
    } else if (requests_followed && old == cmp) {
        /*
         * Check that an outstanding request needs every bit that the update
         * sets. A failed compare changes nothing, and the walk that read a
         * copy older than the block's own update restarts.
         */
        for (i = 0; i < request_count && (covered & needed) != needed; i++) {
            if (requests[i].accept <= cycle)
                covered |= request_needs(&requests[i], key, cmp, cycle);
        }
        if ((covered & needed) != needed) {
            int length;
            uint32_t shown = 0;

            amo_violations++;
            length = snprintf(amo_error, sizeof(amo_error),
                              "AtomicCompare at 0x%llx cycle %llu (compare 0x%016llx swap 0x%016llx) sets %s%s that no "
                              "outstanding request needs over the image since its acceptance (%u outstanding)",
                              (unsigned long long)key, (unsigned long long)cycle, (unsigned long long)cmp,
                              (unsigned long long)swap, (needed & ~covered & PTE_A) ? "A" : "",
                              (needed & ~covered & PTE_D) ? "D" : "", request_count);

            /* Name the requests whose walk at the update reaches the word's line */
            for (i = 0; i < request_count && shown < 3; i++) {
                uint32_t j;
                int reaches = 0;

                evaluate(requests[i].ctxid, requests[i].va, requests[i].acc, cycle, 1, &amo_scratch);
                for (j = 0; j < amo_scratch.read_count; j++)
                    reaches |= (amo_scratch.reads[j] >> 6) == (key >> 6);
                if (!reaches || length >= (int)sizeof(amo_error) - 1)
                    continue;
                length += snprintf(amo_error + length, sizeof(amo_error) - (size_t)length,
                                   "; client %u tag %u ctx %u va 0x%llx acc %u accepted %llu: fault %u %s",
                                   requests[i].client, requests[i].tag, requests[i].ctxid,
                                   (unsigned long long)requests[i].va, requests[i].acc,
                                   (unsigned long long)requests[i].accept, amo_scratch.fault, amo_scratch.why);
                shown++;
            }
            snprintf(last_error, sizeof(last_error), "%s", amo_error);
        }
    }
    if (old == cmp)
        image_write(key, swap, cycle);
    return old;
}

const char *alb_model_amo_error(void)
{
    return amo_error;
}

void alb_mem_error(uint64_t addr, uint64_t cycle)
{
    image_write(ERROR_KEY(addr), 1, cycle);
}

void alb_mem_amo_error(uint64_t addr, uint64_t cycle)
{
    image_write(AMO_ERROR_KEY(addr), 1, cycle);
}

uint32_t alb_model_amo_violations(void)
{
    return amo_violations;
}

/* Log the commands that a tail write makes visible */
static void ring_advance(uint32_t tail, uint64_t cycle)
{
    uint64_t base = ((uint64_t)(image_current(REG_KEY(ALB_REG_CMDQ_BASE_HI)) & 0x00FFFFFFu) << 32) |
                    (image_current(REG_KEY(ALB_REG_CMDQ_BASE_LO)) & 0xFFFFFFC0u);
    uint32_t log2 = (uint32_t)image_current(REG_KEY(ALB_REG_CMDQ_LOG2)) & 0x1F;
    uint32_t mask;

    if (log2 < 2)
        log2 = 2;
    if (log2 > 16)
        log2 = 16;
    mask = (1u << log2) - 1;
    tail &= mask;
    ring_tail &= mask;
    while (ring_tail != tail) {
        uint64_t low = image_current((base + 16ull * ring_tail) & PA_MASK);
        uint64_t high = image_current((base + 16ull * ring_tail + 8) & PA_MASK);
        uint32_t op = (uint32_t)(low & 0xFF);

        /* Skip an INVAL of an illegal scope, which is never executed */
        if (op == 0x01 && ((low >> 8) & 7) <= ALB_SCOPE_ALL) {
            inval_t *entry = inval_append(KIND_INVAL, cycle);
            entry->scope = (uint32_t)((low >> 8) & 7);
            entry->ctxid = (uint32_t)((low >> 16) & 0xFFFF);
            entry->asid = (uint32_t)((low >> 32) & 0xFFFF);
            entry->vmid = (uint32_t)((low >> 48) & 0x3FFF);
            entry->va = high;
        } else if (op == 0x02) {
            inval_append(KIND_SYNC, cycle);
        }
        ring_tail = (ring_tail + 1) & mask;
    }
}

void alb_model_reg_write(uint32_t offset, uint32_t value, uint64_t cycle)
{
    offset &= 0xFFCu;
    if (offset == ALB_REG_CTX_NUM && value > 65536u)
        value = 65536u;
    image_write(REG_KEY(offset), value, cycle);

    /* Follow the command ring */
    if (offset == ALB_REG_CMDQ_LOG2)
        ring_tail = 0;
    if (offset == ALB_REG_CMDQ_TAIL)
        ring_advance(value & 0xFFFF, cycle);
}

void alb_model_inval(uint32_t scope, uint32_t ctxid, uint32_t asid, uint32_t vmid, uint64_t va,
                     uint64_t cycle)
{
    inval_t *entry = inval_append(KIND_INVAL, cycle);

    entry->scope = scope;
    entry->ctxid = ctxid & 0xFFFF;
    entry->asid = asid & 0xFFFF;
    entry->vmid = vmid & 0x3FFF;
    entry->va = va;
}

void alb_model_sync(uint64_t cycle)
{
    uint32_t marker;
    uint32_t i;

    /* Complete the oldest SYNC command, or every INVAL when there is none */
    for (marker = 0; marker < inval_count; marker++) {
        if (invals[marker].kind == KIND_SYNC && invals[marker].sync == NEVER && !invals[marker].dropped)
            break;
    }
    for (i = 0; i < marker && i < inval_count; i++) {
        if (invals[i].sync == NEVER && !invals[i].dropped)
            invals[i].sync = cycle;
    }
    if (marker < inval_count)
        invals[marker].sync = cycle;
}

/* Fields of an INVAL that its scope uses */
static int inval_same(const inval_t *entry, uint32_t scope, uint32_t ctxid, uint32_t asid,
                      uint32_t vmid, uint64_t va)
{
    if (entry->scope != scope)
        return 0;
    switch (scope) {
    case ALB_SCOPE_VA:
        return entry->asid == asid && entry->vmid == vmid && (entry->va >> 12) == (va >> 12);
    case ALB_SCOPE_ASID:
        return entry->asid == asid && entry->vmid == vmid;
    case ALB_SCOPE_VMID:
        return entry->vmid == vmid;
    case ALB_SCOPE_CTX:
        return entry->ctxid == ctxid && entry->asid == asid && entry->vmid == vmid;
    default:
        return 1;
    }
}

int alb_model_shootdown(uint32_t client, uint32_t scope, uint32_t ctxid, uint32_t asid, uint32_t vmid,
                        uint64_t va, uint64_t cycle)
{
    uint32_t i;

    if (client >= CLIENTS) {
        snprintf(last_error, sizeof(last_error), "shootdown to client %u out of range", client);
        return 1;
    }
    ctxid &= 0xFFFF;
    asid &= 0xFFFF;
    vmid &= 0x3FFF;
    for (i = client_next[client]; i < inval_count; i++) {
        inval_t *entry = &invals[i];
        if (entry->kind != KIND_INVAL || entry->dropped)
            continue;
        if (inval_same(entry, scope, ctxid, asid, vmid, va)) {
            entry->shootdown[client] = cycle;
            client_next[client] = i + 1;
            return 0;
        }
    }
    snprintf(last_error, sizeof(last_error),
             "shootdown to client %u at cycle %llu (scope %u ctx %u asid %u vmid %u va 0x%llx) matches no "
             "issued INVAL",
             client, (unsigned long long)cycle, scope, ctxid, asid, vmid, (unsigned long long)va);
    return 1;
}

/* Shift of the page that an INVAL by VA must cover for one response */
static unsigned inval_shift(const ctx_t *c, uint32_t fault, uint32_t span)
{
    if (fault == ALB_FAULT_NONE)
        return span <= ALB_SIZE_512G ? size_shift[span] : 12;
    if (c->s1mode == ALB_S1_SV39)
        return 30;
    if (c->s1mode != ALB_S1_BARE)
        return 39;
    if (c->s2mode == ALB_S2_SV39X4)
        return 30;
    if (c->s2mode != ALB_S2_BARE)
        return 39;
    return 12;
}

static int inval_covers(const inval_t *inval, uint32_t ctxid, uint64_t va, uint32_t fault,
                        uint32_t span)
{
    eval_t ev;
    ctx_t c;
    uint32_t vmid;

    if (inval->scope == ALB_SCOPE_ALL)
        return 1;
    if (inval->scope == ALB_SCOPE_CTX)
        return inval->ctxid == ctxid;

    /* A context or disabled fault carries no ASID or VMID */
    if (fault == ALB_FAULT_CONTEXT || fault == ALB_FAULT_DISABLED)
        return 0;

    /* Read the context as it stood when the INVAL was issued */
    memset(&ev, 0, sizeof(ev));
    ev.t = inval->cycle;
    if (context_read(&ev, ctxid, &c, 0))
        return 0;
    vmid = c.s2mode == ALB_S2_BARE ? 0 : c.vmid;
    if (inval->vmid != vmid)
        return 0;
    if (inval->scope == ALB_SCOPE_VMID)
        return 1;
    if (inval->asid != c.asid)
        return 0;
    if (inval->scope == ALB_SCOPE_ASID)
        return 1;
    if (inval->scope == ALB_SCOPE_VA)
        return ((inval->va ^ va) >> inval_shift(&c, fault, span)) == 0;
    return 0;
}

int alb_model_in_scope(uint32_t scope, uint32_t cmd_ctxid, uint32_t asid, uint32_t vmid, uint64_t cmd_va,
                       uint32_t ctxid, uint64_t va, uint32_t fault, uint32_t span, uint64_t cycle)
{
    inval_t inval;

    memset(&inval, 0, sizeof(inval));
    inval.kind = KIND_INVAL;
    inval.scope = scope;
    inval.ctxid = cmd_ctxid & 0xFFFF;
    inval.asid = asid & 0xFFFF;
    inval.vmid = vmid & 0x3FFF;
    inval.va = cmd_va;
    inval.cycle = cycle;
    if (scope > ALB_SCOPE_ALL)
        return 0;
    return inval_covers(&inval, ctxid & 0xFFFF, va, fault, span);
}

/* Whether memory holds every A/D update of the walk by cycle t */
static int updates_made(const eval_t *ev, uint64_t t)
{
    uint32_t i;

    if (ev->updates > UPDATES_MAX)
        return 0;
    for (i = 0; i < ev->updates; i++) {
        if ((image_value_at(ev->update_word[i], t) & ev->update_bits[i]) != ev->update_bits[i])
            return 0;
    }
    return 1;
}

static int result_equal(const eval_t *ev, uint32_t fault, uint64_t ppn, uint32_t size, uint32_t span,
                        uint32_t perm)
{
    return ev->fault == fault && ev->ppn == ppn && ev->size == size && ev->span == span &&
           ev->perm == perm;
}

static int describe(char *text, size_t length, uint32_t fault, uint64_t ppn, uint32_t size,
                    uint32_t span, uint32_t perm)
{
    return snprintf(text, length, "fault=%u ppn=0x%llx size=%s span=%s perm=0x%02x", fault,
                    (unsigned long long)ppn, size_name(size), size_name(span), perm);
}

int alb_model_check(uint32_t client, uint32_t ctxid, uint64_t va, uint32_t acc, uint64_t t_accept,
                    uint64_t t_rsp, uint32_t fault, uint64_t ppn, uint32_t size, uint32_t span,
                    uint32_t perm)
{
    uint64_t start = t_accept;
    uint64_t t;
    uint64_t lenient_at = NEVER;
    uint64_t lenient_addr = 0;
    uint64_t after_inval = NEVER;
    uint32_t instants = 0;
    char expected[160] = "";
    char seen[160];
    char first_why[200] = "";
    int stalls_only = 0;
    uint32_t i;

    ctxid &= 0xFFFF;
    last_error[0] = 0;
    check_stalls = 0;

    /* Skip the INVALs issued before acceptance when the log is in cycle order */
    i = 0;
    if (!inval_unordered) {
        uint32_t high = inval_count;
        while (i < high) {
            uint32_t middle = (i + high) / 2;
            if (invals[middle].cycle > t_accept)
                high = middle;
            else
                i = middle + 1;
        }
    }

    /*
     * Raise the window start to the tail write of every covered INVAL that
     * the client took as a shootdown, or whose SYNC completed, before the
     * response.
     */
    for (; i < inval_count; i++) {
        const inval_t *inval = &invals[i];
        uint64_t seen_at = client < CLIENTS ? inval->shootdown[client] : NEVER;
        if (inval->sync < seen_at)
            seen_at = inval->sync;
        if (inval->kind == KIND_INVAL && inval->cycle > start && seen_at < t_rsp &&
            inval_covers(inval, ctxid, va, fault, span)) {
            start = inval->cycle;
            after_inval = inval->cycle;
        }
    }

    /* Walk at the window start and at every change of a word the walk read */
    t = start;
    for (;;) {
        uint64_t next = NEVER;

        /* An error excuses a fault only if the walk at this instant reached its line before it */
        scratch.error_from = t;
        scratch.error_to = t_rsp;
        evaluate(ctxid, va, acc, t, 1, &scratch);
        instants++;
        if (instants == 1) {
            describe(expected, sizeof(expected), scratch.fault, scratch.ppn, scratch.size, scratch.span,
                     scratch.perm);
            snprintf(first_why, sizeof(first_why), "%s", scratch.why);
        }
        if (fault == ALB_FAULT_ACCESS && scratch.error_table && ppn == 0 && size == 0 && span == 0 &&
            perm == 0)
            return 0;
        if (fault == ALB_FAULT_CONTEXT && scratch.error_context && ppn == 0 && size == 0 && span == 0 &&
            perm == 0)
            return 0;
        if (result_equal(&scratch, fault, ppn, size, span, perm)) {
            /*
             * The walk's own updates must be in memory by the response. A fault
             * that a STALL context stalls is accepted, and the search goes on for
             * an instant whose walk would have answered it.
             */
            if (scratch.updates == 0 || !ad_strict || updates_made(&scratch, t_rsp)) {
                if (fault == ALB_FAULT_NONE || !scratch.recov || !scratch.stall)
                    return 0;
                stalls_only = 1;
            } else if (lenient_at == NEVER) {
                lenient_at = t;
                lenient_addr = scratch.update_addr;
            }
        }
        for (i = 0; i < scratch.read_count; i++) {
            uint64_t change = image_next_change(scratch.reads[i], t);
            if (change < next)
                next = change;
        }
        if (next == NEVER || next > t_rsp)
            break;
        t = next;
    }
    if (stalls_only) {
        check_stalls = 1;
        return 0;
    }

    /* Explain the failure on one line */
    describe(seen, sizeof(seen), fault, ppn, size, span, perm);
    if (lenient_at != NEVER) {
        snprintf(last_error, sizeof(last_error),
                 "client %u ctx %u va 0x%llx acc %u: response %s matches the walk at cycle %llu only with "
                 "an A/D update of 0x%llx that memory had not made by cycle %llu",
                 client, ctxid, (unsigned long long)va, acc, seen, (unsigned long long)lenient_at,
                 (unsigned long long)lenient_addr, (unsigned long long)t_rsp);
    } else {
        snprintf(last_error, sizeof(last_error),
                 "client %u ctx %u va 0x%llx acc %u accepted %llu sent %llu: expected %s%s%s%s (cycle %llu, "
                 "%u instants tried%s) seen %s",
                 client, ctxid, (unsigned long long)va, acc, (unsigned long long)t_accept,
                 (unsigned long long)t_rsp, expected, first_why[0] ? " [" : "", first_why,
                 first_why[0] ? "]" : "", (unsigned long long)start, instants,
                 after_inval != NEVER ? ", window starts at a covered INVAL" : "", seen);
    }
    return 1;
}

/* Fault record of the walk just evaluated */
static void make_record(const eval_t *ev, uint32_t client, uint32_t tag, uint32_t ctxid, uint64_t va,
                        uint32_t acc, uint64_t word[4])
{
    word[0] = (uint64_t)(ev->fault & 0xF) | (uint64_t)(acc & 3) << 4 | (uint64_t)ev->record_s2 << 6 |
              (uint64_t)(client & 0xF) << 8 | (uint64_t)(ev->record_level & 7) << 12 |
              (uint64_t)(tag & 0xFF) << 16 | (uint64_t)(ctxid & 0xFFFF) << 32;
    word[1] = va & ~0xFFFull;
    word[2] = ev->record_s2 ? ev->record_gpa : 0;
    word[3] = ev->record_addr;
}

/*
 * Record check of both rings. A page-request record must give a recoverable
 * fault of a STALL context, and its PR and STAG fields are left to the caller.
 */
static int check_record(uint32_t client, uint32_t tag, uint32_t ctxid, uint64_t va, uint32_t acc,
                        uint64_t t_accept, uint64_t t_rsp, uint64_t word0, uint64_t word1, uint64_t word2,
                        uint64_t word3, int page_request)
{
    uint64_t seen[4];
    uint64_t expected[4] = {0, 0, 0, 0};
    uint64_t fixed = 0xFFFF00FF0F3Full;
    uint32_t cause = (uint32_t)(word0 & 0xF);
    uint64_t t = t_accept;
    int first = 1;
    int first_error = 1;
    uint32_t i;

    if (page_request)
        word0 &= ~(PRQ_PR_BIT | PRQ_STAG_MASK);
    seen[0] = word0;
    seen[1] = word1;
    seen[2] = word2;
    seen[3] = word3;
    ctxid &= 0xFFFF;
    last_error[0] = 0;

    /* Walk at acceptance and at every change of a word the walk read */
    for (;;) {
        uint64_t record[4];
        uint64_t next = NEVER;

        scratch.error_from = t;
        scratch.error_to = t_rsp;
        evaluate(ctxid, va, acc, t, 1, &scratch);
        make_record(&scratch, client, tag, ctxid, va, acc, record);
        if (first) {
            memcpy(expected, record, sizeof(expected));
            first = 0;
        }
        if (scratch.fault != ALB_FAULT_NONE && scratch.fault != ALB_FAULT_DISABLED &&
            (!page_request || (scratch.recov && scratch.stall)) && memcmp(record, seen, sizeof(record)) == 0)
            return 0;

        /*
         * An injected AXI error leaves only the request fields to check, or
         * in strict mode gives the record of the first read that erred.
         */
        if (page_request) {
            /* An injected error never gives a page request */
        } else if (error_records_strict && scratch.error_seen &&
            ((cause == ALB_FAULT_ACCESS && scratch.error_table) ||
             (cause == ALB_FAULT_CONTEXT && scratch.error_context))) {
            uint64_t error_record[4];

            scratch.fault = cause;
            at(&scratch, (int)scratch.error_level, scratch.error_s2, scratch.error_gpa, scratch.error_addr);
            make_record(&scratch, client, tag, ctxid, va, acc, error_record);
            if (first_error) {
                memcpy(expected, error_record, sizeof(expected));
                first_error = 0;
            }
            if (memcmp(error_record, seen, sizeof(error_record)) == 0)
                return 0;
        } else if (!error_records_strict &&
                   ((cause == ALB_FAULT_ACCESS && scratch.error_table) ||
                    (cause == ALB_FAULT_CONTEXT && scratch.error_context)) &&
                   ((record[0] ^ word0) & fixed & ~0xFull) == 0 && record[1] == word1) {
            return 0;
        }

        for (i = 0; i < scratch.read_count; i++) {
            uint64_t change = image_next_change(scratch.reads[i], t);
            if (change < next)
                next = change;
        }
        if (next == NEVER || next > t_rsp)
            break;
        t = next;
    }

    snprintf(last_error, sizeof(last_error),
             "%s record for client %u tag %u ctx %u va 0x%llx acc %u: expected %016llx %016llx %016llx "
             "%016llx seen %016llx %016llx %016llx %016llx",
             page_request ? "page-request" : "fault", client, tag, ctxid, (unsigned long long)va, acc, (unsigned long long)expected[0],
             (unsigned long long)expected[1], (unsigned long long)expected[2],
             (unsigned long long)expected[3], (unsigned long long)word0, (unsigned long long)word1,
             (unsigned long long)word2, (unsigned long long)word3);
    return 1;
}

int alb_model_check_record(uint32_t client, uint32_t tag, uint32_t ctxid, uint64_t va, uint32_t acc,
                           uint64_t t_accept, uint64_t t_rsp, uint64_t word0, uint64_t word1,
                           uint64_t word2, uint64_t word3)
{
    return check_record(client, tag, ctxid, va, acc, t_accept, t_rsp, word0, word1, word2, word3, 0);
}

int alb_model_check_prq_record(uint32_t client, uint32_t tag, uint32_t ctxid, uint64_t va, uint32_t acc,
                               uint64_t t_from, uint64_t t_to, uint64_t word0, uint64_t word1,
                               uint64_t word2, uint64_t word3)
{
    return check_record(client, tag, ctxid, va, acc, t_from, t_to, word0, word1, word2, word3, 1);
}

int alb_model_check_stalls(void)
{
    return check_stalls;
}

int alb_model_last_recoverable(void)
{
    return last_recov;
}

int alb_model_last_stall(void)
{
    return last_stall;
}

const char *alb_model_last_error(void)
{
    return last_error;
}

int alb_model_expect(uint32_t ctxid, uint64_t va, uint32_t acc, uint64_t cycle, uint32_t *fault,
                     uint64_t *ppn, uint32_t *size, uint32_t *span, uint32_t *perm)
{
    scratch.error_from = 0;
    scratch.error_to = 0;
    evaluate(ctxid & 0xFFFF, va, acc, cycle, 0, &scratch);
    *fault = scratch.fault;
    *ppn = scratch.ppn;
    *size = scratch.size;
    *span = scratch.span;
    *perm = scratch.perm;
    last_recov = scratch.fault != ALB_FAULT_NONE && scratch.recov;
    last_stall = (int)scratch.stall;
    snprintf(last_error, sizeof(last_error), "%s", scratch.why);
    return (int)scratch.updates;
}

uint64_t alb_model_update_word(uint32_t index)
{
    if (index >= scratch.updates || index >= UPDATES_MAX)
        return NEVER;
    return scratch.update_word[index];
}
