/* Cross-check program */

#include <stdint.h>
#include <stdio.h>

#include "xcheck_layout.h"

#define UART_BASE 0x10000000ul
#define UART_THR 0
#define UART_LSR 5
#define UART_LSR_THRE 0x20
#define TEST_DEVICE 0x100000ul
#define TEST_PASS 0x5555u
#define TEST_FAIL 0x3333u
#define CAUSE_LOAD_PAGE_FAULT 13u
#define CAUSE_STORE_PAGE_FAULT 15u

struct probe_result {
    uint64_t data;
    uint64_t cause;
};

struct probe_result probe_load(uint64_t va);
struct probe_result probe_store(uint64_t va, uint64_t data);

static int uart_putc(char c, FILE *file)
{
    volatile uint8_t *uart = (volatile uint8_t *)UART_BASE;

    (void)file;
    while (!(uart[UART_LSR] & UART_LSR_THRE))
        ;
    uart[UART_THR] = (uint8_t)c;
    return (unsigned char)c;
}

static FILE uart_file = FDEV_SETUP_STREAM(uart_putc, NULL, NULL, _FDEV_SETUP_WRITE);
FILE *const stdout = &uart_file;
FILE *const stderr = &uart_file;

static uint64_t word_at(uint64_t pa)
{
    return *(volatile uint64_t *)pa;
}

/* Stop the machine with an exit status */
void xcheck_exit(int status)
{
    volatile uint32_t *test = (volatile uint32_t *)TEST_DEVICE;

    *test = status == 0 ? TEST_PASS : ((uint32_t)status << 16) | TEST_FAIL;
    for (;;)
        __asm__ volatile("wfi");
}

void xcheck_fatal(uint64_t cause, uint64_t epc, uint64_t tval)
{
    printf("xcheck: unexpected trap, mcause %llu mepc %016llx mtval %016llx\n", (unsigned long long)cause,
           (unsigned long long)epc, (unsigned long long)tval);
    printf("xcheck: FAIL\n");
    xcheck_exit(3);
}

int main(void)
{
    uint64_t satp_mode = word_at(XC_MODE_WORD) & 0xFF;
    uint64_t header = XC_HEADER_BASE;
    uint64_t mode_words = 0;
    uint64_t list;
    uint64_t count;
    uint64_t root;
    uint64_t i;
    unsigned checked[4] = {0, 0, 0, 0};
    unsigned mismatches = 0;
    const char *name;

    /* Find the mode in the header */
    if (word_at(header + 8 * XC_HDR_MAGIC) != XC_MAGIC) {
        printf("xcheck: no table image at %016llx\n", (unsigned long long)header);
        printf("xcheck: FAIL\n");
        return 2;
    }
    for (i = 0; i < word_at(header + 8 * XC_HDR_MODES); i++) {
        uint64_t words = header + 8 * (XC_HDR_MODE0 + i * XC_HDR_MODE_WORDS);

        if (word_at(words + 8 * XC_MODE_SATP) == satp_mode)
            mode_words = words;
    }
    if (!mode_words) {
        printf("xcheck: satp mode %llu not in the image\n", (unsigned long long)satp_mode);
        printf("xcheck: FAIL\n");
        return 2;
    }
    name = satp_mode == 8 ? "sv39" : satp_mode == 9 ? "sv48" : "other";
    root = word_at(mode_words + 8 * XC_MODE_ROOT);
    count = word_at(mode_words + 8 * XC_MODE_COUNT);
    list = word_at(mode_words + 8 * XC_MODE_LIST);
    printf("xcheck: %s, root table %016llx, %llu VAs\n", name, (unsigned long long)(root << 12),
           (unsigned long long)count);

    /* Point satp at the root */
    __asm__ volatile("csrw satp, %0\n\tsfence.vma" : : "r"((satp_mode << 60) | root) : "memory");

    /* Read or write every VA through the tables */
    for (i = 0; i < count; i++) {
        uint64_t va = word_at(list + 8 * XC_ENTRY_WORDS * i);
        uint64_t pa = word_at(list + 8 * XC_ENTRY_WORDS * i + 8);
        uint64_t kind = word_at(list + 8 * XC_ENTRY_WORDS * i + 16);
        uint64_t expected = xc_kind_writes(kind) ? ~va : va;
        uint64_t fault_cause = xc_kind_writes(kind) ? CAUSE_STORE_PAGE_FAULT : CAUSE_LOAD_PAGE_FAULT;
        const char *access = xc_kind_writes(kind) ? "write" : "read";
        struct probe_result r;

        checked[kind & 3]++;
        if (xc_kind_faults(kind)) {
            r = xc_kind_writes(kind) ? probe_store(va, va) : probe_load(va);
            if (r.cause != fault_cause + 1) {
                mismatches++;
                if (r.cause)
                    printf("xcheck: MISMATCH %s %s va %016llx: expected a page fault, got mcause %llu\n", name,
                           access, (unsigned long long)va, (unsigned long long)(r.cause - 1));
                else
                    printf("xcheck: MISMATCH %s %s va %016llx: expected a page fault, the access completed\n", name,
                           access, (unsigned long long)va);
            }
            continue;
        }

        /* Read the marker, then for a write store the VA and find it at the PA */
        r = probe_load(va);
        if (r.cause) {
            mismatches++;
            printf("xcheck: MISMATCH %s %s va %016llx pa %016llx: read mcause %llu\n", name, access,
                   (unsigned long long)va, (unsigned long long)pa, (unsigned long long)(r.cause - 1));
            continue;
        }
        if (r.data != expected) {
            mismatches++;
            printf("xcheck: MISMATCH %s %s va %016llx pa %016llx: read %016llx\n", name, access,
                   (unsigned long long)va, (unsigned long long)pa, (unsigned long long)r.data);
            continue;
        }
        if (!xc_kind_writes(kind))
            continue;
        r = probe_store(va, va);
        if (r.cause) {
            mismatches++;
            printf("xcheck: MISMATCH %s write va %016llx pa %016llx: write mcause %llu\n", name,
                   (unsigned long long)va, (unsigned long long)pa, (unsigned long long)(r.cause - 1));
        } else if (word_at(pa) != va) {
            mismatches++;
            printf("xcheck: MISMATCH %s write va %016llx pa %016llx: the PA holds %016llx after the write\n", name,
                   (unsigned long long)va, (unsigned long long)pa, (unsigned long long)word_at(pa));
        }
    }

    __asm__ volatile("csrw satp, zero\n\tsfence.vma" : : : "memory");
    printf("xcheck: %s %s, %u VAs checked (%u reads, %u writes, %u reads and %u writes faulting), %u mismatches\n",
           name, mismatches ? "FAIL" : "PASS", checked[0] + checked[1] + checked[2] + checked[3], checked[XC_READ],
           checked[XC_WRITE], checked[XC_READ_FAULT], checked[XC_WRITE_FAULT], mismatches);
    return mismatches ? 1 : 0;
}
