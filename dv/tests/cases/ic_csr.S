/* ic_csr: the registers of the instruction cache (doc/icache.rst, Register and CSR map), read
   and written by the program; the scoreboard compares every access with the reference model.
     * odicctl resets to 0x34 (PCHK, ALLOC = 11); its writable fields are EN, PFEN, PCHK, ALLOC
       and LOCK (0x337); PFBUSY and FILLBUSY are read only;
     * odicinva, odicinvl and odicpf read 0, also right after a write;
     * odicncb ([31:5], [0]) and odicncm ([31:5]) reset to 0 and keep their fields;
     * 0x7CE and 0x7CF are reserved: illegal instruction;
     * mcounteren and mcountinhibit gain HPM10 to HPM13 (0x3FFD after writing all ones);
     * ICINFO = sets | 2 << 16 | 5 << 24; ICINJ keeps TAG, WORD and LINE as written;
     * offsets 0x3214 and 0x32FC of the core-local region: load access fault (mtval the
       address), a store there: store access fault.
   Figures (values the model takes from the design): #0 ICPERRCNT, #1 ICPREC, #2 ICPRECADDR
   after reset, all 0; #3 odicctl PFBUSY and FILLBUSY with the cache disabled: 0. */
#include "ic_common.inc"

  .text
  .globl main
main:
  OD_TRAP_INIT od_skip_handler
  la s9, od_trap_rec
  csrr t0, IC_CSR_CTL
  li t1, 0x337
  and t2, t0, t1
  check_eq t2, IC_CTL_RESET, 2
  li t1, IC_CTL_PFBUSY | IC_CTL_FILLBUSY
  and s8, t0, t1
  li t0, -1
  csrw IC_CSR_CTL, t0
  csrr t0, IC_CSR_CTL
  li t1, 0x337
  and t0, t0, t1
  check_eq t0, 0x337, 3
  li t0, IC_CTL_RESET
  csrw IC_CSR_CTL, t0
  /* write-only maintenance CSRs read 0 (the cache is disabled: nothing to do) */
  li t0, 0x80100000
  csrrw t1, IC_CSR_INVA, t0
  check_eq t1, 0, 4
  csrr t1, IC_CSR_INVA
  check_eq t1, 0, 5
  csrrw t1, IC_CSR_INVL, t0
  check_eq t1, 0, 6
  csrr t1, IC_CSR_INVL
  check_eq t1, 0, 7
  csrrw t1, IC_CSR_PF, t0
  check_eq t1, 0, 8
  csrr t1, IC_CSR_PF
  check_eq t1, 0, 9
  /* window registers */
  csrr t1, IC_CSR_NCB
  check_eq t1, 0, 10
  csrr t1, IC_CSR_NCM
  check_eq t1, 0, 11
  li t0, -1
  csrw IC_CSR_NCB, t0
  csrr t1, IC_CSR_NCB
  check_eq t1, 0xFFFFFFE1, 12
  csrw IC_CSR_NCM, t0
  csrr t1, IC_CSR_NCM
  check_eq t1, 0xFFFFFFE0, 13
  csrw IC_CSR_NCB, zero
  csrw IC_CSR_NCM, zero
  /* reserved numbers */
  csrr t1, 0x7CE
  lw t2, 0(s9)
  check_eq t2, 1, 14
  lw t2, 4(s9)
  check_eq t2, 2, 15
  csrr t1, 0x7CF
  lw t2, 0(s9)
  check_eq t2, 2, 16
  /* counters */
  li t0, -1
  csrw mcounteren, t0
  csrr t1, mcounteren
  check_eq t1, 0x3FFD, 17
  csrw mcountinhibit, t0
  csrr t1, mcountinhibit
  check_eq t1, 0x3FFD, 18
  csrw mcountinhibit, zero
  csrw mcounteren, zero
  /* core-local registers */
  li s7, PERIPH + 0x3200
  lw t1, 0(s7)
  check_eq t1, IC_INFO, 19
  li t0, 0x1A                   /* TAG 1, WORD 0, LINE 3, ARM 0 */
  sw t0, 0x10(s7)
  lw t1, 0x10(s7)
  check_eq t1, 0x1A, 20
  sw zero, 0x10(s7)
  lw t1, 0x10(s7)
  check_eq t1, 0, 21
  lw t1, 0x14(s7)
  lw t2, 0(s9)
  check_eq t2, 3, 22
  lw t2, 4(s9)
  check_eq t2, 5, 23
  lw t2, 8(s9)
  check_eq t2, PERIPH + 0x3214, 24
  sw zero, 0xFC(s7)
  lw t2, 0(s9)
  check_eq t2, 4, 25
  lw t2, 4(s9)
  check_eq t2, 7, 26
  lw a2, 4(s7)
  OD_RESULT a2
  lw a2, 8(s7)
  OD_RESULT a2
  lw a2, 12(s7)
  OD_RESULT a2
  OD_RESULT s8
  OD_PASS

  OD_SKIP_HANDLER
