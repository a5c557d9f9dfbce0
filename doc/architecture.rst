Architecture
============

Omaha-DSP is an in-order, dual-issue RV32IMFC core complex with a fixed-point DSP extension,
tightly coupled memories, an interrupt controller, AXI4 master and slave ports and an APB debug
port. Its defining property is determinism: for code and data in the TCMs, the cycle count of
every instruction sequence depends on the program and its data layout only.

Block diagram
-------------

::

                      +---------------------------- od_dsp_top -----------------------------+
   irq_i[N] --sync--> | od_irq_ctrl*                                                        |
                      |      |                                                              |
                      |  +---v-------------------------- od_core ------------------------+  |
                      |  | F1/F2 od_fetch (BTB, BHT, RAS) --> od_align (fetch queue, RVC) |  |
                      |  |   ^ loop buffer, od_hwloop          |  bundle of 2            |  |
                      |  |   | redirect                        v                         |  |
                      |  |   +---------------- D  od_decode / od_issue / od_scoreboard   |  |
                      |  |                     |  slot 0                 | slot 1        |  |
                      |  |                     v                         v               |  |
                      |  |   E1/E2  od_alu, od_branch_unit, od_lsu     od_alu, od_mul,   |  |
                      |  |          (od_agu, od_store_buffer)          od_div, od_mac,   |  |
                      |  |                                             od_fpu*           |  |
                      |  |   W      commit, od_csr / od_trap, retire_o                   |  |
                      |  +-----+-----------------+-------------------+-------------------+  |
                      |        | fetch           | X, Y loads/stores | AXI space          |
                      |  +-----v----+  +---------v----------+  +-----v-----+             |
   AXI4 slave ------> |  | ITCM 2 bk|  | X DTCM 2 bk,Y 2 bk |  | od_biu    | -----------> AXI4 master
   (od_axi_slave)     |  +----------+  +--------------------+  +-----------+             |
                      |   od_tcm_arb per bank: core > drain > AXI slave > debug          |
   APB (dbg_clk) ---> | od_dbg_apb* --cdc--> od_dbg_core*                                |
                      | retire_o --> od_trace (trace RAM, registers) -------------------------> trace_o
                      +---------------------------------------------------------------------+

Units marked ``*`` are built as units with their own testbenches but not yet at the top level
(doc/known_issues.rst).

The instruction trace encoder ``od_trace`` (``rtl/trace``, doc/trace.rst) reads the registered
retire records and writes packets into its trace RAM or out of ``trace_o``.

Pipeline
--------

Six stages, two slots, lockstep.

====  ========================================================================================
F1    next-PC select: trap/return/debug redirect > E1 mispredict redirect > loop back edge >
      prediction > sequential; BTB and bimodal lookup; ITCM request (suppressed on a loop-buffer
      hit)
F2    64-bit line from the ITCM into the four-line fetch queue; a predicted-taken branch found by
      the BTB redirects F1 from here (one bubble)
D     align unit presents the two oldest instructions; decode, steering, register read,
      scoreboard interlocks, forwarding selects
E1    ALUs, branch resolution (mispredict redirect reaches F1 next cycle: three bubbles), AGU and
      DTCM read issue, multiplier and MAC first stage, predicate evaluation, CSR read
E2    DTCM read data, load alignment and store-to-load forwarding, multiplier second stage, MAC
      accumulate, precise memory faults
W     commit of both slots in program order, register-file writes, CSR writes, trap entry, retire
====  ========================================================================================

Everything architectural changes when an instruction leaves W; earlier stages are speculative
and are discarded by a flush. Forwarding makes results visible early.

Issue rules
-----------

* Slot 0: loads, stores, dual load, branches, jumps, BRF, AR control, serializing instructions and
  ALU operations. Slot 1: ALU, MUL/DIV, MAC and accumulator operations, FP arithmetic.
* The older instruction of the bundle goes to the slot it needs; the younger goes to the other
  slot if it can. "MAC; dual load" and "dual load; MAC" both pair, as do "ALU; branch" and
  "branch; ALU" (ALU to slot 1).
* The younger instruction waits (and becomes the older of the next bundle) when it reads a result
  or flag of the older one, needs the slot the older one occupies, or when either is serializing.
* Serializing instructions (CSR access, ECALL, EBREAK, MRET, WFI, FENCE, FENCE.I, LBCTL) issue
  alone when no older instruction is in E1, E2 or W, and no younger instruction issues until
  they have left W.
* DIV and REM issue without a partner: they hold E1 for ``DIV_CYCLES``, and a partner would
  only wait there with them.
* LPSETUP and LPSETUPI issue without a partner and do not serialize: they write the fetch-side
  loop registers when they leave E1 (rebuilt on a flush from the committed state) and cost their
  issue slot, or three cycles more for a body end closer than five fetch lines or a count of zero
  (doc/hwloop.rst, *Loop setup*).
* An instruction that already carries an exception from fetch or decode (access fault, illegal
  instruction) is handled as serializing, so it traps only if it would commit.
* The slot records carry an age bit, so W commits, traps and retires in program order.

Latencies
---------

Latency is the number of cycles between the issue of a producer and the earliest issue of a
dependent instruction (1 = back to back). Each class has one latency.

=======================================  =========  =============================================
producer                                 latency    forwarding
=======================================  =========  =============================================
ALU, SIMD ALU, LUI/AUIPC, JAL/JALR link  1          E1 result register to E1
compare, flag logic (static flag)        1          E1 to predicate evaluation in E1
load (RV, AR, dual), ARRD                2          W register to E1 (one interlock cycle)
MUL*                                     2          W register to E1
DIV/REM                                  34         the divide holds E1 for ``DIV_CYCLES`` = 34;
                                                    the next instruction, dependent or not,
                                                    issues 34 cycles after it
address-register pointer update          1          AGU E1/E2/W forwarding
dynamic flags of a GPR                   as value   flags travel with the result
CSR read                                 serial     issue alone, younger wait until W
MAC into the same accumulator            1          E2 to E2 accumulator forwarding
accumulator extract to GPR               2          W register to E1
=======================================  =========  =============================================

Control flow: a mispredicted branch or jump costs exactly three cycles; a correctly predicted
taken branch costs at most one bubble; a correctly predicted not-taken branch costs nothing.

Determinism
-----------

Allowed sources of timing variation, each visible to software: AXI master latency, slots stolen
by the AXI slave (bounded by the starvation counter), and the dynamic branch predictor (the
``odcfg`` static-prediction mode removes it). Loop-buffer hit or miss, store-buffer occupancy left
over from earlier code, and bank conflicts with the store-buffer drain never change the cycle
count: the core has priority over the drain, and a full buffer stalls a store by a fixed rule;
except that a corrected ECC word of fetched ITCM code is scrubbed by the first fetch that misses
the loop buffer, which can delay one drain, slave or debug request of that bank by one cycle
(doc/tcm.rst, Checked accesses, Scrub).

Timing budget
-------------

The target is 2.5 ns at the ASAP7 slow corner, about two 32-bit adds. Each unit's
microarchitecture section states how its hard paths fit: the issue decision into the align read
pointer (front end), forwarding muxes into the ALU adder (E1), the AGU with pre-modify and modulo
wrap into the DTCM address (LSU), and the accumulator feedback (MAC).
