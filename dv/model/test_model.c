/* Reference model self-test */

#include "alb_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* PTE and hashed-entry flags */
#define V 0x01ull
#define R 0x02ull
#define W 0x04ull
#define X 0x08ull
#define U 0x10ull
#define G 0x20ull
#define A 0x40ull
#define D 0x80ull
#define N (1ull << 63)

/* Page sizes and faults, as the specification numbers them */
#define S4K 0u
#define S64K 1u
#define S2M 2u
#define S1G 3u
#define S512G 4u
#define F_NONE 0u
#define F_PAGE 1u
#define F_GUEST 2u
#define F_ACCESS 3u
#define F_CONTEXT 4u
#define F_CHAIN 5u
#define F_DISABLED 6u

#define CTX_TABLE 0x100000ull
#define HASH_BASE_PPN 0x400ull
#define RING_BASE 0x300000ull

static unsigned passed;
static unsigned failed;

static void result(int ok, const char *name, const char *detail)
{
    if (ok) {
        passed++;
        printf("  ok    %s\n", name);
    } else {
        failed++;
        printf("  FAIL  %s: %s\n", name, detail);
    }
}

/* Compare the model's answer at one cycle with a hand-computed one */
static void expect(const char *name, uint32_t ctxid, uint64_t va, uint32_t acc, uint64_t cycle,
                   uint32_t fault, uint64_t ppn, uint32_t size, uint32_t span, uint32_t perm)
{
    uint32_t got_fault, got_size, got_span, got_perm;
    uint64_t got_ppn;
    char detail[512];

    alb_model_expect(ctxid, va, acc, cycle, &got_fault, &got_ppn, &got_size, &got_span, &got_perm);
    snprintf(detail, sizeof(detail),
             "expected fault=%u ppn=0x%llx size=%u span=%u perm=0x%02x, model gave fault=%u ppn=0x%llx "
             "size=%u span=%u perm=0x%02x (%s)",
             fault, (unsigned long long)ppn, size, span, perm, got_fault, (unsigned long long)got_ppn,
             got_size, got_span, got_perm, alb_model_last_error());
    result(got_fault == fault && got_ppn == ppn && got_size == size && got_span == span &&
               got_perm == perm,
           name, detail);
}

static void expect_fault(const char *name, uint32_t ctxid, uint64_t va, uint32_t acc, uint64_t cycle,
                         uint32_t fault)
{
    expect(name, ctxid, va, acc, cycle, fault, 0, 0, 0, 0);
}

/* Check that alb_model_check accepts or refuses a response */
static void response(const char *name, int accept, uint32_t client, uint32_t ctxid, uint64_t va,
                     uint32_t acc, uint64_t t_accept, uint64_t t_rsp, uint32_t fault, uint64_t ppn,
                     uint32_t size, uint32_t span, uint32_t perm)
{
    int rc = alb_model_check(client, ctxid, va, acc, t_accept, t_rsp, fault, ppn, size, span, perm);
    char detail[1024];

    if (accept)
        snprintf(detail, sizeof(detail), "refused: %s", alb_model_last_error());
    else
        snprintf(detail, sizeof(detail), "accepted a response that must fail");
    result(accept ? rc == 0 : rc != 0, name, detail);
    if (!accept && rc != 0)
        printf("        reason: %s\n", alb_model_last_error());
}

/* ------------------------------------------------------------------------ */
/* Table building, written from the PTE format alone */

typedef struct {
    uint64_t offset;
    uint64_t next_ppn;
} space_t;

/* Host tables from 0x20_0000, guest tables from GPA 0x8000_1000 at HPA GPA + 4 GiB */
static space_t host = {0, 0x200};
static space_t guest = {0x100000000ull, 0x80001};
static uint64_t setup_cycle;

static void put(uint64_t addr, uint64_t data)
{
    alb_mem_write64(addr, data, setup_cycle);
}

static uint64_t pte(uint64_t ppn, uint64_t flags)
{
    return (ppn << 10) | flags;
}

static uint64_t host_pages(unsigned count, unsigned align)
{
    uint64_t first = (host.next_ppn + align - 1) / align * align;

    host.next_ppn = first + count;
    return first;
}

/*
 * Install a leaf for va at leaf_level below root, making missing tables.
 * Returns the host address of the leaf PTE.
 */
static uint64_t map(space_t *space, uint64_t root, int levels, int wide, uint64_t va, int leaf_level,
                    uint64_t leaf)
{
    uint64_t table = root;
    int level;

    for (level = levels - 1; level >= leaf_level; level--) {
        uint64_t index_mask = (wide && level == levels - 1) ? 0x7FF : 0x1FF;
        uint64_t index = (va >> (12 + 9 * level)) & index_mask;
        uint64_t addr = table * 4096 + index * 8 + space->offset;
        uint64_t word;

        if (level == leaf_level) {
            put(addr, leaf);
            return addr;
        }
        word = alb_mem_read64(addr);
        if (!(word & V)) {
            word = pte(space->next_ppn++, V);
            put(addr, word);
        }
        table = (word >> 10) & ((1ull << 44) - 1);
    }
    return 0;
}

typedef struct {
    uint64_t v, s1mode, s2mode, s1adue, s2adue, asid, vmid, s1root, s2root, umode, rsvd;
    uint64_t hbase, hlog2, hbound, hnprobe, horder, stall;
} context_t;

static void put_context(uint32_t id, const context_t *c)
{
    uint64_t addr = CTX_TABLE + 64ull * id;

    put(addr, c->v | c->s1mode << 1 | c->s2mode << 4 | c->s1adue << 6 | c->s2adue << 7 | c->asid << 8 |
                  c->vmid << 24 | c->s1root << 38);
    put(addr + 8, c->s1root >> 26 | c->s2root << 18 | c->umode << 62 | c->rsvd << 63);
    put(addr + 16, c->hbase | c->hlog2 << 44 | c->hbound << 49 | c->hnprobe << 53 | c->horder << 56);
    put(addr + 24, c->horder >> 8 | c->stall << 7);
}

/* Hashed entry words and bucket index, from the entry layout */
static uint64_t hash_host_base = HASH_BASE_PPN * 4096;

static void put_entry(uint32_t bucket, int entry, uint64_t flags, uint64_t size, uint64_t ppn,
                      uint64_t ctxid, uint64_t tag, uint64_t extra_low, uint64_t extra_high)
{
    uint64_t addr = hash_host_base + 64ull * bucket + 16ull * entry;
    uint64_t keep_next = alb_mem_read64(addr) & (0xFFull << 56);

    put(addr, keep_next | flags | size << 8 | ppn << 12 | extra_low);
    put(addr + 8, ctxid | tag << 16 | extra_high);
}

static void put_pointer(uint32_t bucket, uint32_t next)
{
    uint64_t pointer = (1ull << 31) | next;
    int entry;

    for (entry = 0; entry < 4; entry++) {
        uint64_t addr = hash_host_base + 64ull * bucket + 16ull * entry;
        uint64_t low = alb_mem_read64(addr) & ~(0xFFull << 56);
        put(addr, low | ((pointer >> (8 * entry)) & 0xFF) << 56);
    }
}

static uint32_t chunk_xor(uint64_t value, unsigned width)
{
    uint32_t folded = 0;
    unsigned bit;

    for (bit = 0; bit < 64; bit += width)
        folded ^= (uint32_t)((value >> bit) & ((1ull << width) - 1));
    return folded;
}

static uint32_t bucket_of(uint64_t va, unsigned shift, uint32_t ctxid, unsigned log2)
{
    uint64_t vpn = (va & ((1ull << 57) - 1)) >> shift;
    return chunk_xor(vpn, log2) ^ chunk_xor(ctxid, log2);
}

/* ------------------------------------------------------------------------ */

static uint64_t sv39_root, sv48_root, sv57_root, s2_root39, s2_root48;

static void test_contexts(void)
{
    context_t c;

    printf("model: context entries\n");
    memset(&c, 0, sizeof(c));

    expect_fault("disabled before CTRL.EN", 0, 0x1000, 0, 0, F_DISABLED);
    expect_fault("context beyond CTX_NUM", 0x300, 0x1000, 0, 10, F_CONTEXT);
    c.v = 0;
    c.s1mode = 1;
    put_context(7, &c);
    expect_fault("context V clear", 7, 0x1000, 0, 10, F_CONTEXT);
    c.v = 1;
    c.s1mode = 5;
    put_context(8, &c);
    expect_fault("context S1MODE 5", 8, 0x1000, 0, 10, F_CONTEXT);
    c.s1mode = 0;
    c.rsvd = 1;
    put_context(9, &c);
    expect_fault("context bit 127", 9, 0x1000, 0, 10, F_CONTEXT);
    c.rsvd = 0;

    /* Hashed fields */
    c.s1mode = 4;
    c.hbase = 0x800;
    c.hlog2 = 25;
    c.hbound = 3;
    c.hnprobe = 1;
    c.horder = 0;
    put_context(10, &c);
    expect_fault("context HLOG2 25", 10, 0x1000, 0, 10, F_CONTEXT);
    c.hlog2 = 4;
    c.hbound = 0;
    put_context(11, &c);
    expect_fault("context HBOUND 0", 11, 0x1000, 0, 10, F_CONTEXT);
    c.hbound = 9;
    put_context(12, &c);
    expect_fault("context HBOUND 9", 12, 0x1000, 0, 10, F_CONTEXT);
    c.hbound = 3;
    c.hnprobe = 0;
    put_context(13, &c);
    expect_fault("context HNPROBE 0", 13, 0x1000, 0, 10, F_CONTEXT);
    c.hnprobe = 6;
    put_context(14, &c);
    expect_fault("context HNPROBE 6", 14, 0x1000, 0, 10, F_CONTEXT);
    c.hnprobe = 2;
    c.horder = 0 | 5 << 3;
    put_context(15, &c);
    expect_fault("context HORDER code 5 in use", 15, 0x1000, 0, 10, F_CONTEXT);
    c.hnprobe = 1;
    c.horder = 0 | 7 << 3;
    put_context(16, &c);
    expect_fault("context HORDER code 7 unused (hash miss)", 16, 0x0FF0000000000ull, 0, 10, F_PAGE);
}

static void build_radix(void)
{
    context_t c;

    /* Context 0: Sv39, user, no A/D update */
    memset(&c, 0, sizeof(c));
    sv39_root = host_pages(1, 1);
    c.v = 1;
    c.s1mode = 1;
    c.asid = 0x11;
    c.vmid = 0x5;
    c.s1root = sv39_root;
    c.umode = 1;
    put_context(0, &c);

    /* Context 1: Sv48, supervisor, A/D update */
    memset(&c, 0, sizeof(c));
    sv48_root = host_pages(1, 1);
    c.v = 1;
    c.s1mode = 2;
    c.s1adue = 1;
    c.asid = 0x22;
    c.s1root = sv48_root;
    put_context(1, &c);

    /* Context 2: Sv57, user */
    memset(&c, 0, sizeof(c));
    sv57_root = host_pages(1, 1);
    c.v = 1;
    c.s1mode = 3;
    c.asid = 0x33;
    c.s1root = sv57_root;
    c.umode = 1;
    put_context(2, &c);

    /* Context 3: both stages bare, user */
    memset(&c, 0, sizeof(c));
    c.v = 1;
    c.umode = 1;
    put_context(3, &c);
}

static uint64_t leaf_5000_sv48;
static uint64_t leaf_window;
static uint64_t leaf_inval;
static uint64_t leaf_2m;
static uint64_t leaf_scope;
static uint64_t leaf_reserved;
static uint64_t s2_leaf_no_u;
static uint64_t leaf_ring;

static void test_sv39(void)
{
    uint64_t table;

    printf("model: Sv39\n");

    leaf_ring = map(&host, sv39_root, 3, 0, 0x0000001234567000ull, 0, pte(0x12345, V | R | W | U | A | D));
    expect("Sv39 4 KiB read", 0, 0x0000001234567000ull, 0, 10, F_NONE, 0x12345, S4K, S4K, 0xD7);
    expect("Sv39 4 KiB write", 0, 0x0000001234567000ull, 1, 10, F_NONE, 0x12345, S4K, S4K, 0xD7);
    expect("Sv39 4 KiB access code 3 as read", 0, 0x0000001234567000ull, 3, 10, F_NONE, 0x12345, S4K,
           S4K, 0xD7);
    expect_fault("Sv39 execute without X", 0, 0x0000001234567000ull, 2, 10, F_PAGE);

    leaf_2m = map(&host, sv39_root, 3, 0, 0x0000000040603000ull, 1, pte(0x40400, V | R | W | X | U | A | D));
    expect("Sv39 2 MiB", 0, 0x0000000040603000ull, 0, 10, F_NONE, 0x40403, S2M, S2M, 0xDF);

    map(&host, sv39_root, 3, 0, 0x00000000C1234000ull, 2, pte(0x80000, V | R | W | X | U | G | A | D));
    expect("Sv39 1 GiB global", 0, 0x00000000C1234000ull, 2, 10, F_NONE, 0x81234, S1G, S1G, 0xFF);

    map(&host, sv39_root, 3, 0, 0x0000000001237000ull, 0, pte(0x55558, V | R | W | U | A | D | N));
    expect("Sv39 64 KiB Svnapot", 0, 0x0000000001237000ull, 0, 10, F_NONE, 0x55557, S64K, S64K, 0xD7);

    map(&host, sv39_root, 3, 0, 0x0000000001240000ull, 0, pte(0x55554, V | R | U | A | N));
    expect_fault("Svnapot with PPN[3:0] not 1000", 0, 0x0000000001240000ull, 0, 10, F_PAGE);
    map(&host, sv39_root, 3, 0, 0x0000000002800000ull, 1, pte(0x40008, V | R | U | A | N));
    expect_fault("N set on a level-1 leaf", 0, 0x0000000002800000ull, 0, 10, F_PAGE);
    map(&host, sv39_root, 3, 0, 0x0000000003000000ull, 1, pte(0x40401, V | R | U | A));
    expect_fault("misaligned 2 MiB", 0, 0x0000000003000000ull, 0, 10, F_PAGE);
    map(&host, sv39_root, 3, 0, 0x0000000100000000ull, 2, pte(0x80200, V | R | U | A));
    expect_fault("misaligned 1 GiB", 0, 0x0000000100000000ull, 0, 10, F_PAGE);

    /* Faults of one PTE each */
    map(&host, sv39_root, 3, 0, 0x0000000001250000ull, 0, pte(0x1, R | U | A));
    expect_fault("leaf V clear", 0, 0x0000000001250000ull, 0, 10, F_PAGE);
    map(&host, sv39_root, 3, 0, 0x0000000001260000ull, 0, pte(0x1, V | W | U | A | D));
    expect_fault("W without R", 0, 0x0000000001260000ull, 0, 10, F_PAGE);
    leaf_reserved = map(&host, sv39_root, 3, 0, 0x0000000001270000ull, 0, pte(0x1, V | R | U | A) | 1ull << 54);
    expect_fault("reserved bit 54", 0, 0x0000000001270000ull, 0, 10, F_PAGE);
    map(&host, sv39_root, 3, 0, 0x0000000001280000ull, 0, pte(0x1, V | R | U | A) | 1ull << 61);
    expect_fault("PBMT set", 0, 0x0000000001280000ull, 0, 10, F_PAGE);
    map(&host, sv39_root, 3, 0, 0x0000000001290000ull, 0, pte(0x1, V));
    expect_fault("pointer at level 0", 0, 0x0000000001290000ull, 0, 10, F_PAGE);

    table = host_pages(1, 1);
    put(table * 4096 + 8 * ((0x0000000003400000ull >> 12) & 0x1FF), pte(0x1, V | R | U | A));
    map(&host, sv39_root, 3, 0, 0x0000000003400000ull, 1, pte(table, V | A));
    expect_fault("pointer with A set", 0, 0x0000000003400000ull, 0, 10, F_PAGE);
    map(&host, sv39_root, 3, 0, 0x0000000003600000ull, 1, pte(table, V | U));
    expect_fault("pointer with U set", 0, 0x0000000003600000ull, 0, 10, F_PAGE);

    /* Canonical addresses */
    expect_fault("Sv39 VA bit 39 without bit 38", 0, 0x0000008000000000ull, 0, 10, F_PAGE);
    map(&host, sv39_root, 3, 0, 0xFFFFFFC012345000ull, 0, pte(0x9ABCD, V | R | U | A));
    expect("Sv39 upper half", 0, 0xFFFFFFC012345000ull, 0, 10, F_NONE, 0x9ABCD, S4K, S4K, 0x53);
    expect_fault("Sv39 upper half not sign-extended", 0, 0x7FFFFFC012345000ull, 0, 10, F_PAGE);

    /* Privilege, permission and A/D without update */
    map(&host, sv39_root, 3, 0, 0x00000000012A0000ull, 0, pte(0x2A, V | R | W | A | D));
    expect_fault("U clear with UMODE set", 0, 0x00000000012A0000ull, 0, 10, F_PAGE);
    map(&host, sv39_root, 3, 0, 0x00000000012B0000ull, 0, pte(0x2B, V | R | U));
    expect_fault("A clear, update off", 0, 0x00000000012B0000ull, 0, 10, F_PAGE);
    map(&host, sv39_root, 3, 0, 0x00000000012C0000ull, 0, pte(0x2C, V | R | W | U | A));
    expect("D clear, read", 0, 0x00000000012C0000ull, 0, 10, F_NONE, 0x2C, S4K, S4K, 0x57);
    expect_fault("D clear, write, update off", 0, 0x00000000012C0000ull, 1, 10, F_PAGE);
    map(&host, sv39_root, 3, 0, 0x00000000012D0000ull, 0, pte(0x2D, V | X | U | A));
    expect_fault("read of execute-only page", 0, 0x00000000012D0000ull, 0, 10, F_PAGE);
    expect("execute of execute-only page", 0, 0x00000000012D0000ull, 2, 10, F_NONE, 0x2D, S4K, S4K, 0x59);
    expect_fault("write of execute-only page", 0, 0x00000000012D0000ull, 1, 10, F_PAGE);

    /* Leaves used by the window and INVAL tests */
    leaf_window = map(&host, sv39_root, 3, 0, 0x0000000001400000ull, 0, pte(0x111, V | R | W | U | A | D));
    leaf_inval = map(&host, sv39_root, 3, 0, 0x0000000001A00000ull, 0, pte(0x500, V | R | W | U | A | D));
    leaf_scope = map(&host, sv39_root, 3, 0, 0x0000000001600000ull, 0, pte(0x700, V | R | W | U | A | D));
    map(&host, sv39_root, 3, 0, 0x0000000001601000ull, 0, pte(0x701, V | R | W | U | A | D));
}

static void test_sv48_sv57_bare(void)
{
    printf("model: Sv48, Sv57 and bare\n");

    map(&host, sv48_root, 4, 0, 0x0000008012345000ull, 3, pte(0x8000000, V | R | W | A | D));
    expect("Sv48 512 GiB", 1, 0x0000008012345000ull, 0, 10, F_NONE, 0x8012345, S512G, S512G, 0xC7);
    map(&host, sv48_root, 4, 0, 0x0000010000000000ull, 3, pte(0x8000100, V | R | A | D));
    expect_fault("misaligned 512 GiB", 1, 0x0000010000000000ull, 0, 10, F_PAGE);
    expect_fault("Sv48 VA bit 48 without bit 47", 1, 0x0001000000000000ull, 0, 10, F_PAGE);

    leaf_5000_sv48 = map(&host, sv48_root, 4, 0, 0x0000000000005000ull, 0, pte(0x777, V | R | W));
    expect("Sv48 A set by update, read", 1, 0x5000, 0, 10, F_NONE, 0x777, S4K, S4K, 0x47);
    expect("Sv48 A and D set by update, write", 1, 0x5000, 1, 10, F_NONE, 0x777, S4K, S4K, 0xC7);
    expect_fault("Sv48 execute refused before any update", 1, 0x5000, 2, 10, F_PAGE);
    map(&host, sv48_root, 4, 0, 0x0000000000006000ull, 0, pte(0x778, V | R | W | U | A | D));
    expect_fault("U set with UMODE clear", 1, 0x6000, 0, 10, F_PAGE);

    map(&host, sv57_root, 5, 0, 0x0001000000000000ull, 4, pte(0x0, V | R | W | U | A | D));
    expect_fault("Sv57 level-4 leaf", 2, 0x0001000000000000ull, 0, 10, F_PAGE);
    map(&host, sv57_root, 5, 0, 0x00ABCDEF12345000ull, 0, pte(0xABCDE, V | R | W | X | U | A | D));
    expect("Sv57 4 KiB through five levels", 2, 0x00ABCDEF12345000ull, 2, 10, F_NONE, 0xABCDE, S4K, S4K,
           0xDF);
    map(&host, sv57_root, 5, 0, 0x0000018000000000ull, 3, pte(0x18000000, V | R | U | A));
    expect("Sv57 512 GiB at level 3", 2, 0x0000018000001000ull, 0, 10, F_NONE, 0x18000001, S512G, S512G,
           0x53);
    expect_fault("Sv57 VA bit 57 without bit 56", 2, 0x0200000000000000ull, 0, 10, F_PAGE);
    expect_fault("Sv57 hole in the tables", 2, 0x0000400000000000ull, 0, 10, F_PAGE);

    expect("bare, top of 56 bits", 3, 0x00FFFFFFFFFFF000ull, 1, 10, F_NONE, 0xFFFFFFFFFFFull, S4K, S4K,
           0xDF);
    expect_fault("bare, VA bit 56 set", 3, 0x0100000000000000ull, 0, 10, F_ACCESS);
}

static void test_nested(void)
{
    context_t c;
    uint64_t region_ppn = 0x180000;

    printf("model: nested\n");

    /* Context 4: Sv39 over Sv39x4, user, no A/D update */
    s2_root39 = host_pages(4, 4);
    memset(&c, 0, sizeof(c));
    c.v = 1;
    c.s1mode = 1;
    c.s2mode = 1;
    c.asid = 0x44;
    c.vmid = 0x7;
    c.s1root = 0x80000;
    c.s2root = s2_root39;
    c.umode = 1;
    put_context(4, &c);

    /* Second stage: guest table region, final pages */
    map(&host, s2_root39, 3, 1, 0x80000000ull, 1, pte(region_ppn, V | R | W | U | A | D));
    map(&host, s2_root39, 3, 1, 0x12345000ull, 0, pte(0x765432, V | R | W | X | U | A | D));
    map(&host, s2_root39, 3, 1, 0xC0000000ull, 2, pte(0x200000, V | R | W | X | U | A | D));
    map(&host, s2_root39, 3, 1, 0x100005000ull, 0, pte(0x333333, V | R | U | A));
    s2_leaf_no_u = map(&host, s2_root39, 3, 1, 0x100006000ull, 0, pte(0x333334, V | R | W | A | D));
    map(&host, s2_root39, 3, 1, 0x1FF00000000ull, 2, pte(0x240000, V | R | W | U | A | D));

    /* First stage, in guest memory */
    map(&guest, 0x80000, 3, 0, 0x1000, 0, pte(0x12345, V | R | W | X | U | G | A | D));
    expect("nested 4 KiB over 4 KiB", 4, 0x1000, 1, 10, F_NONE, 0x765432, S4K, S4K, 0xFF);
    map(&guest, 0x80000, 3, 0, 0x40200000ull, 1, pte(0xC0000, V | R | W | U | A | D));
    expect("nested 2 MiB over 1 GiB", 4, 0x40203000ull, 0, 10, F_NONE, 0x200003, S2M, S2M, 0xD7);
    expect_fault("nested first-stage X refused first", 4, 0x40203000ull, 2, 10, F_PAGE);
    map(&guest, 0x80000, 3, 0, 0x80000000ull, 2, pte(0x100000, V | R | W | U | A | D));
    expect("nested 1 GiB over 4 KiB read-only", 4, 0x80005000ull, 0, 10, F_NONE, 0x333333, S4K, S1G, 0x53);
    expect_fault("nested write denied by second stage", 4, 0x80005000ull, 1, 10, F_GUEST);
    expect_fault("nested second-stage U clear", 4, 0x80006000ull, 0, 10, F_GUEST);
    expect_fault("nested final page unmapped", 4, 0x80007000ull, 0, 10, F_GUEST);
    map(&guest, 0x80000, 3, 0, 0xC0000000ull, 2, pte(0x90000, V));
    expect_fault("nested table fetch not mapped in second stage", 4, 0xC0000000ull, 0, 10, F_GUEST);
    map(&guest, 0x80000, 3, 0, 0x100000000ull, 2, pte(0x20000000, V | R | U | A));
    expect_fault("nested GPA wider than 41 bits", 4, 0x100000000ull, 0, 10, F_GUEST);
    map(&guest, 0x80000, 3, 0, 0x140000000ull, 2, pte(0x1FF00000ull, V | R | U | A));
    expect("nested GPA at the top of 41 bits", 4, 0x140001000ull, 0, 10, F_NONE, 0x240001, S1G, S1G, 0x53);

    /* Context 5: bare over Sv48x4, supervisor, second-stage A/D update */
    s2_root48 = host_pages(4, 4);
    memset(&c, 0, sizeof(c));
    c.v = 1;
    c.s1mode = 0;
    c.s2mode = 2;
    c.s2adue = 1;
    c.vmid = 0x8;
    c.s2root = s2_root48;
    put_context(5, &c);
    map(&host, s2_root48, 4, 1, 0x55555000ull, 0, pte(0x999999, V | R | W | U));
    expect("bare over Sv48x4, A by update", 5, 0x55555000ull, 0, 10, F_NONE, 0x999999, S4K, S4K, 0x47);
    expect("bare over Sv48x4, A and D by update", 5, 0x55555000ull, 1, 10, F_NONE, 0x999999, S4K, S4K,
           0xC7);
    map(&host, s2_root48, 4, 1, 0x10000000000ull, 3, pte(0x10000000, V | R | W | U | A | D));
    expect("bare over Sv48x4 512 GiB, 11-bit root index", 5, 0x10000001000ull, 0, 10, F_NONE, 0x10000001,
           S512G, S512G, 0xC7);
    map(&host, s2_root48, 4, 1, 0x2000000000000ull, 3, pte(0x20000000, V | R | W | U | A | D));
    expect("bare over Sv48x4, GPA bit 49", 5, 0x2000000002000ull, 0, 10, F_NONE, 0x20000002, S512G, S512G,
           0xC7);
    expect_fault("bare over Sv48x4, GPA bit 50", 5, 0x4000000000000ull, 0, 10, F_GUEST);
}

static void test_nested_ad(void)
{
    context_t c;

    printf("model: nested A/D rules\n");

    /* Context 17: Sv39 over Sv39x4 sharing context 4's tables, both updates on */
    memset(&c, 0, sizeof(c));
    c.v = 1;
    c.s1mode = 1;
    c.s2mode = 1;
    c.s1adue = 1;
    c.s2adue = 1;
    c.asid = 0x45;
    c.vmid = 0x7;
    c.s1root = 0x80000;
    c.s2root = s2_root39;
    c.umode = 1;
    put_context(17, &c);

    /* Context 18: the same with second-stage update off */
    c.s2adue = 0;
    put_context(18, &c);

    /* Guest table page 0x8004_0000 mapped with D clear, holding a leaf with A clear */
    map(&host, s2_root39, 3, 1, 0x80200000ull, 0, pte(0x190000, V | R | W | U | A));
    map(&guest, 0x80000, 3, 0, 0x00600000ull, 1, pte(0x80200, V));
    put(0x190000ull * 4096 + 8 * 0x10, pte(0x12345, V | R | W | U));
    expect("first-stage A through a page whose D is set by update", 17, 0x00610000ull, 0, 10, F_NONE,
           0x765432, S4K, S4K, 0x57);
    expect_fault("first-stage A through a page with D clear, update off", 18, 0x00610000ull, 0, 10, F_GUEST);

    /* Guest table page without second-stage W */
    map(&host, s2_root39, 3, 1, 0x80201000ull, 0, pte(0x190001, V | R | U | A | D));
    map(&guest, 0x80000, 3, 0, 0x00800000ull, 1, pte(0x80201, V));
    put(0x190001ull * 4096 + 8 * 0x10, pte(0x12345, V | R | W | U));
    expect_fault("first-stage A through a page without W", 17, 0x00810000ull, 0, 10, F_GUEST);
    put(0x190001ull * 4096 + 8 * 0x11, pte(0x12345, V | R | W | U | A | D));
    expect("first-stage A already set needs no W", 17, 0x00811000ull, 1, 10, F_NONE, 0x765432, S4K, S4K,
           0xD7);
}

static void test_nested_other(void)
{
    context_t c;
    uint64_t root57;
    uint32_t bucket;

    printf("model: hashed and Sv57x4 under a second stage\n");

    /* Context 19: hashed over Sv39x4, buckets in guest memory at GPA 0x8010_0000 */
    memset(&c, 0, sizeof(c));
    c.v = 1;
    c.s1mode = 4;
    c.s2mode = 1;
    c.vmid = 0x7;
    c.s2root = s2_root39;
    c.umode = 1;
    c.hbase = 0x80100;
    c.hlog2 = 2;
    c.hbound = 2;
    c.hnprobe = 1;
    c.horder = 0;
    put_context(19, &c);
    hash_host_base = 0x80100000ull + guest.offset;
    bucket = bucket_of(0x1000, 12, 19, 2);
    put_entry(bucket, 3, V | R | W | U | A | D, 0, 0x12345, 19, 0x1, 0, 0);
    hash_host_base = HASH_BASE_PPN * 4096;
    expect("hashed over Sv39x4", 19, 0x1000, 1, 10, F_NONE, 0x765432, S4K, S4K, 0xD7);
    expect_fault("hashed over Sv39x4, miss", 19, 0x2000, 0, 10, F_PAGE);

    /* Context 20: the same with the buckets in an unmapped guest page */
    c.hbase = 0x90000;
    put_context(20, &c);
    expect_fault("hashed bucket not mapped in second stage", 20, 0x1000, 0, 10, F_GUEST);

    /* Context 22: Sv48 over Sv48x4, guest tables as for context 4, 64 KiB second-stage page */
    memset(&c, 0, sizeof(c));
    c.v = 1;
    c.s1mode = 2;
    c.s2mode = 2;
    c.vmid = 0xA;
    c.s1root = guest.next_ppn++;
    c.s2root = s2_root48;
    c.umode = 1;
    put_context(22, &c);
    map(&host, s2_root48, 4, 1, 0x80000000ull, 1, pte(0x180000, V | R | W | U | A | D));
    map(&host, s2_root48, 4, 1, 0x12345000ull, 0, pte(0x76548, V | R | W | U | A | D | N));
    map(&guest, c.s1root, 4, 0, 0x00007F0000001000ull, 0, pte(0x12345, V | R | W | U | A | D));
    expect("Sv48 over Sv48x4, 4 KiB over 64 KiB", 22, 0x00007F0000001000ull, 0, 10, F_NONE, 0x76545, S4K,
           S4K, 0xD7);
    map(&guest, c.s1root, 4, 0, 0x00007F0000200000ull, 1, pte(0x12200, V | R | W | U | A | D));
    expect("Sv48 over Sv48x4, 2 MiB over 64 KiB", 22, 0x00007F0000345000ull, 1, 10, F_NONE, 0x76545, S64K,
           S2M, 0xD7);

    /* Context 21: bare over Sv57x4, root PPN with bits 1:0 set */
    root57 = host_pages(4, 4);
    memset(&c, 0, sizeof(c));
    c.v = 1;
    c.s2mode = 3;
    c.vmid = 0x9;
    c.s2root = root57 + 3;
    c.umode = 1;
    put_context(21, &c);
    map(&host, root57, 5, 1, 0x0400000000003000ull, 0, pte(0x4321, V | R | X | U | A));
    expect("bare over Sv57x4, GPA bit 58, root bits 1:0 ignored", 21, 0x0400000000003000ull, 2, 10, F_NONE,
           0x4321, S4K, S4K, 0x5B | U);
    map(&host, root57, 5, 1, 0x0001000000000000ull, 4, pte(0x0, V | R | W | U | A | D));
    expect_fault("Sv57x4 level-4 leaf", 21, 0x0001000000000000ull, 0, 10, F_GUEST);
    expect_fault("bare over Sv57x4, GPA bit 59", 21, 0x0800000000000000ull, 0, 10, F_GUEST);
}

/* Check one fault record built from the record layout */
static void record(const char *name, int accept, uint32_t client, uint32_t tag, uint32_t ctxid, uint64_t va,
                   uint32_t acc, uint64_t cause, uint64_t s2, uint64_t level, uint64_t gpa, uint64_t addr);

static void test_probe_and_width(void)
{
    context_t c;
    uint64_t root;
    uint64_t table[4];
    uint64_t s2_leaf[5];
    uint64_t s1_leaf;
    uint64_t va = 0x0000004000203000ull;
    uint32_t bucket;
    int level;

    printf("model: probe order, chain bound, GPA width and nested updates\n");

    /* Contexts 0x130 and 0x131: a page present at 4 KiB and 2 MiB, probed in both orders */
    memset(&c, 0, sizeof(c));
    c.v = 1;
    c.s1mode = 4;
    c.umode = 1;
    c.hbase = 0x700;
    c.hlog2 = 4;
    c.hbound = 2;
    c.hnprobe = 2;
    c.horder = 0 | 2 << 3;
    put_context(0x130, &c);
    c.horder = 2 | 0 << 3;
    put_context(0x131, &c);
    hash_host_base = 0x700000ull;
    put_entry(bucket_of(0x40201000ull, 12, 0x130, 4), 0, V | R | U | A, 0, 0xA000, 0x130, 0x40201, 0, 0);
    put_entry(bucket_of(0x40201000ull, 21, 0x130, 4), 1, V | R | W | U | A | D, 2, 0xB0000, 0x130, 0x201, 0, 0);
    put_entry(bucket_of(0x40201000ull, 12, 0x131, 4), 2, V | R | U | A, 0, 0xA000, 0x131, 0x40201, 0, 0);
    put_entry(bucket_of(0x40201000ull, 21, 0x131, 4), 3, V | R | W | U | A | D, 2, 0xB0000, 0x131, 0x201, 0, 0);
    expect("hashed 4 KiB probed first", 0x130, 0x40201000ull, 0, 10, F_NONE, 0xA000, S4K, S4K, 0x53);
    expect("hashed 2 MiB probed first", 0x131, 0x40201000ull, 0, 10, F_NONE, 0xB0001, S2M, S2M, 0xD7);
    expect_fault("hashed 4 KiB first refuses a write", 0x130, 0x40201000ull, 1, 10, F_PAGE);

    /* Context 0x132: a chain of exactly HBOUND buckets, pointer bits 30:24 ignored */
    c.horder = 0;
    c.hnprobe = 1;
    c.hbase = 0x710;
    put_context(0x132, &c);
    hash_host_base = 0x710000ull;
    bucket = bucket_of(0x77000ull, 12, 0x132, 4);
    put_pointer(bucket, 0x7F000011u);
    put_entry(0x11, 3, V | R | U | A, 0, 0x77, 0x132, 0x77, 0, 0);
    expect("hashed chain of HBOUND buckets", 0x132, 0x77000ull, 0, 10, F_NONE, 0x77, S4K, S4K, 0x53);

    /* Context 0x133: HLOG2 0 folds every page into bucket 0 */
    c.hlog2 = 0;
    c.hbase = 0x720;
    put_context(0x133, &c);
    hash_host_base = 0x720000ull;
    put_entry(0, 1, V | R | U | A, 0, 0x99, 0x133, 0x123456789ull, 0, 0);
    expect("hashed HLOG2 0 uses bucket 0", 0x133, 0x123456789000ull, 0, 10, F_NONE, 0x99, S4K, S4K, 0x53);
    hash_host_base = HASH_BASE_PPN * 4096;

    /* Second-stage misaligned 2 MiB leaf, bare over Sv48x4 */
    map(&host, s2_root48, 4, 1, 0x66600000ull, 1, pte(0x40010, V | R | W | U | A | D));
    expect_fault("second-stage misaligned 2 MiB", 5, 0x66600000ull, 0, 10, F_GUEST);

    /* Context 25: Sv39 over Sv39x4 whose root GPA is 2^41 */
    memset(&c, 0, sizeof(c));
    c.v = 1;
    c.s1mode = 1;
    c.s2mode = 1;
    c.vmid = 0x19;
    c.s1root = 1ull << 29;
    c.s2root = s2_root39;
    put_context(25, &c);
    expect_fault("first-stage root GPA wider than 41 bits", 25, 0x1000, 0, 10, F_GUEST);
    record("record of a root GPA wider than the second stage", 1, 6, 0x30, 25, 0x1000, 0, F_GUEST, 1, 0,
           (1ull << 41), 0);

    /* Context 26: Sv48 over Sv48x4 with A clear everywhere, so a write makes seven updates */
    root = host_pages(4, 4);
    memset(&c, 0, sizeof(c));
    c.v = 1;
    c.s1mode = 2;
    c.s2mode = 2;
    c.s1adue = 1;
    c.s2adue = 1;
    c.vmid = 0x1A;
    c.umode = 1;
    c.s1root = 0x80300;
    c.s2root = root;
    put_context(26, &c);
    for (level = 0; level < 4; level++) {
        table[level] = 0x80303 - (uint64_t)level;
        s2_leaf[level] = map(&host, root, 4, 1, table[level] << 12, 0, pte(table[level] + 0x100000, V | R | W | U));
    }
    for (level = 3; level > 0; level--)
        put(((table[level] << 12) + guest.offset) + 8 * ((va >> (12 + 9 * level)) & 0x1FF), pte(table[level - 1], V));
    s1_leaf = (table[0] << 12) + guest.offset + 8 * ((va >> 12) & 0x1FF);
    put(s1_leaf, pte(0x12345, V | R | W | U));
    s2_leaf[4] = map(&host, root, 4, 1, 0x12345000ull, 0, pte(0x5555, V | R | W | U));
    expect("Sv48 over Sv48x4, every A and D set by update", 26, va, 1, 10, F_NONE, 0x5555, S4K, S4K, 0x57 | D);
    response("nested write before its seven updates", 0, 0, 26, va, 1, 10, 14000, F_NONE, 0x5555, S4K, S4K,
             0xD7);
    for (level = 0; level < 4; level++)
        alb_mem_write64(s2_leaf[level], alb_mem_read64(s2_leaf[level]) | A | (level == 0 ? D : 0), 15000);
    alb_mem_write64(s1_leaf, alb_mem_read64(s1_leaf) | A | D, 15000);
    alb_mem_write64(s2_leaf[4], alb_mem_read64(s2_leaf[4]) | A | D, 15000);
    response("nested write after its seven updates", 1, 0, 26, va, 1, 10, 16000, F_NONE, 0x5555, S4K, S4K,
             0xD7);
}

static void test_hashed(void)
{
    context_t c;
    const uint32_t id = 0x123;
    uint64_t va3 = 0x000000000AAAA000ull;
    uint64_t va4 = 0x000000000BBBB000ull;
    uint64_t va5 = 0x000000000CCCC000ull;
    uint64_t va6 = 0x000000000DDDD000ull;
    uint32_t i3, i4, i5, i6, i6m;

    printf("model: hashed\n");

    /* Context 0x123: 1024 buckets, chains of 3, 4 KiB then 2 MiB */
    memset(&c, 0, sizeof(c));
    c.v = 1;
    c.s1mode = 4;
    c.asid = 0x66;
    c.umode = 1;
    c.hbase = HASH_BASE_PPN;
    c.hlog2 = 10;
    c.hbound = 3;
    c.hnprobe = 2;
    c.horder = 0 | 2 << 3;
    put_context(id, &c);

    /* Index example of the specification */
    put_entry(0x087, 2, V | R | W | U | A | D, 0, 0x44444, id, 0x1234567, 0, 0);
    expect("hashed 4 KiB in bucket 0x087 entry 2", id, 0x0000001234567000ull, 0, 10, F_NONE, 0x44444, S4K,
           S4K, 0xD7);
    put_entry(0x0A5, 0, V | R | X | U | A, 2, 0x60000, id, 0x91A2, 0, 0);
    expect("hashed 2 MiB in bucket 0x0A5 after a 4 KiB miss", id, 0x0000001234503000ull, 2, 10, F_NONE,
           0x60103, S2M, S2M, 0x4B | U);
    expect_fault("hashed wrong access", id, 0x0000001234503000ull, 1, 10, F_PAGE);

    /* Lowest hitting entry wins, other contexts and sizes are skipped */
    i6 = bucket_of(0x0000000055555000ull, 12, id, 10);
    put_entry(i6, 0, V | R | U | A, 0, 0x11111, id + 1, 0x55555, 0, 0);
    put_entry(i6, 1, V | R | U | A, 2, 0x11200, id, 0x55555, 0, 0);
    put_entry(i6, 2, V | R | U | A, 0, 0x22222, id, 0x55555, 0, 0);
    put_entry(i6, 3, V | R | W | U | A | D, 0, 0x33333, id, 0x55555, 0, 0);
    expect("hashed lowest matching entry", id, 0x0000000055555000ull, 0, 10, F_NONE, 0x22222, S4K, S4K, 0x53);

    /* Chain of three buckets through the overflow area */
    i3 = bucket_of(va3, 12, id, 10);
    i4 = bucket_of(va4, 12, id, 10);
    i5 = bucket_of(va5, 12, id, 10);
    printf("        buckets %03x %03x %03x %03x\n", i3, i4, i5, i6);
    put_pointer(i3, 0x400);
    put_pointer(0x400, 0x401);
    put_entry(0x401, 1, V | R | W | U | A | D, 0, 0x3AAAA, id, va3 >> 12, 0, 0);
    expect("hashed chain of three buckets", id, va3, 1, 10, F_NONE, 0x3AAAA, S4K, S4K, 0xD7);

    /* A fourth bucket is over the bound */
    put_pointer(i4, 0x402);
    put_pointer(0x402, 0x403);
    put_pointer(0x403, 0x404);
    put_entry(0x404, 0, V | R | U | A, 0, 0x4BBBB, id, va4 >> 12, 0, 0);
    expect_fault("hashed chain over HBOUND", id, va4, 0, 10, F_CHAIN);

    /* A loop back to the first bucket */
    put_pointer(i5, 0x405);
    put_pointer(0x405, i5);
    expect_fault("hashed loop", id, va5, 0, 10, F_CHAIN);

    /* Miss on both sizes */
    i6 = bucket_of(va6, 12, id, 10);
    i6m = bucket_of(va6, 21, id, 10);
    result(i6 != i3 && i6 != i4 && i6 != i5 && i6m != i3 && i6m != i4 && i6m != i5,
           "miss buckets lie off the chains", "test tables collide");
    expect_fault("hashed miss on every size", id, va6, 0, 10, F_PAGE);
    expect_fault("hashed VA bit 57 without bit 56", id, 0x0200000000000000ull, 0, 10, F_PAGE);

    /* Checks of a hit entry */
    put_entry(bucket_of(0x0000000066601000ull, 12, id, 10), 0, V | W | U | A | D, 0, 0x1, id, 0x66601, 0, 0);
    expect_fault("hashed W without R", id, 0x0000000066601000ull, 0, 10, F_PAGE);
    put_entry(bucket_of(0x0000000066602000ull, 12, id, 10), 0, V | R | U | A, 0, 0x1, id, 0x66602, 1ull << 11,
              0);
    expect_fault("hashed reserved bit 11", id, 0x0000000066602000ull, 0, 10, F_PAGE);
    put_entry(bucket_of(0x0000000066603000ull, 12, id, 10), 0, V | R | U | A, 0, 0x1, id, 0x66603, 0,
              1ull << 61);
    expect_fault("hashed reserved bit 125", id, 0x0000000066603000ull, 0, 10, F_PAGE);
    put_entry(bucket_of(0x0000000077600000ull, 21, id, 10), 0, V | R | U | A, 2, 0x60010, id,
              0x77600000ull >> 21, 0, 0);
    expect_fault("hashed misaligned 2 MiB", id, 0x0000000077604000ull, 0, 10, F_PAGE);
    put_entry(bucket_of(0x0000000066604000ull, 12, id, 10), 0, V | R | W | U, 0, 0x4, id, 0x66604, 0, 0);
    expect_fault("hashed A clear, update off", id, 0x0000000066604000ull, 0, 10, F_PAGE);
}

/* Check one fault record built from the record layout */
static void record(const char *name, int accept, uint32_t client, uint32_t tag, uint32_t ctxid, uint64_t va,
                   uint32_t acc, uint64_t cause, uint64_t s2, uint64_t level, uint64_t gpa, uint64_t addr)
{
    uint64_t word0 = cause | (uint64_t)acc << 4 | s2 << 6 | (uint64_t)client << 8 | level << 12 |
                     (uint64_t)tag << 16 | (uint64_t)ctxid << 32;
    int rc = alb_model_check_record(client, tag, ctxid, va, acc, 10, 20, word0, va & ~0xFFFull, gpa, addr);
    char detail[1024];

    snprintf(detail, sizeof(detail), "%s: %s", accept ? "refused" : "accepted", alb_model_last_error());
    result(accept ? rc == 0 : rc != 0, name, detail);
}

static void test_records(void)
{
    uint64_t s2_level1;

    printf("model: fault records\n");

    record("record of a reserved-bit fault", 1, 3, 0x5A, 0, 0x0000000001270000ull, 0, F_PAGE, 0, 0, 0,
           leaf_reserved);
    record("record with a wrong level", 0, 3, 0x5A, 0, 0x0000000001270000ull, 0, F_PAGE, 0, 1, 0,
           leaf_reserved);
    record("record of a context with V clear", 1, 1, 0x01, 7, 0x1000, 1, F_CONTEXT, 0, 0, 0, CTX_TABLE + 64 * 7);
    record("record of a context beyond CTX_NUM", 1, 1, 0x02, 0x300, 0x1000, 2, F_CONTEXT, 0, 0, 0, 0);
    record("record of a canonical fault", 1, 15, 0xFF, 0, 0x0000008000000000ull, 0, F_PAGE, 0, 0, 0, 0);
    record("record of a second-stage U failure", 1, 2, 0x10, 4, 0x80006000ull, 0, F_GUEST, 1, 0, 0x100006000ull,
           s2_leaf_no_u);

    /* Guest-page fault on the table fetch at GPA 0x9000_0000 */
    s2_level1 = (alb_mem_read64(s2_root39 * 4096 + 8 * 2) >> 10) & ((1ull << 44) - 1);
    record("record of a guest-page fault on a table fetch", 1, 2, 0x11, 4, 0xC0000000ull, 0, F_GUEST, 1, 1,
           0x90000000ull, s2_level1 * 4096 + 8 * 0x80);
    record("no record for a translation", 0, 2, 0x12, 4, 0x1000, 0, F_NONE, 0, 0, 0, 0);

    /* Loop in a hashed chain, reported at the bucket that points back */
    record("record of a hashed loop", 1, 4, 0x20, 0x123, 0x000000000CCCC000ull, 0, F_CHAIN, 0, 0, 0,
           HASH_BASE_PPN * 4096 + 64 * 0x405);
}

/* Fault records of hashed walks, each field from the record table */
static void test_hashed_records(void)
{
    const uint32_t id = 0x123;
    uint64_t base = HASH_BASE_PPN * 4096;
    uint32_t head = bucket_of(0x000000000AAAA000ull, 12, id, 10);
    uint32_t guest_bucket = bucket_of(0x1000, 12, 20, 2);
    uint64_t s2_level1 = (alb_mem_read64(s2_root39 * 4096 + 8 * 2) >> 10) & ((1ull << 44) - 1);

    printf("model: fault records of hashed walks\n");

    record("hashed miss on every size, no address", 1, 5, 0x30, id, 0x000000000DDDD000ull, 0, F_PAGE, 0, 0, 0, 0);
    record("hashed miss with a bucket address", 0, 5, 0x30, id, 0x000000000DDDD000ull, 0, F_PAGE, 0, 0, 0,
           base + 64 * bucket_of(0x000000000DDDD000ull, 12, id, 10));
    record("hashed chain over HBOUND at the last bucket read", 1, 5, 0x31, id, 0x000000000BBBB000ull, 0, F_CHAIN,
           0, 0, 0, base + 64 * 0x403);
    record("hashed chain over HBOUND at the bucket not read", 0, 5, 0x31, id, 0x000000000BBBB000ull, 0, F_CHAIN,
           0, 0, 0, base + 64 * 0x404);
    record("hashed W without R at its entry", 1, 5, 0x32, id, 0x0000000066601000ull, 0, F_PAGE, 0, 0, 0,
           base + 64 * bucket_of(0x0000000066601000ull, 12, id, 10));
    record("hashed W without R at level 4", 0, 5, 0x32, id, 0x0000000066601000ull, 0, F_PAGE, 0, 4, 0,
           base + 64 * bucket_of(0x0000000066601000ull, 12, id, 10));
    record("hashed A clear with update off at its entry", 1, 5, 0x33, id, 0x0000000066604000ull, 2, F_PAGE, 0, 0,
           0, base + 64 * bucket_of(0x0000000066604000ull, 12, id, 10));

    /* Bucket line with a read error inside the window, checked in every field */
    alb_mem_error(base + 64 * head + 32, 15);
    alb_model_set_error_records(1);
    record("hashed bucket read error at the bucket", 1, 5, 0x34, id, 0x000000000AAAA000ull, 0, F_ACCESS, 0, 0, 0,
           base + 64 * head);
    record("hashed bucket read error at another entry", 0, 5, 0x34, id, 0x000000000AAAA000ull, 0, F_ACCESS, 0, 0,
           0, base + 64 * head + 16);
    record("hashed bucket read error with a level", 0, 5, 0x34, id, 0x000000000AAAA000ull, 0, F_ACCESS, 0, 2, 0,
           base + 64 * head);
    alb_model_set_error_records(0);
    record("hashed bucket read error, request fields only", 1, 5, 0x34, id, 0x000000000AAAA000ull, 0, F_ACCESS, 0,
           2, 0, 0);

    /* Bucket page that the second stage does not map: GPA of the bucket, level-1 second-stage PTE */
    record("hashed over Sv39x4, guest-page fault on the bucket", 1, 6, 0x35, 20, 0x1000, 0, F_GUEST, 1, 1,
           0x90000000ull + 64 * guest_bucket, s2_level1 * 4096 + 8 * 0x80);
    record("hashed over Sv39x4, bucket GPA without its offset", 0, 6, 0x35, 20, 0x1000, 0, F_GUEST, 1, 1,
           0x90000000ull, s2_level1 * 4096 + 8 * 0x80);
}

static void test_window(void)
{
    uint64_t table;
    uint64_t pointer_addr;

    printf("model: instant in the window\n");

    alb_mem_write64(leaf_window, pte(0x222, V | R | W | U | A | D), 1000);
    response("old PTE inside the window", 1, 0, 0, 0x1400000, 0, 500, 1500, F_NONE, 0x111, S4K, S4K, 0xD7);
    response("new PTE inside the window", 1, 0, 0, 0x1400000, 0, 500, 1500, F_NONE, 0x222, S4K, S4K, 0xD7);
    response("neither PTE", 0, 0, 0, 0x1400000, 0, 500, 1500, F_NONE, 0x333, S4K, S4K, 0xD7);
    response("PTE rewritten before acceptance", 0, 0, 0, 0x1400000, 0, 1200, 1500, F_NONE, 0x111, S4K, S4K,
             0xD7);
    response("PTE written after the response", 0, 0, 0, 0x1400000, 0, 500, 900, F_NONE, 0x222, S4K, S4K,
             0xD7);
    response("wrong size", 0, 0, 0, 0x1400000, 0, 500, 1500, F_NONE, 0x222, S2M, S4K, 0xD7);
    response("fault with nonzero fields", 0, 0, 0, 0x1400000, 0, 500, 1500, F_PAGE, 0x222, 0, 0, 0);

    /* Rewrite the pointer above the leaf to a new table */
    table = host_pages(1, 1);
    alb_mem_write64(table * 4096 + 8 * ((0x1400000ull >> 12) & 0x1FF), pte(0x444, V | R | U | A), 1500);
    pointer_addr = sv39_root * 4096 + 8 * ((0x1400000ull >> 30) & 0x1FF);
    pointer_addr = ((alb_mem_read64(pointer_addr) >> 10) & ((1ull << 44) - 1)) * 4096 +
                   8 * ((0x1400000ull >> 21) & 0x1FF);
    alb_mem_write64(pointer_addr, pte(table, V), 2000);
    response("before a pointer rewrite", 1, 0, 0, 0x1400000, 0, 1800, 2200, F_NONE, 0x222, S4K, S4K, 0xD7);
    response("after a pointer rewrite", 1, 0, 0, 0x1400000, 0, 1800, 2200, F_NONE, 0x444, S4K, S4K, 0x53);
    response("pointer rewrite after the response", 0, 0, 0, 0x1400000, 0, 1800, 1999, F_NONE, 0x444, S4K,
             S4K, 0x53);

    /* CTRL.EN cleared and set again */
    alb_model_reg_write(0x004, 0, 3000);
    alb_model_reg_write(0x004, 1, 3100);
    response("disabled inside the window", 1, 0, 0, 0x1400000, 0, 2900, 3050, F_DISABLED, 0, 0, 0, 0);
    response("disabled after CTRL.EN set again", 0, 0, 0, 0x1400000, 0, 3110, 3200, F_DISABLED, 0, 0, 0, 0);

    /* AXI errors on a table line and on a context entry */
    alb_mem_error(table * 4096 + 8 * ((0x1400000ull >> 12) & 0x1FF), 3500);
    response("access fault after a read error in the window", 1, 0, 0, 0x1400000, 0, 3400, 3600, F_ACCESS, 0,
             0, 0, 0);
    response("access fault with the error before acceptance", 0, 0, 0, 0x1400000, 0, 3550, 3600, F_ACCESS, 0,
             0, 0, 0);
    response("access fault on an untouched line", 0, 0, 0, 0x0000001234567000ull, 0, 3400, 3600, F_ACCESS,
             0, 0, 0, 0);
    alb_mem_error(CTX_TABLE + 8, 3700);
    response("context fault after a context read error", 1, 0, 0, 0x1400000, 0, 3650, 3750, F_CONTEXT, 0, 0,
             0, 0);
    response("context fault for another context line", 0, 0, 1, 0x5000, 0, 3650, 3750, F_CONTEXT, 0, 0, 0,
             0);

    /* Log a write out of cycle order */
    alb_mem_write64(0x500000, 7, 50);
    alb_mem_write64(0x500000, 5, 20);
    result(alb_mem_read64(0x500000) == 7, "read of the latest word after a write logged out of order",
           "bad value");
    expect_fault("model still answers after an out-of-order write", 0, 0x0000008000000000ull, 0, 60, F_PAGE);
}

static void test_ad_strict(void)
{
    uint64_t old = pte(0x777, V | R | W);

    printf("model: A/D updates in the image\n");

    response("A shown set without an update in memory", 0, 1, 1, 0x5000, 0, 4000, 4100, F_NONE, 0x777, S4K,
             S4K, 0x47);
    result(alb_mem_amo_compare64(leaf_5000_sv48, old, old | A, 4050) == old, "AtomicCompare returns the old value",
           "wrong old value");
    response("A set by an AtomicCompare in the window", 1, 1, 1, 0x5000, 0, 4000, 4100, F_NONE, 0x777, S4K,
             S4K, 0x47);
    response("response before the AtomicCompare", 0, 1, 1, 0x5000, 0, 4000, 4040, F_NONE, 0x777, S4K, S4K,
             0x47);
    alb_model_set_ad_strict(0);
    response("same, with the update rule relaxed", 1, 1, 1, 0x5000, 0, 4000, 4040, F_NONE, 0x777, S4K, S4K,
             0x47);
    alb_model_set_ad_strict(1);
    response("write shown dirty while memory has only A", 0, 1, 1, 0x5000, 1, 4000, 4100, F_NONE, 0x777, S4K,
             S4K, 0xC7);
    result(alb_mem_amo_compare64(leaf_5000_sv48, old, old | A | D, 4060) == (old | A),
           "failed AtomicCompare leaves memory", "wrong old value");
    result(alb_mem_read64(leaf_5000_sv48) == (old | A), "memory after a failed compare", "changed");
    result(alb_model_amo_violations() == 0, "no update rule broken so far", alb_model_last_error());
    alb_mem_amo_compare64(0x600000, 0x1, 0x401, 4070);
    result(alb_model_amo_violations() == 1, "AtomicCompare that changes the PPN is flagged", "not flagged");

    /* The update lands while CTRL.EN is clear, so no later instant gives the same walk */
    alb_model_reg_write(0x004, 0, 4200);
    result(alb_mem_amo_compare64(leaf_5000_sv48, old | A, old | A | D, 4210) == (old | A),
           "AtomicCompare sets D", "wrong old value");
    response("write whose update lands while EN is clear", 1, 1, 1, 0x5000, 1, 4150, 4300, F_NONE, 0x777, S4K,
             S4K, 0xC7);
    alb_model_reg_write(0x004, 1, 4400);

    /* An AtomicCompare error excuses only the requests that need its update */
    alb_mem_write64(leaf_5000_sv48, old | A, 4500);
    alb_mem_amo_error(leaf_5000_sv48, 4550);
    response("write with an access fault after the error of its D update", 1, 1, 1, 0x5000, 1, 4520, 4600,
             F_ACCESS, 0, 0, 0, 0);
    response("read with an access fault after that error, needing no update", 0, 1, 1, 0x5000, 0, 4520, 4600,
             F_ACCESS, 0, 0, 0, 0);
    response("read with its translation after that error", 1, 1, 1, 0x5000, 0, 4520, 4600, F_NONE, 0x777, S4K,
             S4K, 0x47);
    response("write with an access fault from an error before acceptance", 0, 1, 1, 0x5000, 1, 4560, 4600,
             F_ACCESS, 0, 0, 0, 0);
    alb_mem_write64(leaf_5000_sv48, old | A | D, 4700);
}

static void test_inval(void)
{
    uint64_t ring_slot;

    printf("model: INVAL and SYNC\n");

    /* INVAL by VA with a rewrite just before it */
    alb_mem_write64(leaf_inval, pte(0x600, V | R | W | U | A | D), 5000);
    alb_model_inval(0, 0, 0x11, 0, 0x1A00000, 5010);
    response("old result before SYNC", 1, 3, 0, 0x1A00000, 0, 4900, 5040, F_NONE, 0x500, S4K, S4K, 0xD7);
    result(alb_model_shootdown(2, 0, 0x9999, 0x11, 0, 0x1A00ABC, 5020) == 0, "shootdown matches the INVAL",
           alb_model_last_error());
    result(alb_model_shootdown(2, 1, 0, 0x11, 0, 0, 5021) != 0, "stray shootdown is refused", "accepted");
    response("old result after the client's shootdown", 0, 2, 0, 0x1A00000, 0, 4900, 5030, F_NONE, 0x500,
             S4K, S4K, 0xD7);
    response("old result to another client before SYNC", 1, 3, 0, 0x1A00000, 0, 4900, 5030, F_NONE, 0x500,
             S4K, S4K, 0xD7);
    alb_model_sync(5050);
    response("old result after SYNC", 0, 3, 0, 0x1A00000, 0, 4900, 5100, F_NONE, 0x500, S4K, S4K, 0xD7);
    response("new result after SYNC", 1, 3, 0, 0x1A00000, 0, 4900, 5100, F_NONE, 0x600, S4K, S4K, 0xD7);
    response("old result accepted after the INVAL", 0, 3, 0, 0x1A00000, 0, 5015, 5100, F_NONE, 0x500, S4K,
             S4K, 0xD7);

    /* Scope misses */
    alb_mem_write64(leaf_scope, pte(0x800, V | R | W | U | A | D), 5900);
    alb_mem_write64(leaf_scope, pte(0x801, V | R | W | U | A | D), 6000);
    alb_model_inval(0, 0, 0x99, 0, 0x1600000, 6010);
    alb_model_inval(0, 0, 0x11, 0, 0x1601000, 6011);
    alb_model_inval(1, 0, 0x11, 0x5, 0, 6012);
    alb_model_inval(2, 0, 0, 0x5, 0, 6013);
    alb_model_inval(3, 1, 0x22, 0, 0, 6014);
    alb_model_sync(6050);
    response("INVALs of other ASID, page, VMID or context", 1, 3, 0, 0x1600000, 0, 5950, 6100, F_NONE, 0x800,
             S4K, S4K, 0xD7);
    alb_model_inval(2, 0, 0, 0, 0, 6060);
    alb_model_sync(6070);
    response("INVAL VMID 0 covers a single-stage context", 0, 3, 0, 0x1600000, 0, 5950, 6100, F_NONE, 0x800,
             S4K, S4K, 0xD7);

    /* INVAL by VA inside a 2 MiB span */
    alb_mem_write64(leaf_2m, pte(0x40600, V | R | W | X | U | A | D), 7000);
    alb_model_inval(0, 0, 0x11, 0, 0x40700000ull, 7010);
    alb_model_sync(7050);
    response("old 2 MiB result after an INVAL of another 4 KiB page in it", 0, 4, 0, 0x40603000ull, 0, 6900,
             7100, F_NONE, 0x40403, S2M, S2M, 0xDF);
    response("new 2 MiB result", 1, 4, 0, 0x40603000ull, 0, 6900, 7100, F_NONE, 0x40603, S2M, S2M, 0xDF);
    response("old result claiming a 4 KiB span misses the INVAL", 0, 4, 0, 0x40603000ull, 0, 6900, 7100,
             F_NONE, 0x40403, S4K, S4K, 0xDF);

    /* Commands read from the ring at the tail write */
    alb_model_reg_write(0x020, (uint32_t)RING_BASE, 7900);
    alb_model_reg_write(0x024, 0, 7900);
    alb_model_reg_write(0x028, 4, 7900);
    alb_model_reg_write(0x034, 1, 7900);
    alb_mem_write64(RING_BASE + 0, 0x01 | 4 << 8, 7990);
    alb_mem_write64(RING_BASE + 8, 0, 7990);
    alb_mem_write64(RING_BASE + 16, 0x02 | 1 << 8, 7990);
    alb_mem_write64(leaf_ring, pte(0x12346, V | R | W | U | A | D), 8000);
    alb_model_reg_write(0x030, 2, 8010);
    alb_model_sync(8050);
    response("ring INVAL ALL, old result after SYNC", 0, 5, 0, 0x0000001234567000ull, 0, 7950, 8100, F_NONE,
             0x12345, S4K, S4K, 0xD7);
    response("ring INVAL ALL, new result after SYNC", 1, 5, 0, 0x0000001234567000ull, 0, 7950, 8100, F_NONE,
             0x12346, S4K, S4K, 0xD7);

    /* Two SYNCs in one tail write complete one at a time */
    ring_slot = RING_BASE + 16 * 2;
    alb_mem_write64(ring_slot + 0, 0x01 | 3 << 8 | 1ull << 16 | 0x22ull << 32, 8990);
    alb_mem_write64(ring_slot + 8, 0, 8990);
    alb_mem_write64(ring_slot + 16, 0x02, 8990);
    alb_mem_write64(ring_slot + 32, 0x01 | 4 << 8, 8990);
    alb_mem_write64(ring_slot + 40, 0, 8990);
    alb_mem_write64(ring_slot + 48, 0x02, 8990);
    alb_mem_write64(leaf_ring, pte(0x12347, V | R | W | U | A | D), 9000);
    alb_model_reg_write(0x030, 6, 9010);
    alb_model_sync(9050);
    response("first SYNC covers only the INVAL of context 1", 1, 5, 0, 0x0000001234567000ull, 0, 8950, 9100,
             F_NONE, 0x12346, S4K, S4K, 0xD7);
    alb_model_sync(9200);
    response("second SYNC covers the INVAL ALL", 0, 5, 0, 0x0000001234567000ull, 0, 8950, 9300, F_NONE,
             0x12346, S4K, S4K, 0xD7);

    /* Scope of held translations and faults */
    result(alb_model_in_scope(0, 0, 0x11, 0, 0x40700000ull, 0, 0x40603000ull, F_NONE, S2M, 9400) == 1,
           "INVAL by VA covers a 2 MiB span", "missed");
    result(alb_model_in_scope(0, 0, 0x11, 0, 0x40700000ull, 0, 0x40603000ull, F_NONE, S4K, 9400) == 0,
           "INVAL by VA misses another 4 KiB page", "matched");
    result(alb_model_in_scope(0, 0, 0x11, 0, 0x3FF00000ull, 0, 0x1A00000ull, F_PAGE, 0, 9400) == 1,
           "INVAL by VA covers a fault inside the 1 GiB leaf of Sv39", "missed");
    result(alb_model_in_scope(0, 0, 0x11, 0, 0x40000000ull, 0, 0x1A00000ull, F_PAGE, 0, 9400) == 0,
           "INVAL by VA misses a fault in another 1 GiB slot of Sv39", "matched");
    result(alb_model_in_scope(1, 0, 0x11, 0, 0, 3, 0x1A00000ull, F_CONTEXT, 0, 9400) == 0,
           "INVAL by ASID misses a context fault", "matched");
    result(alb_model_in_scope(3, 3, 0x11, 0, 0, 3, 0x1A00000ull, F_CONTEXT, 0, 9400) == 1,
           "INVAL by context covers a context fault", "missed");
    result(alb_model_in_scope(5, 3, 0x11, 0, 0, 3, 0x1A00000ull, F_NONE, S4K, 9400) == 0,
           "illegal scope covers nothing", "matched");
}

static void amo_rule(const char *name, int allowed, uint64_t addr, uint64_t cmp, uint64_t swap,
                     uint64_t cycle)
{
    uint32_t before = alb_model_amo_violations();
    uint64_t word = alb_mem_read64(addr);

    /* Put the word back after the update, so that each case starts from the same image */
    alb_mem_amo_compare64(addr, cmp, swap, cycle);
    alb_mem_write64(addr, word, cycle + 1);
    result((alb_model_amo_violations() == before) == allowed, name,
           allowed ? alb_model_amo_error() : "not flagged");
}

static void test_error_reach_and_amo_need(void)
{
    uint64_t va_err = 0x0000003000000000ull;
    uint64_t va_new = 0x0000003000200000ull;
    uint64_t old_leaf;
    uint64_t new_leaf;
    uint64_t pointer;
    uint64_t va_a = 0x0000003100000000ull;
    uint64_t va_b = 0x0000003100001000ull;
    uint64_t leaf_a;
    uint64_t leaf_b;
    uint64_t leaf_c;
    uint64_t pte_a = pte(0x931, V | R | W);
    uint64_t pte_b = pte(0x932, V | R | W | A);
    uint64_t pte_c = pte(0x933, V | R | W | U);
    uint64_t va_s1 = 0x00A00000ull;
    uint64_t pte_s1 = pte(0x100005, V | R | W | U | A);
    uint64_t leaf_s1;
    uint32_t fault;
    uint64_t ppn;
    uint32_t size;
    uint32_t span;
    uint32_t perm;

    printf("model: AXI errors on the walk's path, and A/D updates that a request needs\n");

    /* A leaf, then its level-1 pointer moved to another leaf table */
    setup_cycle = 10000;
    old_leaf = map(&host, sv48_root, 4, 0, va_err, 0, pte(0x901, V | R | W | A | D));
    new_leaf = map(&host, sv48_root, 4, 0, va_new, 0, pte(0x902, V | R | W | A | D));
    pointer = sv48_root * 4096 + 8 * ((va_err >> 39) & 0x1FF);
    pointer = ((alb_mem_read64(pointer) >> 10) & ((1ull << 44) - 1)) * 4096 + 8 * ((va_err >> 30) & 0x1FF);
    pointer = ((alb_mem_read64(pointer) >> 10) & ((1ull << 44) - 1)) * 4096 + 8 * ((va_err >> 21) & 0x1FF);
    alb_mem_write64(pointer, pte(new_leaf >> 12, V), 10300);

    alb_mem_error(old_leaf, 10250);
    response("error on the leaf line after the walk reached it", 1, 0, 1, va_err, 0, 10200, 10280, F_ACCESS, 0,
             0, 0, 0);
    response("error on the leaf line before acceptance", 0, 0, 1, va_err, 0, 10260, 10290, F_ACCESS, 0, 0, 0,
             0);
    alb_mem_error(new_leaf, 10290);
    response("error on a line that the walk reaches only after the error", 0, 0, 1, va_err, 0, 10270, 10440,
             F_ACCESS, 0, 0, 0, 0);
    alb_mem_error(old_leaf, 10400);
    response("error on a line that the walk left before the error", 0, 0, 1, va_err, 0, 10350, 10500, F_ACCESS,
             0, 0, 0, 0);
    alb_mem_error(new_leaf, 10450);
    response("error on the new leaf line after the pointer moved", 1, 0, 1, va_err, 0, 10350, 10500, F_ACCESS, 0,
             0, 0, 0);
    response("error on the old leaf line, walk accepted before the move", 1, 0, 1, va_err, 0, 10200, 10500,
             F_ACCESS, 0, 0, 0, 0);

    /* Leaves with A clear, A set and D clear, and U set under a supervisor context */
    setup_cycle = 11000;
    leaf_a = map(&host, sv48_root, 4, 0, va_a, 0, pte_a);
    leaf_b = map(&host, sv48_root, 4, 0, va_b, 0, pte_b);
    leaf_c = map(&host, sv48_root, 4, 0, va_b + 0x1000, 0, pte_c);
    amo_rule("update before any request is followed", 1, leaf_a, pte_a, pte_a | A, 11010);

    alb_model_request(0, 5, 1, va_a, 0, 11100);
    amo_rule("A for a read of a leaf with A clear", 1, leaf_a, pte_a, pte_a | A, 11150);
    amo_rule("D for a read", 0, leaf_a, pte_a, pte_a | A | D, 11170);
    amo_rule("failed compare, which changes nothing", 1, leaf_a, pte_a | X, pte_a | X | A, 11180);
    amo_rule("update of a leaf that no request walks", 0, leaf_b, pte_b, pte_b | D, 11190);
    alb_model_request(1, 9, 1, va_b, 1, 11200);
    amo_rule("D for a write of a leaf with D clear", 1, leaf_b, pte_b, pte_b | D, 11210);
    alb_model_request(2, 3, 1, va_a, 3, 11230);
    alb_model_request_done(0, 5);
    amo_rule("A for the reserved access code, a read", 1, leaf_a, pte_a, pte_a | A, 11240);
    alb_model_request_done(2, 3);
    amo_rule("A after every request of the leaf was answered", 0, leaf_a, pte_a, pte_a | A, 11260);
    alb_model_request(3, 1, 1, va_b + 0x1000, 0, 11300);
    amo_rule("A for a leaf that fails its privilege check", 0, leaf_c, pte_c, pte_c | A, 11310);
    alb_model_request(4, 1, 0, 0x0000001234567000ull, 0, 11320);
    alb_mem_write64(leaf_ring, pte(0x12345, V | R | W | U), 11320);
    amo_rule("A with ADUE clear", 0, leaf_ring, pte(0x12345, V | R | W | U), pte(0x12345, V | R | W | U | A),
             11330);
    alb_model_dut_reset(11400);
    alb_model_reg_write(0x010, (uint32_t)CTX_TABLE, 11401);
    alb_model_reg_write(0x018, 0x200, 11401);
    alb_model_reg_write(0x004, 1, 11401);
    amo_rule("A after a reset dropped the requests", 0, leaf_a, pte_a, pte_a | A, 11410);

    /* First-stage D for a write that the final second stage then denies */
    setup_cycle = 11500;
    leaf_s1 = map(&guest, 0x80000, 3, 0, va_s1, 0, pte_s1);
    expect_fault("write denied by the final second stage after the first-stage update", 17, va_s1, 1, 11510,
                 F_GUEST);
    alb_model_request(5, 2, 17, va_s1, 1, 11520);
    amo_rule("first-stage D before a guest-page fault on the final page", 1, leaf_s1, pte_s1, pte_s1 | D, 11530);
    alb_model_request_done(5, 2);
    alb_model_request(6, 2, 17, va_s1, 0, 11540);
    amo_rule("first-stage D for a read that the final page allows", 0, leaf_s1, pte_s1, pte_s1 | D, 11550);

    /* Failed AtomicCompare for D of a leaf with A set: only the walks that make the update may fault */
    alb_mem_amo_error(leaf_b, 11600);
    response("AtomicCompare error on the write's own update", 1, 0, 1, va_b, 1, 11590, 11620, F_ACCESS, 0, 0, 0,
             0);
    response("AtomicCompare error on a word that a read only reads", 0, 0, 1, va_b, 0, 11590, 11620, F_ACCESS, 0,
             0, 0, 0);
    response("AtomicCompare error before acceptance", 0, 0, 1, va_b, 1, 11610, 11620, F_ACCESS, 0, 0, 0, 0);
    response("read of the leaf line after an AtomicCompare error", 1, 0, 1, va_b, 0, 11590, 11620, F_NONE, 0x932,
             S4K, S4K, V | R | W | A);

    /* Record of the failed update: the leaf and its level */
    alb_model_set_error_records(1);
    alb_model_request(7, 4, 1, va_b, 1, 11590);
    result(alb_model_check_record(7, 4, 1, va_b, 1, 11590, 11620,
                                  F_ACCESS | 1ull << 4 | 7ull << 8 | 4ull << 16 | 1ull << 32, va_b, 0, leaf_b) == 0,
           "record of an AtomicCompare error names the leaf", alb_model_last_error());
    result(alb_model_check_record(7, 4, 1, va_b, 1, 11590, 11620,
                                  F_ACCESS | 1ull << 4 | 7ull << 8 | 4ull << 16 | 1ull << 32, va_b, 0, 0) != 0,
           "record of an AtomicCompare error without the leaf", "accepted");
    alb_model_request_done(7, 4);
    alb_model_set_error_records(0);

    /* Update word of the last prediction */
    alb_model_expect(1, va_b, 1, 11590, &fault, &ppn, &size, &span, &perm);
    result(alb_model_update_word(0) == leaf_b && alb_model_update_word(1) == ~0ull,
           "update word of a write to a leaf with D clear", "wrong word");
}

/* Compare the model's fault and its page-request classification with hand-computed ones */
static void classify(const char *name, uint32_t ctxid, uint64_t va, uint32_t acc, uint64_t cycle,
                     uint32_t fault, int recov, int stall)
{
    uint32_t got_fault, got_size, got_span, got_perm;
    uint64_t got_ppn;
    char detail[512];

    alb_model_expect(ctxid, va, acc, cycle, &got_fault, &got_ppn, &got_size, &got_span, &got_perm);
    snprintf(detail, sizeof(detail), "expected fault=%u recoverable=%d stall=%d, model gave fault=%u recoverable=%d stall=%d (%s)",
             fault, recov, stall, got_fault, alb_model_last_recoverable(), alb_model_last_stall(),
             alb_model_last_error());
    result(got_fault == fault && alb_model_last_recoverable() == recov && alb_model_last_stall() == stall, name,
           detail);
}

/* Check the stall verdict that alb_model_check gives with an accepted fault response */
static void stall_verdict(const char *name, int stalls, uint32_t ctxid, uint64_t va, uint32_t acc, uint64_t t_accept,
                          uint64_t t_rsp, uint32_t fault)
{
    int rc = alb_model_check(0, ctxid, va, acc, t_accept, t_rsp, fault, 0, 0, 0, 0);
    char detail[1024];

    snprintf(detail, sizeof(detail), "check %s, stall verdict %d (%s)", rc ? "refused" : "accepted",
             alb_model_check_stalls(), alb_model_last_error());
    result(rc == 0 && alb_model_check_stalls() == stalls, name, detail);
}

static void prq_record(const char *name, int accept, uint32_t ctxid, uint64_t va, uint32_t acc, uint64_t t_from,
                       uint64_t t_to, uint64_t cause, uint64_t level, uint64_t addr, uint64_t stag)
{
    uint64_t word0 = cause | (uint64_t)acc << 4 | 1ull << 7 | 9ull << 8 | level << 12 | 0x42ull << 16 |
                     (uint64_t)ctxid << 32 | stag << 48;
    int rc = alb_model_check_prq_record(9, 0x42, ctxid, va, acc, t_from, t_to, word0, va & ~0xFFFull, 0, addr);
    char detail[1024];

    snprintf(detail, sizeof(detail), "%s: %s", accept ? "refused" : "accepted", alb_model_last_error());
    result(accept ? rc == 0 : rc != 0, name, detail);
}

/* Recoverable faults, the STALL bit and the stall verdict of a response */
static void test_page_requests(void)
{
    context_t c;
    uint64_t leaf;
    uint64_t va = 0x0000000001300000ull;
    uint32_t hashed_id = 0x123;
    uint32_t fault;
    uint64_t ppn;
    uint32_t size;
    uint32_t span;
    uint32_t perm;

    printf("model: recoverable faults and the STALL bit\n");

    /* Single stage, each cause once */
    classify("translation is not recoverable", 0, 0x0000001234567000ull, 0, 10, F_NONE, 0, 0);
    classify("leaf V clear is recoverable", 0, 0x0000000001250000ull, 0, 10, F_PAGE, 1, 0);
    classify("pointer V clear is recoverable", 2, 0x0000400000000000ull, 0, 10, F_PAGE, 1, 0);
    classify("U clear with UMODE set is recoverable", 0, 0x00000000012A0000ull, 0, 10, F_PAGE, 1, 0);
    classify("U set with UMODE clear is recoverable", 1, 0x6000, 0, 10, F_PAGE, 1, 0);
    classify("read of execute-only is recoverable", 0, 0x00000000012D0000ull, 0, 10, F_PAGE, 1, 0);
    classify("A clear, update off, is recoverable", 0, 0x00000000012B0000ull, 0, 10, F_PAGE, 1, 0);
    classify("D clear on a write, update off, is recoverable", 0, 0x00000000012C0000ull, 1, 10, F_PAGE, 1, 0);
    classify("W without R is not", 0, 0x0000000001260000ull, 0, 10, F_PAGE, 0, 0);
    classify("reserved bit 54 is not", 0, 0x0000000001270000ull, 0, 10, F_PAGE, 0, 0);
    classify("PBMT set is not", 0, 0x0000000001280000ull, 0, 10, F_PAGE, 0, 0);
    classify("pointer at level 0 is not", 0, 0x0000000001290000ull, 0, 10, F_PAGE, 0, 0);
    classify("pointer with A set is not", 0, 0x0000000003400000ull, 0, 10, F_PAGE, 0, 0);
    classify("bad Svnapot encoding is not", 0, 0x0000000001240000ull, 0, 10, F_PAGE, 0, 0);
    classify("misaligned 2 MiB is not", 0, 0x0000000003000000ull, 0, 10, F_PAGE, 0, 0);
    classify("non-canonical VA is not", 0, 0x0000008000000000ull, 0, 10, F_PAGE, 0, 0);
    classify("Sv57 level-4 leaf is not", 2, 0x0001000000000000ull, 0, 10, F_PAGE, 0, 0);
    classify("bare VA above 56 bits is not", 3, 0x0100000000000000ull, 0, 10, F_ACCESS, 0, 0);
    classify("context V clear is not", 7, 0x1000, 0, 10, F_CONTEXT, 0, 0);
    classify("context beyond CTX_NUM is not", 0x300, 0x1000, 0, 10, F_CONTEXT, 0, 0);
    classify("disabled is not", 0, 0x1000, 0, 0, F_DISABLED, 0, 0);

    /* Two stages */
    classify("second-stage write denied is recoverable", 4, 0x80005000ull, 1, 10, F_GUEST, 1, 0);
    classify("second-stage U clear is recoverable", 4, 0x80006000ull, 0, 10, F_GUEST, 1, 0);
    classify("final guest page unmapped is recoverable", 4, 0x80007000ull, 0, 10, F_GUEST, 1, 0);
    classify("guest table page unmapped is recoverable", 4, 0xC0000000ull, 0, 10, F_GUEST, 1, 0);
    classify("first-stage update through a page with D clear, update off, is recoverable", 18, 0x00610000ull, 0, 10,
             F_GUEST, 1, 0);
    classify("first-stage update through a page without W is recoverable", 17, 0x00810000ull, 0, 10, F_GUEST, 1,
             0);
    classify("GPA wider than the second stage is not", 4, 0x100000000ull, 0, 10, F_GUEST, 0, 0);
    classify("first-stage root GPA too wide is not", 25, 0x1000, 0, 10, F_GUEST, 0, 0);
    classify("second-stage misaligned 2 MiB is not", 5, 0x66600000ull, 0, 10, F_GUEST, 0, 0);
    classify("Sv57x4 level-4 leaf is not", 21, 0x0001000000000000ull, 0, 10, F_GUEST, 0, 0);
    setup_cycle = 20000;
    map(&host, s2_root39, 3, 1, 0x100008000ull, 0, pte(0x333338, V | R | W | U));
    classify("second-stage A clear, update off, is recoverable", 4, 0x80008000ull, 0, 20010, F_GUEST, 1, 0);

    /* Hashed */
    classify("hashed miss on every size is recoverable", hashed_id, 0x000000000DDDD000ull, 0, 10, F_PAGE, 1, 0);
    classify("hashed wrong access is recoverable", hashed_id, 0x0000001234503000ull, 1, 10, F_PAGE, 1, 0);
    classify("hashed A clear, update off, is recoverable", hashed_id, 0x0000000066604000ull, 0, 10, F_PAGE, 1, 0);
    classify("hashed miss over a second stage is recoverable", 19, 0x2000, 0, 10, F_PAGE, 1, 0);
    classify("hashed bucket page unmapped in the second stage is recoverable", 20, 0x1000, 0, 10, F_GUEST, 1, 0);
    classify("hashed chain over HBOUND is not", hashed_id, 0x000000000BBBB000ull, 0, 10, F_CHAIN, 0, 0);
    classify("hashed loop is not", hashed_id, 0x000000000CCCC000ull, 0, 10, F_CHAIN, 0, 0);
    classify("hashed W without R is not", hashed_id, 0x0000000066601000ull, 0, 10, F_PAGE, 0, 0);
    classify("hashed reserved bit 11 is not", hashed_id, 0x0000000066602000ull, 0, 10, F_PAGE, 0, 0);
    classify("hashed misaligned 2 MiB is not", hashed_id, 0x0000000077604000ull, 0, 10, F_PAGE, 0, 0);
    classify("hashed non-canonical VA is not", hashed_id, 0x0200000000000000ull, 0, 10, F_PAGE, 0, 0);

    /* STALL in every mode: Sv39 sharing context 0's tables, bare, and hashed */
    memset(&c, 0, sizeof(c));
    c.v = 1;
    c.s1mode = 1;
    c.asid = 0x11;
    c.s1root = sv39_root;
    c.umode = 1;
    c.stall = 1;
    put_context(0x40, &c);
    memset(&c, 0, sizeof(c));
    c.v = 1;
    c.umode = 1;
    c.stall = 1;
    put_context(0x41, &c);
    memset(&c, 0, sizeof(c));
    c.v = 1;
    c.s1mode = 4;
    c.umode = 1;
    c.hbase = HASH_BASE_PPN;
    c.hlog2 = 10;
    c.hbound = 3;
    c.hnprobe = 2;
    c.horder = 0 | 2 << 3 | 7 << 12;
    c.stall = 1;
    put_context(0x42, &c);
    classify("STALL on a Sv39 context", 0x40, 0x0000000001250000ull, 0, 20010, F_PAGE, 1, 1);
    classify("STALL with a fault that is not recoverable", 0x40, 0x0000000001270000ull, 0, 20010, F_PAGE, 0, 1);
    classify("STALL on a bare context, which translates", 0x41, 0x1000, 0, 20010, F_NONE, 0, 1);
    classify("STALL on a hashed context beside HORDER", 0x42, 0x000000000EEEE000ull, 0, 20010, F_PAGE, 1, 1);
    classify("STALL clear on context 0", 0, 0x0000000001250000ull, 0, 20010, F_PAGE, 1, 0);
    c.rsvd = 1;
    put_context(0x43, &c);
    classify("STALL with a context fault", 0x43, 0x1000, 0, 20010, F_CONTEXT, 0, 0);
    alb_model_expect(0x40, 0x0000000001600000ull, 0, 20010, &fault, &ppn, &size, &span, &perm);
    result(fault == F_NONE && ppn == 0x801, "STALL changes no translation", alb_model_last_error());

    /* Stall verdict of a fault response over a window */
    leaf = map(&host, sv39_root, 3, 0, va, 0, pte(0x130, R | W | U | A | D));
    alb_mem_write64(leaf, pte(0x130, V | R | W | U | A | D), 20100);
    alb_mem_write64(leaf, pte(0x130, V | R | W | U | A | D) | 1ull << 54, 20200);
    stall_verdict("recoverable fault of a STALL context must stall", 1, 0x40, va, 0, 20010, 20050, F_PAGE);
    stall_verdict("the same fault of a context without STALL", 0, 0, va, 0, 20010, 20050, F_PAGE);
    stall_verdict("fault at an instant that is not recoverable", 0, 0x40, va, 0, 20150, 20250, F_PAGE);
    response("translation after the page is mapped", 1, 0, 0x40, va, 0, 20050, 20150, F_NONE, 0x130, S4K, S4K,
             0xD7);
    result(alb_model_check_stalls() == 0, "translation has no stall verdict", "verdict set");
    alb_mem_write64(CTX_TABLE + 64 * 0x40 + 24, 0, 20300);
    alb_mem_write64(leaf, pte(0x130, R | W | U | A | D), 20300);
    alb_mem_write64(CTX_TABLE + 64 * 0x40 + 24, 1ull << 7, 20400);
    stall_verdict("STALL cleared for part of the window", 0, 0x40, va, 0, 20350, 20450, F_PAGE);
    stall_verdict("STALL set again", 1, 0x40, va, 0, 20410, 20450, F_PAGE);

    /* Page-request records */
    prq_record("page-request record of a recoverable fault", 1, 0x40, va, 0, 20010, 20050, F_PAGE, 0, leaf,
               0x3FFF);
    prq_record("page-request record with another level", 0, 0x40, va, 0, 20010, 20050, F_PAGE, 1, leaf, 0);
    prq_record("page-request record of a context without STALL", 0, 0, va, 0, 20010, 20050, F_PAGE, 0, leaf, 0);
    prq_record("page-request record of a fault that is not recoverable", 0, 0x40, va, 0, 20210, 20250, F_PAGE, 0,
               leaf, 0);
    prq_record("page-request record while STALL is clear", 0, 0x40, va, 0, 20150, 20350, F_PAGE, 0, leaf, 0x41);
    prq_record("page-request record once STALL is set again", 1, 0x40, va, 0, 20150, 20450, F_PAGE, 0, leaf, 0x41);
}

int main(void)
{
    alb_model_reset();

    /* Registers at cycle 1, tables at cycle 0 */
    alb_model_reg_write(0x010, (uint32_t)CTX_TABLE, 1);
    alb_model_reg_write(0x014, 0, 1);
    alb_model_reg_write(0x018, 0x200, 1);
    alb_model_reg_write(0x004, 1, 1);

    test_contexts();
    build_radix();
    test_sv39();
    test_sv48_sv57_bare();
    test_nested();
    test_nested_ad();
    test_hashed();
    test_nested_other();
    test_probe_and_width();
    test_records();
    test_hashed_records();
    test_window();
    test_ad_strict();
    test_inval();
    test_error_reach_and_amo_need();
    test_page_requests();

    printf("model: %u checks passed, %u failed\n", passed, failed);
    return failed ? 1 : 0;
}
