/* Cross-check memory layout */

#ifndef XCHECK_LAYOUT_H
#define XCHECK_LAYOUT_H

/* RAM of the virt machine, run with 2 GiB */
#define XC_RAM_BASE 0x80000000ull
#define XC_RAM_SIZE 0x80000000ull

/* Program, mode word, header with the check lists, table pages */
#define XC_PROGRAM_BASE 0x80000000ull
#define XC_PROGRAM_SIZE 0x00100000ull
#define XC_MODE_WORD 0x80100000ull
#define XC_HEADER_BASE 0x80200000ull
#define XC_HEADER_SIZE 0x00200000ull
#define XC_TABLE_BASE 0x80400000ull
#define XC_TABLE_SIZE 0x00400000ull
#define XC_DATA_BASE 0x80800000ull

/* Header words */
#define XC_MAGIC 0x314b484358424c41ull
#define XC_HDR_MAGIC 0
#define XC_HDR_MODES 1
#define XC_HDR_MODE0 2
#define XC_HDR_MODE_WORDS 4
#define XC_MODE_SATP 0
#define XC_MODE_ROOT 1
#define XC_MODE_COUNT 2
#define XC_MODE_LIST 3

/* Check list entry: VA, the expected PA or XC_FAULT for a page fault, and the kind */
#define XC_ENTRY_WORDS 3
#define XC_FAULT 0xFFFFFFFFFFFFFFFFull

/* Kinds of check */
#define XC_READ 0u
#define XC_READ_FAULT 1u
#define XC_WRITE 2u
#define XC_WRITE_FAULT 3u
#define xc_kind_writes(kind) (((kind) & 2u) != 0)
#define xc_kind_faults(kind) (((kind) & 1u) != 0)

#endif
