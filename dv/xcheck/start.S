/* Cross-check start code and trap handler */

#define MSTATUS_MPP 0x1800
#define MSTATUS_MPP_S 0x0800
#define MSTATUS_MPRV 0x20000

    .section .text.start, "ax"
    .globl _start
_start:
    /* Set the global and stack pointers */
    .option push
    .option norelax
    la gp, __global_pointer$
    .option pop
    la sp, __stack_top

    /* Clear the BSS */
    la t0, __bss_start
    la t1, __bss_end
1:
    bgeu t0, t1, 2f
    sd zero, 0(t0)
    addi t0, t0, 8
    j 1b
2:

    /* Take every trap in M-mode */
    la t0, trap_entry
    csrw mtvec, t0
    csrw medeleg, zero
    csrw mideleg, zero
    csrw mie, zero

    /* Open PMP to S-mode over the whole address space */
    li t0, -1
    csrw pmpaddr0, t0
    li t0, 0x1f
    csrw pmpcfg0, t0

    call main
    call xcheck_exit
3:
    wfi
    j 3b

/* Load one doubleword through S-mode translation: a0 = VA, returns a0 = data, a1 = mcause + 1 or 0 */
    .text
    .globl probe_load
probe_load:
    li t0, MSTATUS_MPP
    csrc mstatus, t0
    li t0, MSTATUS_MPP_S | MSTATUS_MPRV
    csrs mstatus, t0
    li a1, 0
    .option push
    .option norvc
    .globl probe_insn
probe_insn:
    ld a0, 0(a0)
    .option pop
    li t0, MSTATUS_MPRV
    csrc mstatus, t0
    ret

/* Store one doubleword through S-mode translation: a0 = VA, a1 = data, returns a1 = mcause + 1 or 0 */
    .globl probe_store
probe_store:
    li t0, MSTATUS_MPP
    csrc mstatus, t0
    li t0, MSTATUS_MPP_S | MSTATUS_MPRV
    csrs mstatus, t0
    mv t1, a1
    li a1, 0
    .option push
    .option norvc
    .globl probe_store_insn
probe_store_insn:
    sd t1, 0(a0)
    .option pop
    li t0, MSTATUS_MPRV
    csrc mstatus, t0
    ret

/* A fault of a probe returns to the next instruction with its cause; any other trap stops the run */
    .align 4
trap_entry:
    csrw mscratch, t0
    csrr t0, mepc
    la a1, probe_insn
    beq t0, a1, 1f
    la a1, probe_store_insn
    bne t0, a1, fatal_trap
1:
    addi t0, t0, 4
    csrw mepc, t0
    li t0, MSTATUS_MPP
    csrs mstatus, t0
    csrr a1, mcause
    addi a1, a1, 1
    csrr a0, mtval
    csrr t0, mscratch
    mret

fatal_trap:
    li t0, MSTATUS_MPRV
    csrc mstatus, t0
    la sp, __stack_top
    csrr a0, mcause
    csrr a1, mepc
    csrr a2, mtval
    call xcheck_fatal
4:
    wfi
    j 4b
