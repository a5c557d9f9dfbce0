/*
 * od_spike_boot.S: machine-mode start-up of a test program under Spike (dv-spike only; the
 * design's image does not contain it).
 *
 * Spike's debug module and boot ROM sit at address 0, so Spike's memory cannot hold the TCMs
 * where the program is linked. The program runs unchanged in supervisor mode under Sv32
 * translation instead: one 4 MiB megapage maps virtual 0x0000_0000 (the TCM map of the
 * program) to physical 0x8000_0000 (Spike's memory base, where od_spike.ld and objcopy place
 * the sections' load addresses). The boot code sets mtvec and satp, sets mstatus.FS to
 * Initial (as the program's OD_FP_INIT does on the core), MPP to supervisor, and enters the
 * program at virtual 0 with every register it touched cleared again.
 *
 * Trap handler: an illegal-instruction trap is the program's machine-mode write of mstatus
 * (OD_FP_INIT, illegal in supervisor mode; FS is already Initial): it resumes after the 4-byte
 * instruction, keeping every register (t0 through mscratch). Any other trap, such as the
 * ECALL after the tohost store, stops in a loop: the host ends the run at the tohost store,
 * and a run that stores no pass to tohost fails the comparison (dv/scripts/spike_cmp.py).
 */
#define OD_SPIKE_PHYS_BASE 0x80000000
#define SATP_MODE_SV32     0x80000000
#define MSTATUS_MPP        0x1800
#define MSTATUS_MPP_S      0x0800
#define MSTATUS_FS_INITIAL 0x2000
#define MCAUSE_ILLEGAL     2
/* Leaf PTE: V, R, W, X, A, D (no U: the program runs in supervisor mode) */
#define PTE_LEAF_RWX       0xcf

  .section .spikeboot, "ax"
  .option push
  .option norvc
  .globl od_spike_boot
od_spike_boot:
  lla t0, od_spike_trap
  csrw mtvec, t0
  lla t0, od_spike_pt
  srli t0, t0, 12
  li t1, SATP_MODE_SV32
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S | MSTATUS_FS_INITIAL
  csrs mstatus, t0
  csrw mepc, zero
  li t0, 0
  li t1, 0
  mret

  .balign 4
od_spike_trap:
  csrw mscratch, t0
  csrr t0, mcause
  addi t0, t0, -MCAUSE_ILLEGAL
  bnez t0, od_spike_stop
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  csrr t0, mscratch
  mret
od_spike_stop:
  j od_spike_stop
  .option pop

  /* Sv32 root page table: entry 0 maps virtual [0, 4 MiB) to OD_SPIKE_PHYS_BASE */
  .section .spikeboot.pt, "a"
  .balign 4096
od_spike_pt:
  .word ((OD_SPIKE_PHYS_BASE >> 12) << 10) | PTE_LEAF_RWX
  .fill 1023, 4, 0
