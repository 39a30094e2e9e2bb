/* Cross-check table image generator */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "alb_model.h"
#include "xcheck_layout.h"

#define PAGE 4096ull
#define FRAMES (XC_RAM_SIZE / PAGE)
#define CTX_BASE 0x80000ull
#define CHECK_MAX 4096
#define FAULTS_PER_MODE 32u

#define PTE_V 0x01ull
#define PTE_R 0x02ull
#define PTE_W 0x04ull
#define PTE_X 0x08ull
#define PTE_U 0x10ull
#define PTE_G 0x20ull
#define PTE_A 0x40ull
#define PTE_D 0x80ull
#define PTE_N (1ull << 63)

enum frame_use { FRAME_FREE, FRAME_RESERVED, FRAME_TABLE, FRAME_MARKER };

typedef struct {
    const char *name;
    uint32_t satp_mode;
    uint32_t s1mode;
    int top;
    int va_bits;
    uint64_t root;
    unsigned leaves[5];
    unsigned tables;
} mode_info_t;

typedef struct {
    uint64_t va;
    uint64_t pa;
    uint32_t kind;
} check_t;

static uint8_t frame_use[FRAMES];
static uint64_t *frame_data[FRAMES];
static uint64_t rng_state;
static unsigned table_frames_used;

static check_t checks[2][CHECK_MAX];
static unsigned check_count[2];

static mode_info_t modes[2] = {
    {"sv39", 8, ALB_S1_SV39, 2, 39, 0, {0}, 0},
    {"sv48", 9, ALB_S1_SV48, 3, 48, 0, {0}, 0},
};

static uint64_t rnd(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
}

static uint64_t rnd_below(uint64_t n)
{
    return rnd() % n;
}

static void die(const char *message)
{
    fprintf(stderr, "gen_tables: %s\n", message);
    exit(1);
}

static uint64_t frame_of(uint64_t pa)
{
    return (pa - XC_RAM_BASE) / PAGE;
}

static int in_ram(uint64_t pa)
{
    return pa >= XC_RAM_BASE && pa < XC_RAM_BASE + XC_RAM_SIZE;
}

/* Write a word to the image and to the model */
static void put64(uint64_t pa, uint64_t value)
{
    uint64_t frame;

    if (!in_ram(pa) || (pa & 7))
        die("word outside RAM or unaligned");
    frame = frame_of(pa);
    if (!frame_data[frame]) {
        frame_data[frame] = calloc(PAGE / 8, 8);
        if (!frame_data[frame])
            die("out of memory");
    }
    frame_data[frame][(pa % PAGE) / 8] = value;
    alb_mem_write64(pa, value, 0);
}

static uint64_t get64(uint64_t pa)
{
    uint64_t frame = frame_of(pa);

    if (!frame_data[frame])
        return 0;
    return frame_data[frame][(pa % PAGE) / 8];
}

static uint64_t canonical(const mode_info_t *m, uint64_t va)
{
    uint64_t sign = 1ull << (m->va_bits - 1);

    va &= (sign << 1) - 1;
    if (va & sign)
        va |= ~((sign << 1) - 1);
    return va;
}

static unsigned table_index(uint64_t va, int level)
{
    return (unsigned)((va >> (12 + 9 * level)) & 0x1FF);
}

/* Take a free table page at a random place in the table window */
static uint64_t alloc_table(void)
{
    uint64_t first = frame_of(XC_TABLE_BASE);
    uint64_t count = XC_TABLE_SIZE / PAGE;
    uint64_t frame;

    if (table_frames_used >= count)
        die("table window full");
    do
        frame = first + rnd_below(count);
    while (frame_use[frame] == FRAME_TABLE);
    frame_use[frame] = FRAME_TABLE;
    table_frames_used++;
    frame_data[frame] = calloc(PAGE / 8, 8);
    if (!frame_data[frame])
        die("out of memory");
    return XC_RAM_BASE + frame * PAGE;
}

/* Address of the PTE slot at a level, creating tables above it; 0 if a leaf is in the way */
static uint64_t leaf_slot(mode_info_t *m, uint64_t va, int level)
{
    uint64_t table = m->root << 12;
    uint64_t slot;
    uint64_t pte;
    int l;

    for (l = m->top; l > level; l--) {
        slot = table + 8 * table_index(va, l);
        pte = get64(slot);
        if (!(pte & PTE_V)) {
            table = alloc_table();
            m->tables++;
            put64(slot, ((table >> 12) << 10) | PTE_V);
        } else if (pte & (PTE_R | PTE_W | PTE_X)) {
            return 0;
        } else {
            table = ((pte >> 10) & ((1ull << 44) - 1)) << 12;
        }
    }
    return table + 8 * table_index(va, level);
}

/* Whether the tables give no leaf for a VA */
static int unmapped(const mode_info_t *m, uint64_t va)
{
    uint64_t table = m->root << 12;
    uint64_t pte;
    int l;

    if (canonical(m, va) != va)
        return 1;
    for (l = m->top; l >= 0; l--) {
        pte = get64(table + 8 * table_index(va, l));
        if (!(pte & PTE_V))
            return 1;
        if (pte & (PTE_R | PTE_W | PTE_X))
            return 0;
        table = ((pte >> 10) & ((1ull << 44) - 1)) << 12;
    }
    return 1;
}

/* Mostly readable leaves, a few execute-only or user leaves that S-mode loads must fault on */
static uint64_t leaf_flags(void)
{
    uint64_t flags = PTE_V | PTE_R | PTE_A | PTE_D;
    uint64_t pick = rnd_below(100);

    if (rnd_below(2))
        flags |= PTE_W;
    if (rnd_below(2))
        flags |= PTE_X;
    if (pick < 6)
        flags = (flags & ~(PTE_R | PTE_W)) | PTE_X;
    else if (pick < 12)
        flags |= PTE_U;
    if (rnd_below(4) == 0)
        flags |= PTE_G;
    return flags;
}

/* Kind of one check of a leaf: a read or a write, and whether S-mode may make it */
static uint32_t check_kind(uint64_t flags)
{
    int write = rnd_below(3) == 0;

    if (flags & PTE_U)
        return write ? XC_WRITE_FAULT : XC_READ_FAULT;
    if (write)
        return flags & PTE_W ? XC_WRITE : XC_WRITE_FAULT;
    return flags & PTE_R ? XC_READ : XC_READ_FAULT;
}

/* Pick checked VAs inside a page whose markers land in free frames */
static void add_checks(int mode_index, uint64_t va_base, uint64_t pa_base, uint64_t size, uint64_t flags,
                       unsigned wanted)
{
    unsigned taken = 0;
    unsigned tries;
    uint64_t offset;
    uint64_t frame;
    check_t *c;

    for (tries = 0; tries < 64 * wanted && taken < wanted; tries++) {
        offset = rnd_below(size) & ~7ull;
        if (!in_ram(pa_base + offset))
            continue;
        frame = frame_of(pa_base + offset);
        if (frame_use[frame] != FRAME_FREE)
            continue;
        if (check_count[mode_index] >= CHECK_MAX)
            die("check list full");
        frame_use[frame] = FRAME_MARKER;
        c = &checks[mode_index][check_count[mode_index]++];
        c->va = va_base + offset;
        c->kind = check_kind(flags);
        c->pa = xc_kind_faults(c->kind) ? XC_FAULT : pa_base + offset;
        taken++;
    }
}

/* Random free 4 KiB data frame */
static uint64_t data_frame(void)
{
    uint64_t first = frame_of(XC_DATA_BASE);
    uint64_t frame;

    do
        frame = first + rnd_below(FRAMES - first);
    while (frame_use[frame] != FRAME_FREE);
    return XC_RAM_BASE + frame * PAGE;
}

/* Random page base of a size in RAM */
static uint64_t data_block(uint64_t size)
{
    return XC_RAM_BASE + rnd_below(XC_RAM_SIZE / size) * size;
}

/* Map the pages of one mode */
static void build_mode(int mode_index)
{
    mode_info_t *m = &modes[mode_index];
    uint64_t span = 1ull << m->va_bits;
    uint64_t va;
    uint64_t pa;
    uint64_t slot;
    uint64_t flags;
    unsigned k;
    unsigned run;
    unsigned placed;

    m->root = alloc_table() >> 12;
    m->tables = 1;

    /* Place 1 GiB pages */
    for (placed = 0; placed < 12;) {
        va = canonical(m, rnd() & (span - 1) & ~((1ull << 30) - 1));
        slot = leaf_slot(m, va, 2);
        if (!slot || get64(slot))
            continue;
        pa = data_block(1ull << 30);
        flags = leaf_flags();
        put64(slot, ((pa >> 12) << 10) | flags);
        add_checks(mode_index, va, pa, 1ull << 30, flags, 4);
        m->leaves[ALB_SIZE_1G]++;
        placed++;
    }

    /* Place 2 MiB pages, a few of them sharing a table */
    for (placed = 0; placed < 40;) {
        va = canonical(m, rnd() & (span - 1) & ~((1ull << 21) - 1));
        run = 1 + (unsigned)rnd_below(4);
        for (k = 0; k < run && placed < 40; k++, va += 1ull << 21) {
            slot = leaf_slot(m, va, 1);
            if (!slot || get64(slot))
                break;
            pa = data_block(1ull << 21);
            flags = leaf_flags();
            put64(slot, ((pa >> 12) << 10) | flags);
            add_checks(mode_index, va, pa, 1ull << 21, flags, 3);
            m->leaves[ALB_SIZE_2M]++;
            placed++;
        }
    }

    /* Place 64 KiB Svnapot pages */
    for (placed = 0; placed < 12;) {
        va = canonical(m, rnd() & (span - 1) & ~((1ull << 16) - 1));
        slot = leaf_slot(m, va, 0);
        if (!slot)
            continue;
        for (k = 0; k < 16 && !get64(slot + 8 * k); k++)
            ;
        if (k < 16)
            continue;
        pa = data_block(1ull << 16);
        flags = leaf_flags();
        for (k = 0; k < 16; k++)
            put64(slot + 8 * k, PTE_N | ((((pa >> 12) & ~0xFull) | 0x8ull) << 10) | flags);
        add_checks(mode_index, va, pa, 1ull << 16, flags, 2);
        m->leaves[ALB_SIZE_64K]++;
        placed++;
    }

    /* Place runs of 4 KiB pages */
    for (placed = 0; placed < 240;) {
        va = canonical(m, rnd() & (span - 1) & ~(PAGE - 1));
        run = 1 + (unsigned)rnd_below(12);
        for (k = 0; k < run && placed < 240; k++, va += PAGE) {
            slot = leaf_slot(m, va, 0);
            if (!slot || get64(slot))
                break;
            pa = data_frame();
            flags = leaf_flags();
            put64(slot, ((pa >> 12) << 10) | flags);
            add_checks(mode_index, va, pa, PAGE, flags, 1);
            m->leaves[ALB_SIZE_4K]++;
            placed++;
        }
    }
}

/* VAs that must fault: unmapped neighbours of mapped pages, random and non-canonical VAs */
static void add_faults(int mode_index)
{
    mode_info_t *m = &modes[mode_index];
    unsigned count = check_count[mode_index];
    unsigned placed = 0;
    uint64_t va;
    check_t *c;

    while (placed < FAULTS_PER_MODE) {
        if (placed < 16)
            va = checks[mode_index][rnd_below(count)].va ^ (rnd_below(512) << 12);
        else if (placed < 28)
            va = canonical(m, rnd());
        else
            va = canonical(m, rnd()) ^ (1ull << (m->va_bits + rnd_below(64 - m->va_bits)));
        va &= ~7ull;
        if (!unmapped(m, va))
            continue;
        if (check_count[mode_index] >= CHECK_MAX)
            die("check list full");
        c = &checks[mode_index][check_count[mode_index]++];
        c->va = va;
        c->pa = XC_FAULT;
        c->kind = rnd_below(3) == 0 ? XC_WRITE_FAULT : XC_READ_FAULT;
        placed++;
    }
}

/* Ask the model for every checked VA and put the markers at its PAs */
static unsigned model_checks(void)
{
    unsigned disagreements = 0;
    unsigned mode_index;
    unsigned i;
    uint32_t fault;
    uint64_t ppn;
    uint32_t size;
    uint32_t span;
    uint32_t perm;
    uint64_t pa;
    check_t *c;

    alb_model_reg_write(ALB_REG_CTX_BASE_LO, (uint32_t)CTX_BASE, 0);
    alb_model_reg_write(ALB_REG_CTX_BASE_HI, 0, 0);
    alb_model_reg_write(ALB_REG_CTX_NUM, 2, 0);
    alb_model_reg_write(ALB_REG_CTRL, 1, 0);
    for (mode_index = 0; mode_index < 2; mode_index++) {
        uint64_t root = modes[mode_index].root;

        alb_mem_write64(CTX_BASE + 64 * mode_index,
                        1ull | ((uint64_t)modes[mode_index].s1mode << 1) | (1ull << 6) |
                            ((uint64_t)(mode_index + 1) << 8) | (root << 38),
                        0);
        alb_mem_write64(CTX_BASE + 64 * mode_index + 8, root >> 26, 0);
    }

    for (mode_index = 0; mode_index < 2; mode_index++) {
        for (i = 0; i < check_count[mode_index]; i++) {
            c = &checks[mode_index][i];
            alb_model_expect(mode_index, c->va, xc_kind_writes(c->kind) ? ALB_ACC_WRITE : ALB_ACC_READ, 1, &fault,
                             &ppn, &size, &span, &perm);
            pa = fault == ALB_FAULT_NONE ? (ppn << 12) | (c->va & (PAGE - 1)) : XC_FAULT;
            if (xc_kind_faults(c->kind) ? fault != ALB_FAULT_PAGE : pa != c->pa) {
                printf("gen_tables: model disagrees, %s va %016llx kind %u built for %016llx, model fault %u pa "
                       "%016llx (%s)\n",
                       modes[mode_index].name, (unsigned long long)c->va, c->kind, (unsigned long long)c->pa, fault,
                       (unsigned long long)pa, alb_model_last_error());
                disagreements++;
            }
            c->pa = pa;

            /* A write check finds the inverted VA and leaves the VA */
            if (pa != XC_FAULT && in_ram(pa))
                put64(pa, xc_kind_writes(c->kind) ? ~c->va : c->va);
        }
    }
    return disagreements;
}

/* Header and check lists for the program */
static void write_header(void)
{
    uint64_t list = XC_HEADER_BASE + 8 * (XC_HDR_MODE0 + 2 * XC_HDR_MODE_WORDS);
    uint64_t word;
    unsigned mode_index;
    unsigned i;

    put64(XC_HEADER_BASE + 8 * XC_HDR_MAGIC, XC_MAGIC);
    put64(XC_HEADER_BASE + 8 * XC_HDR_MODES, 2);
    for (mode_index = 0; mode_index < 2; mode_index++) {
        word = XC_HEADER_BASE + 8 * (XC_HDR_MODE0 + mode_index * XC_HDR_MODE_WORDS);
        put64(word + 8 * XC_MODE_SATP, modes[mode_index].satp_mode);
        put64(word + 8 * XC_MODE_ROOT, modes[mode_index].root);
        put64(word + 8 * XC_MODE_COUNT, check_count[mode_index]);
        put64(word + 8 * XC_MODE_LIST, list);
        for (i = 0; i < check_count[mode_index]; i++) {
            put64(list, checks[mode_index][i].va);
            put64(list + 8, checks[mode_index][i].pa);
            put64(list + 16, checks[mode_index][i].kind);
            list += 8 * XC_ENTRY_WORDS;
        }
    }
    if (list > XC_HEADER_BASE + XC_HEADER_SIZE)
        die("check lists overflow the header area");
}

static void le16(uint8_t *p, uint16_t v)
{
    p[0] = (uint8_t)v;
    p[1] = (uint8_t)(v >> 8);
}

static void le32(uint8_t *p, uint32_t v)
{
    le16(p, (uint16_t)v);
    le16(p + 2, (uint16_t)(v >> 16));
}

static void le64(uint8_t *p, uint64_t v)
{
    le32(p, (uint32_t)v);
    le32(p + 4, (uint32_t)(v >> 32));
}

/* ELF file with one loadable segment per run of written frames */
static void write_elf(const char *path)
{
    FILE *f = fopen(path, "wb");
    uint8_t header[64];
    uint8_t phdr[56];
    static uint64_t first[FRAMES / 2];
    static uint64_t length[FRAMES / 2];
    unsigned segments = 0;
    uint64_t frame;
    uint64_t offset;
    unsigned s;
    unsigned w;
    uint8_t word[8];

    if (!f)
        die("cannot write the ELF image");
    for (frame = 0; frame < FRAMES; frame++) {
        if (!frame_data[frame])
            continue;
        if (segments && first[segments - 1] + length[segments - 1] == frame) {
            length[segments - 1]++;
        } else {
            first[segments] = frame;
            length[segments] = 1;
            segments++;
        }
    }

    /* File header */
    memset(header, 0, sizeof(header));
    memcpy(header, "\177ELF", 4);
    header[4] = 2;
    header[5] = 1;
    header[6] = 1;
    le16(header + 16, 2);
    le16(header + 18, 243);
    le32(header + 20, 1);
    le64(header + 32, 64);
    le16(header + 52, 64);
    le16(header + 54, 56);
    le16(header + 56, (uint16_t)segments);
    fwrite(header, 1, sizeof(header), f);

    /* Program headers */
    offset = 64 + 56ull * segments;
    offset = (offset + PAGE - 1) & ~(PAGE - 1);
    for (s = 0; s < segments; s++) {
        uint64_t pa = XC_RAM_BASE + first[s] * PAGE;

        memset(phdr, 0, sizeof(phdr));
        le32(phdr, 1);
        le32(phdr + 4, 6);
        le64(phdr + 8, offset);
        le64(phdr + 16, pa);
        le64(phdr + 24, pa);
        le64(phdr + 32, length[s] * PAGE);
        le64(phdr + 40, length[s] * PAGE);
        le64(phdr + 48, PAGE);
        fwrite(phdr, 1, sizeof(phdr), f);
        offset += length[s] * PAGE;
    }

    /* Segment contents */
    offset = 64 + 56ull * segments;
    for (; offset % PAGE; offset++)
        fputc(0, f);
    for (s = 0; s < segments; s++)
        for (frame = first[s]; frame < first[s] + length[s]; frame++)
            for (w = 0; w < PAGE / 8; w++) {
                le64(word, frame_data[frame][w]);
                fwrite(word, 1, 8, f);
            }
    if (fclose(f))
        die("cannot write the ELF image");
}

/* Text image for the testbench */
static void write_text(const char *path)
{
    FILE *f = fopen(path, "w");
    unsigned mode_index;
    uint64_t frame;
    unsigned w;
    unsigned i;

    if (!f)
        die("cannot write the text image");
    for (mode_index = 0; mode_index < 2; mode_index++)
        fprintf(f, "root %s %011llx\n", modes[mode_index].name, (unsigned long long)modes[mode_index].root);
    for (frame = 0; frame < FRAMES; frame++) {
        if (!frame_data[frame])
            continue;
        for (w = 0; w < PAGE / 8; w++)
            if (frame_data[frame][w])
                fprintf(f, "word %016llx %016llx\n", (unsigned long long)(XC_RAM_BASE + frame * PAGE + 8 * w),
                        (unsigned long long)frame_data[frame][w]);
    }
    for (mode_index = 0; mode_index < 2; mode_index++)
        for (i = 0; i < check_count[mode_index]; i++) {
            const check_t *c = &checks[mode_index][i];

            fprintf(f, "%s %s %016llx %016llx %u\n", xc_kind_faults(c->kind) ? "fault" : "check",
                    modes[mode_index].name, (unsigned long long)c->va,
                    xc_kind_faults(c->kind) ? 0ull : (unsigned long long)c->pa, xc_kind_writes(c->kind) ? 1u : 0u);
        }
    fprintf(f, "end\n");
    if (fclose(f))
        die("cannot write the text image");
}

int main(int argc, char **argv)
{
    char path[4096];
    unsigned long long seed = 1;
    unsigned disagreements;
    uint64_t frame;
    unsigned mode_index;

    if (argc < 2 || argc > 3) {
        fprintf(stderr, "usage: gen_tables OUTDIR [SEED]\n");
        return 2;
    }
    if (argc == 3)
        seed = strtoull(argv[2], NULL, 0);
    rng_state = (seed + 1) * 0x9E3779B97F4A7C15ull;
    if (!rng_state)
        rng_state = 1;
    alb_model_reset();

    /* Keep the program, the mode word, the header and the table window free of markers */
    for (frame = 0; frame < frame_of(XC_DATA_BASE); frame++)
        frame_use[frame] = FRAME_RESERVED;

    for (mode_index = 0; mode_index < 2; mode_index++) {
        build_mode(mode_index);
        add_faults(mode_index);
    }
    disagreements = model_checks();
    write_header();

    snprintf(path, sizeof(path), "%s/image.elf", argv[1]);
    write_elf(path);
    snprintf(path, sizeof(path), "%s/image.txt", argv[1]);
    write_text(path);

    for (mode_index = 0; mode_index < 2; mode_index++) {
        const mode_info_t *m = &modes[mode_index];
        unsigned kinds[4] = {0, 0, 0, 0};
        unsigned i;

        for (i = 0; i < check_count[mode_index]; i++)
            kinds[checks[mode_index][i].kind]++;
        printf("gen_tables: %s root %011llx, %u tables, leaves 4K %u 64K %u 2M %u 1G %u\n", m->name,
               (unsigned long long)m->root, m->tables, m->leaves[ALB_SIZE_4K], m->leaves[ALB_SIZE_64K],
               m->leaves[ALB_SIZE_2M], m->leaves[ALB_SIZE_1G]);
        printf("gen_tables: %s %u VAs, %u reads, %u writes, %u reads and %u writes that must fault\n", m->name,
               check_count[mode_index], kinds[XC_READ], kinds[XC_WRITE], kinds[XC_READ_FAULT], kinds[XC_WRITE_FAULT]);
    }
    if (disagreements) {
        printf("gen_tables: the model disagrees with the built tables on %u VAs\n", disagreements);
        return 1;
    }
    return 0;
}
