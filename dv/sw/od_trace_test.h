/*
 * od_trace_test.h: the trace encoder's register map for the test programs, written from
 * doc/trace.rst (Registers): core-local offsets 0x3300 + x, the RAM window at 0x8000, the
 * TRCTRL and TRSTAT fields; and two macros:
 *   trc_stop                 clear TRCTRL.EN (other bits kept) and wait until TRSTAT.BUSY = 0
 *                            (uses t0, t1)
 *   trc_read_ram             load TRSTAT, TRWPTR, then every word of the stream from the RAM
 *                            window (the bytes below TRWPTR, or the whole RAM when TRSTAT.WRAP
 *                            is set); the test bench takes the stream from these loads
 *                            (+trc_readback=sw). Uses t0 .. t3.
 */
#ifndef OD_TRACE_TEST_H
#define OD_TRACE_TEST_H

#define TRC_PERIPH     0x00040000
#define TRC_REGS       (TRC_PERIPH + 0x3300)
#define TRC_WIN        (TRC_PERIPH + 0x8000)
#define TRCTRL         0x00
#define TRSTAT         0x04
#define TRLOST         0x08
#define TRSYNC         0x0C
#define TRTSPRE        0x10
#define TRTS           0x14
#define TRSTART        0x18
#define TRSTOP         0x1C
#define TRWPTR         0x20
#define TRRAMSZ        0x24
#define TRRADDR        0x28
#define TRRDATA        0x2C

#define TRC_EN         0x0001
#define TRC_SINK_PORT  0x0002
#define TRC_STOPFULL   0x0004
#define TRC_STALL      0x0008
#define TRC_TSEN       0x0010
#define TRC_FLUSH      0x0020
#define TRC_FILT_RANGE 0x0100
#define TRC_FILT_TRIG  0x0200
#define TRC_PRIVM      0x1000
#define TRC_PRIVU      0x2000

#define TRST_BUSY      0x01
#define TRST_OVF       0x02
#define TRST_FULL      0x04
#define TRST_WRAP      0x08

#ifdef __ASSEMBLER__

.macro trc_stop
  li t0, TRC_REGS
  lw t1, TRCTRL(t0)
  andi t1, t1, -2
  sw t1, TRCTRL(t0)
1:
  lw t1, TRSTAT(t0)
  andi t1, t1, TRST_BUSY
  bnez t1, 1b
.endm

.macro trc_read_ram
  li t0, TRC_REGS
  lw t1, TRSTAT(t0)
  lw t2, TRWPTR(t0)
  andi t1, t1, TRST_WRAP
  beqz t1, 1f
  lw t2, TRRAMSZ(t0)
1:
  li t0, TRC_WIN
  add t2, t2, t0
2:
  bgeu t0, t2, 3f
  lw t3, 0(t0)
  addi t0, t0, 4
  j 2b
3:
.endm

#endif
#endif
