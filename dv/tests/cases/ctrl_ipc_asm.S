/* ctrl_ipc_asm: the table-driven control code of ctrl_ipc.c written by hand (doc/testplan.rst,
   "Control-code IPC"). The same command sequencer (64 descriptors of 4 bytes in DTCM, opcodes
   MOV ADD SUB XOR SHL SHR ACC SKIPZ, an END descriptor) and the same frame decoder (next-state
   and action tables in DTCM, input class from a 256-byte class table). Dispatch is threaded: every
   sequencer handler ends in its own copy of the decode and jump-table JALR, so each copy has its
   own BTB entry (the C build shares one JALR); the decoder jumps through its action table from one
   site. One warm-up pass trains the BTB and the bimodal table, then REPS passes are measured
   (minstret and mcycle read before and after). Results, in hundredths of an instruction per cycle:
   #0 sequencer and decoder together (the requirement's figure), #1 sequencer alone, #2 decoder
   alone; then, for region #0, #3 retired instructions, #4 cycles, #5 mispredicts (mhpmcounter6),
   #6 dual-issue groups (mhpmcounter5), #7 interlock cycles (mhpmcounter9), #8 bank conflicts
   (mhpmcounter7), without limits. Every pass must give the checksums of the warm-up pass
   (failure codes 1 to 3). */
#include "od_test.h"

#define REPS 4
#define STREAM_LEN 192

/* index of a descriptor field */
#define D_OP  0
#define D_DST 1
#define D_SRC 2
#define D_IMM 3

/* seq_next: decode the descriptor at a1 and jump to its handler. a2 = register file, a3 = jump
   table; t1 = &r[dst], t2 = r[dst], t3 = r[src], t4 = imm */
.macro seq_next
  lbu t0, D_OP(a1)
  lbu t1, D_DST(a1)
  lbu t5, D_SRC(a1)
  lbu t4, D_IMM(a1)
  slli t0, t0, 2
  andi t1, t1, 7
  add t0, t0, a3
  andi t5, t5, 7
  lw t0, 0(t0)
  slli t1, t1, 2
  slli t5, t5, 2
  add t1, t1, a2
  add t5, t5, a2
  lw t2, 0(t1)
  lw t3, 0(t5)
  addi a1, a1, 4
  jr t0
.endm

/* meas_begin / meas_end: minstret and mcycle in s8 / s9, read again into t4 / t5; the figure to
   result */
.macro meas_begin
  csrr s8, minstret
  csrr s9, mcycle
.endm
.macro meas_end
  csrr t1, mcycle
  csrr t0, minstret
  mv t5, t1
  mv t4, t0
  sub t1, t1, s9
  sub t0, t0, s8
  li t2, 100
  mul t0, t0, t2
  divu t0, t0, t1
  OD_RESULT t0
.endm

  .text
  .globl main
main:
  mv s11, ra
  /* class table: 0 flag (0x7e), 1 escape (0x7d), 2 below 0x40, 3 other */
  la t0, cls_tab
  li t1, 0
  li t2, 256
1:
  li t3, 3
  sltiu t4, t1, 0x40
  sub t3, t3, t4
  addi t4, t1, -0x7d
  bnez t4, 2f
  li t3, 1
2:
  addi t4, t1, -0x7e
  bnez t4, 3f
  li t3, 0
3:
  add t4, t0, t1
  sb t3, 0(t4)
  addi t1, t1, 1
  bne t1, t2, 1b
  /* input stream: the LCG of ctrl_ipc.c */
  la t0, stream
  addi t6, t0, STREAM_LEN
  li t1, 12345
  li t2, 1103515245
4:
  mul t1, t1, t2
  li t3, 12345
  add t1, t1, t3
  srli t3, t1, 16
  andi t4, t3, 15
  li t5, 0x7e
  sltiu a0, t4, 2
  bnez a0, 5f
  li t5, 0x7d
  li a0, 2
  beq t4, a0, 5f
  srli t5, t3, 4
  andi t5, t5, 0xff
5:
  sb t5, 0(t0)
  addi t0, t0, 1
  bne t0, t6, 4b

  /* warm-up pass: reference checksums s2 (sequencer) and s3 (decoder) */
  call seq_run
  mv s2, a0
  call fsm_run
  mv s3, a0

  /* #0: both; the event counters read outside the minstret/mcycle bracket */
  li s1, 0
  csrr s5, mhpmcounter5
  csrr s6, mhpmcounter6
  csrr s7, mhpmcounter7
  csrr s10, mhpmcounter9
  meas_begin
  li s4, REPS
6:
  call seq_run
  xor a0, a0, s2
  or s1, s1, a0
  call fsm_run
  xor a0, a0, s3
  or s1, s1, a0
  addi s4, s4, -1
  bnez s4, 6b
  meas_end
  csrr t0, mhpmcounter5
  sub s5, t0, s5
  csrr t0, mhpmcounter6
  sub s6, t0, s6
  csrr t0, mhpmcounter7
  sub s7, t0, s7
  csrr t0, mhpmcounter9
  sub s10, t0, s10
  /* instructions and cycles of region #0 (t4, t5 from meas_end) */
  la t6, r0_cnt
  sub t0, t4, s8
  sw t0, 0(t6)
  sub t0, t5, s9
  sw t0, 4(t6)
  li a0, 1
  bnez s1, 9f

  /* #1: sequencer alone */
  meas_begin
  li s4, REPS
7:
  call seq_run
  xor a0, a0, s2
  or s1, s1, a0
  addi s4, s4, -1
  bnez s4, 7b
  meas_end
  li a0, 2
  bnez s1, 9f

  /* #2: decoder alone */
  meas_begin
  li s4, REPS
8:
  call fsm_run
  xor a0, a0, s3
  or s1, s1, a0
  addi s4, s4, -1
  bnez s4, 8b
  meas_end
  li a0, 3
  bnez s1, 9f
  /* #3..#8 (no limits) */
  la t0, r0_cnt
  lw t1, 0(t0)
  OD_RESULT t1
  lw t1, 4(t0)
  OD_RESULT t1
  OD_RESULT s6
  OD_RESULT s5
  OD_RESULT s10
  OD_RESULT s7
  li a0, 0
9:
  mv ra, s11
  ret

/* seq_run: a0 = checksum of one pass (the accumulator rotated left and summed, xor r[0]) */
  .balign 8
seq_run:
  la a2, regs
  sw zero, 0(a2)
  sw zero, 4(a2)
  sw zero, 8(a2)
  sw zero, 12(a2)
  sw zero, 16(a2)
  sw zero, 20(a2)
  sw zero, 24(a2)
  sw zero, 28(a2)
  la a1, seq_prog
  la a3, seq_jt
  li a0, 0
  seq_next

  .balign 8
op_mov:
  sw t4, 0(t1)
  seq_next
  .balign 8
op_add:
  add t2, t2, t3
  sw t2, 0(t1)
  seq_next
  .balign 8
op_sub:
  sub t2, t2, t3
  sw t2, 0(t1)
  seq_next
  .balign 8
op_xor:
  add t3, t3, t4
  xor t2, t2, t3
  sw t2, 0(t1)
  seq_next
  .balign 8
op_shl:
  sll t2, t2, t4
  sw t2, 0(t1)
  seq_next
  .balign 8
op_shr:
  srl t2, t2, t4
  sw t2, 0(t1)
  seq_next
  .balign 8
op_acc:
  srli t0, a0, 31
  slli a0, a0, 1
  or a0, a0, t0
  add a0, a0, t3
  seq_next
  .balign 8
op_skipz:
  bnez t3, 1f
  slli t4, t4, 2
  add a1, a1, t4
1:
  seq_next
  .balign 8
op_end:
  lw t0, 0(a2)
  xor a0, a0, t0
  ret

/* fsm_run: a0 = check + frames of one pass over the stream. a1 = input, a2 = end, a3 = state x 4,
   a4 = frame address, a5 = frame sum, a6 = frames, a7 = check, t5 = action table (its next-state
   bytes 64 bytes above), t6 = class table */
  .balign 8
fsm_run:
  la a1, stream
  addi a2, a1, STREAM_LEN
  li a3, 0
  li a4, 0
  li a5, 0
  li a6, 0
  li a7, 0
  la t5, fsm_act
  la t6, cls_tab
fsm_loop:
  lbu t0, 0(a1)
  addi a1, a1, 1
  add t1, t0, t6
  lbu t1, 0(t1)
  add t2, a3, t1
  add t3, t2, t5
  slli t4, t2, 2
  add t4, t4, t5
  lbu a3, 64(t3)
  lw t4, 0(t4)
  jr t4

  .balign 8
a_none:
  bne a1, a2, fsm_loop
  j fsm_done
  .balign 8
a_open:
  li a4, 0
  li a5, 0
  bne a1, a2, fsm_loop
  j fsm_done
  .balign 8
a_addr:
  mv a4, t0
  bne a1, a2, fsm_loop
  j fsm_done
  .balign 8
a_data:
  add a5, a5, t0
  bne a1, a2, fsm_loop
  j fsm_done
  .balign 8
a_edata:
  xori t0, t0, 0x20
  add a5, a5, t0
  bne a1, a2, fsm_loop
  j fsm_done
  .balign 8
a_close:
  beqz a4, 1f
  addi a6, a6, 1
  slli t0, a7, 5
  sub a7, t0, a7
  slli t1, a4, 16
  xor a7, a7, t1
  xor a7, a7, a5
1:
  li a4, 0
  li a5, 0
  bne a1, a2, fsm_loop
  j fsm_done
  .balign 8
a_abort:
  li a4, 0
  li a5, 0
  xori a7, a7, 0x55
  bne a1, a2, fsm_loop
fsm_done:
  add a0, a7, a6
  ret

  .data
  .balign 8
/* jump table of the sequencer, indexed by opcode */
seq_jt:
  .word op_mov, op_add, op_sub, op_xor, op_shl, op_shr, op_acc, op_skipz, op_end
/* descriptors: op, dst, src, imm (the program of ctrl_ipc.c), then END */
seq_prog:
  .byte 0, 0, 0, 5, 0, 1, 0, 7, 1, 2, 1, 0, 3, 3, 2, 9
  .byte 4, 3, 0, 3, 6, 0, 3, 0, 2, 1, 0, 0, 7, 0, 4, 2
  .byte 1, 4, 3, 0, 5, 4, 0, 1, 0, 5, 0, 1, 6, 0, 4, 0
  .byte 3, 6, 5, 17, 1, 7, 6, 0, 7, 0, 7, 1, 2, 7, 2, 0
  .byte 4, 5, 0, 4, 6, 0, 5, 0, 1, 0, 5, 0, 5, 0, 0, 2
  .byte 0, 2, 0, 0, 7, 0, 2, 1, 0, 2, 0, 99, 6, 0, 2, 0
  .byte 3, 1, 0, 3, 1, 1, 7, 0, 2, 3, 1, 0, 6, 0, 3, 0
  .byte 5, 3, 0, 5, 4, 6, 0, 1, 1, 6, 3, 0, 6, 0, 6, 0
  .byte 0, 4, 0, 200, 2, 4, 5, 0, 7, 0, 4, 3, 3, 4, 4, 1
  .byte 1, 5, 4, 0, 6, 0, 5, 0, 4, 7, 0, 2, 1, 7, 1, 0
  .byte 5, 2, 0, 1, 6, 0, 7, 0, 2, 0, 2, 0, 3, 2, 0, 33
  .byte 0, 6, 0, 0, 7, 0, 6, 1, 1, 6, 6, 0, 6, 0, 2, 0
  .byte 1, 3, 4, 0, 4, 3, 0, 1, 2, 5, 3, 0, 6, 0, 5, 0
  .byte 3, 7, 3, 5, 5, 7, 0, 3, 1, 1, 7, 0, 6, 0, 1, 0
  .byte 0, 0, 0, 11, 1, 0, 6, 0, 2, 2, 0, 0, 6, 0, 2, 0
  .byte 4, 4, 0, 2, 3, 4, 1, 0, 1, 4, 0, 0, 6, 0, 4, 0
  .byte 8, 0, 0, 0
/* decoder: action handler per [state][class] (words), next state x 4 per [state][class] (bytes,
   64 bytes above); states IDLE ADDR BODY ESC, classes flag escape low high */
  .balign 8
fsm_act:
  .word a_open,  a_none, a_none,  a_none
  .word a_open,  a_none, a_addr,  a_addr
  .word a_close, a_none, a_data,  a_data
  .word a_abort, a_abort, a_edata, a_edata
fsm_next:
  .byte 4, 0, 0, 0
  .byte 4, 12, 8, 8
  .byte 4, 12, 8, 8
  .byte 0, 0, 8, 8
regs:
  .space 32
r0_cnt:
  .space 8
  .balign 8
stream:
  .space STREAM_LEN
cls_tab:
  .space 256
