Debug unit
==========

This page is the specification and microarchitecture of ``rtl/debug``: the APB slave
``od_dbg_apb`` in the debug clock domain, the core-side debug control ``od_dbg_core`` in the
core clock domain (with its submodules ``od_dbg_exec``, ``od_dbg_run`` and ``od_dbg_access``),
and ``od_dbg``, which connects the two through the common crossing cells. It is also the
register page of the APB debug port. The design is our own; it follows no external debug
specification. ``rtl/debug/debug.f`` lists the files; types and the register map constants are
in ``rtl/debug/od_dbg_pkg.sv``.

Summary
-------

* APB4 slave, 16-bit address, 32-bit data, in its own clock domain (100 MHz).
* Halt (precise, at an instruction boundary), resume, single step, halt on reset.
* Register access of a halted core: GPR, FPR, every CSR (which includes the DSP programmer's
  state: address registers, loops, accumulators, flags) and the debug PC.
* Memory access through the debug requester of each TCM arbiter (lowest priority, no starvation
  guarantee) or the BIU for AXI space, while the core runs or is halted; byte, halfword and word,
  with auto-increment.
* ``Cfg.num_breakpoints`` instruction breakpoints (4 in npu-control, 2 in sensor-hub) and
  ``Cfg.num_watchpoints`` data watchpoints (2 and 1) with address, mask and load/store enables.
* Loop-buffer inspection through the side-effect-free debug read port of the loop buffer.
* An access that needs a halted core while it runs, an undefined address and every other refused
  access end with PSLVERR; the ``ERR`` register tells why.

Structure and clock domains
---------------------------

::

   debug clock (dbg_clk_i)         |  core clock (clk_i)
                                   |
   APB --> od_dbg_apb -- request --|-> cdc --> od_dbg_exec --- op ---> od_dbg_access
           register map            |           (debug reset)  u_op_hs  (core reset, synchronized
           local registers         |           CTRL, BP, WP   <- done   debug reset): GPR, FPR,
               ^  <---- response --|-- cdc <--      |          u_op_hs  CSR, DPC, TCM, BIU, LB
               |  <---- status ----|-- od_sync <- status
                                   |                v
                                   |           od_dbg_run (core reset, synchronized debug reset):
                                   |           halt request, step, breakpoints, watchpoints,
                                   |           cause <-> od_core

The only signals that cross between the clock domains are the two words of the handshake
crossings (request, response) and the status bits through ``od_sync``. ``od_dbg`` holds only
these instances; it has no logic of its own.

* ``od_dbg_apb`` decodes every APB access. ``ID``, ``STATUS``, ``ERR``, ``MEM_ADDR`` and
  ``MEM_CTRL`` live in the debug domain and answer there. Every other register touches
  core-domain state: the access becomes one ``od_dbg_req_t`` (space, direction, size, address,
  write data) through the request crossing; the transfer waits with PREADY low until the
  ``od_dbg_rsp_t`` (error code, read data) returns through the response crossing. One transfer
  is handled at a time, so one word is in flight per direction.
* ``od_dbg_exec`` takes the request word, answers the debug registers that it holds itself
  (``CTRL``, breakpoint and watchpoint registers, the reset flag) and turns every other request
  into an operation of ``od_dbg_access``. It takes the request word from its crossing in the
  cycle in which it puts the response word into the other one.
* ``od_dbg_access`` executes one operation at a time on the core's ports.
* ``od_dbg_run`` holds the halt request, the step state, the breakpoint and watchpoint compares
  and the halt cause.

Resets
------

Three resets, each asserted asynchronously and released through ``od_rst_sync`` (supplied by
``od_dsp_top``):

=====================  ===============  =====================================================
reset                  source, clock    resets
=====================  ===============  =====================================================
``dbg_rst_ni``         debug pin,       ``od_dbg_apb``, the debug-side ends of both crossings,
                       ``dbg_clk_i``    the status synchronizer
``dbg_core_rst_ni``    debug pin,       the core-side ends of both crossings, ``od_dbg_exec``
                       ``clk_i``        (the reset flag), the requester side of the operation
                                        handshake, the reset-domain synchronizer; the
                                        configuration, ``od_dbg_run`` and ``od_dbg_access``
                                        through ``u_sync_dbg_live`` (below)
``rst_ni``             core pin,        the core, ``od_dbg_run``, ``od_dbg_access``
                       ``clk_i``
=====================  ===============  =====================================================

The configuration (``CTRL``, breakpoints, watchpoints), the run control (``od_dbg_run``) and
the access port (``od_dbg_access``) drive signals that the running core samples:
``ebreak_halt_o``, ``halt_req_o``, ``irq_mask_o``, ``issue_block_o``, ``wp_hit_o``, and every
request of the access port (the three TCM debug requests, the BIU debug request, the GPR, FPR,
CSR and DPC ports, the loop-buffer read, ``lb_inval_o`` and the run commands). A debug reset
alone must not change them between clock edges, or flops of the core could take different views
of one signal (an EBREAK in W under ``EBREAK_HALT``, for example, feeds the trap request, the
refetch and the W leave; a TCM request feeds the arbiter's grant and wait counter and the bank's
merge register). They therefore see the debug reset only through the synchronizer
``u_sync_dbg_live`` (``od_sync``, two flops in ``clk_i``, of a flag that ``dbg_core_rst_ni``
clears) and act on it at clock edges: the configuration returns to its reset values two to
three core cycles after the debug reset asserts and the run control one cycle later, and the
access port stops accepting operations in the same cycle as the configuration. In that order an
EBREAK that the core takes as a
halt in the last cycle of ``EBREAK_HALT`` still raises the halt request, which the run control
then drops, so the core resumes at the EBREAK and traps on it; and the boot flag of
``od_dbg_run`` is set only after ``CTRL.HALT_ON_RESET`` is clear, so a debug reset never raises
the halt request. Both leave that state three and four cycles after the release of the debug
reset, long before the first request after a debug reset can arrive (the debug side is
released later, in the slower clock). They are reset only while both resets are asserted, when
the core is in reset too: ``u_sync_dbg_live``, the run control's copy of it and the
configuration are reset by the combined reset ``u_rst_both`` (``od_rst_both``, doc/common.rst:
asserted on the second core clock edge after both ``rst_ni`` and ``dbg_rst_ni`` are low,
released on the second edge after either is released, changing only at clock edges, so a release
of one reset as the other asserts gives no short pulse); ``od_dbg_run`` is also reset by the core
reset. The synchronized flag also leaves the
unit as ``dbg_live_o`` for the trace window's register block (doc/trace.rst), so one crossing of
the debug reset into the core clock serves both.

The access port does not cut an operation at a debug reset: an operation that it accepted
before the synchronized debug reset reached it runs to its end on the core's ports as it would
otherwise (a TCM or BIU request stays presented until its grant, and a granted one completes
with its read data, merge or response; a register access, a loop-buffer read and a run command
take their usual cycles), so every receiver sees a whole transaction. Its result is dropped: the
done flag is cleared while the synchronized debug reset shows, and an operation still running
after that (a BIU response that waits) ends without setting it. The last accepted run command
reaches ``od_dbg_run`` before the run control is cleared, so it never outlives the clear.
``od_dbg_exec`` presents its operations through the operation handshake ``u_op_hs``
(``od_rdc_handshake``, doc/common.rst, below), and a debug reset changes only the start of the
operation there (the operation word is held in a register that a debug reset cannot load while
it is presented, and the operation tag is reset only with both resets and changes only while no
operation is presented), so the access port never takes an operation half presented or with a
word that was not started.

A configuration write (``CTRL``, a breakpoint or watchpoint register) is decided in the cycle in
which ``od_dbg_exec`` decides the request and performed at the end of the next cycle by a
write-enable flop from the request word itself. The word is the source register of the request
crossing, which holds it until the response has crossed back and which a debug reset does not
change; the write-enable flop is reset like the configuration (the combined reset) and cleared
by the synchronized debug reset at a clock edge, so no input of a configuration flop changes
between clock edges on a debug reset alone. A debug reset that asserts in the decision cycle
can change only the write-enable flop's D input; the flop takes the write or not at the next
edge and has a cycle to settle before the configuration samples it. A debug reset therefore
cancels a decided write or lets it complete with the whole word, and never writes a word into
the configuration that no request wrote; the configuration is cleared two to three cycles later
in either case (above). The request's
response enters the response crossing in the same cycle as the write, so the write is
performed before the APB transfer completes; the latencies of "Accesses and latency" are
unchanged.

Both ends of each crossing are reset by the same source (the debug reset), as the handshake
crossing requires, so no reset ever loses or repeats a crossing word. A core reset does not
touch the crossings or the configuration: breakpoints, watchpoints and halt on reset survive it,
as a debugger expects.

What happens when one side is reset alone:

* **Core reset, debug side running.** The core, ``od_dbg_run`` and ``od_dbg_access`` are reset:
  a halt request or step ends, the core comes out of reset running unless ``CTRL.HALT_ON_RESET``
  is set, an operation in progress is abandoned (a TCM or BIU request is withdrawn together with
  the arbiters and the BIU, which are reset too). ``od_dbg_exec`` sees the reset through the
  reset-domain synchronizer within two cycles and answers the request in progress, and every
  request that needs the core while it stays in reset, with ``ERR_RESET``; the APB transfer
  completes with PSLVERR. ``CMD`` writes during the reset are answered as the next section
  gives. ``CTRL``, breakpoint and watchpoint accesses keep working during the
  core reset. ``STATUS.IN_RESET`` is set while the core is in reset and ``STATUS.CORE_RESET``
  stays set until ``CMD.CLR_RESET`` (after power-on it is set too). The core reset lasts at
  least two core cycles after its release is requested (``od_rst_sync``), and the flag that
  shows it to ``od_dbg_exec`` is held low until the first cycle after the release, so a core
  reset is never missed.
* **Debug reset, core running.** The APB slave, both crossings and ``od_dbg_exec`` are reset,
  and a few core cycles later the configuration and ``od_dbg_run`` return to their reset values
  at clock edges (breakpoints and watchpoints off, no halt on reset, no EBREAK halt), the halt
  request drops, so a halted core resumes at its debug PC and runs on. The operation in progress
  is abandoned by the debug side (no response crosses for it); an operation that
  ``od_dbg_access`` has accepted completes on the core's ports without a result (above), so a
  debug write accepted by then is performed and a run command takes effect before
  ``od_dbg_run`` is cleared. An operation that ``od_dbg_exec`` started in the last two or three
  core cycles before the reset may or may not be accepted. An APB transfer whose access phase continues across the reset is
  handled as a new access after the reset.

Commands while the core is held in reset. ``od_dbg_exec`` decides each ``CMD`` write with the
core-live flag of the reset-domain synchronizer: the core is in reset for the command when that
flag is low in the cycle the request is decided. Every such write is answered at once, with the
latency of a core-side debug register (it never waits for the end of the reset), and a refused
write changes nothing:

=================================  ============  ==============================================
``CMD`` write, core in reset       answer        effect
=================================  ============  ==============================================
two or more of HALT, RESUME,       ERR_ILLEGAL   none (as in every state; a CLR_RESET bit in
STEP                                             the same write is not performed)
HALT, RESUME or STEP alone, with   ERR_RESET     none: no halt request is recorded, a step is
or without CLR_RESET                             not started, the CLR_RESET bit is not performed
CLR_RESET alone                    ERR_RESET     none: ``STATUS.CORE_RESET`` stays set (it
                                                 would be set again in the next cycle)
no bit set (``CMD`` = 0)           ERR_NONE      none
=================================  ============  ==============================================

A debugger that wants the core halted at its first instruction after the reset sets
``CTRL.HALT_ON_RESET`` (which works during the reset) instead of sending HALT; a RESUME refused
during the reset does not cancel that halt. ``CLR_RESET`` is sent once ``STATUS.IN_RESET`` reads
0. A command decided in the cycles in which the reset starts or ends gets either the in-reset
answer or the answer of a running core; a run command whose operation has started when the
core is reset ends with ``ERR_RESET`` (above). ``CLR_RESET`` together with a run command
takes effect only when that command succeeds (``ERR_NONE``), so that a refused write changes
nothing in any state; alone, it takes effect when it is decided.

Reset-domain crossing inside the core clock domain: ``od_dbg_exec`` (debug reset) must not
sample signals that a core reset changes asynchronously, and ``od_dbg_access`` (core reset)
must not sample signals that a debug reset changes asynchronously. ``halted_i`` and the halt
request reach ``od_dbg_exec`` through a two-flop ``od_sync`` reset by ``dbg_core_rst_ni``
(``u_sync_rdc``). The operations pass the common reset-domain handshake ``u_op_hs``
(``od_rdc_handshake``, doc/common.rst, Reset-domain handshake): ``od_dbg_exec`` is its
requester (``dbg_core_rst_ni``), ``od_dbg_access`` its responder (``rst_ni``), its tag registers
and synchronizers are reset by ``u_rst_both``, and ``dbg_live`` is its view of the requester
reset. The cell's ordering argument is the one this unit relies on:

* The operation word is the cell's request register, loaded when ``od_dbg_exec`` starts the
  operation and never while it is presented, so it is stable when the synchronized start is
  seen, also across a debug reset. The start and the tag cross in Gray order: the tag of the next
  operation is set one cycle after the start of the last one has fallen, at least one cycle
  before the next start rises, and held while the start is up; ``od_dbg_access`` accepts an
  operation (the cell's take) only with the synchronized start set and a synchronized tag that
  has been the same for at least one cycle. Whichever way each bit of the synchronizer resolves,
  the access port never sees a start with the tag of the operation before, so no operation is
  taken twice (after a reset, when no result is held, an old tag would be taken as a new
  operation) or with another operation's tag. When neither bit is taken late, the access port
  accepts an operation two cycles after its start (the figures of "Accesses and latency"); a tag
  taken a cycle late delays the acceptance by that cycle, within the sampling uncertainty given
  there.
* The result of an operation (error code and read data) is the cell's answer register: no
  reset, loaded only in the cycle in which ``od_dbg_access`` completes an operation that it
  accepted (the cell's busy flop, which a core reset can only clear), and read by
  ``od_dbg_exec`` only with the synchronized done flag of its operation's tag. A core reset
  clears the done flag, while a done flag set at least a cycle before may still be in the
  synchronizer; the tag of the done flag is reset only with both resets, so a core reset changes
  only the flag, a held flag is never seen with another tag, and the answer it shows is whole. A
  result that ``od_dbg_access`` decides when it accepts the operation (a refused access, CAUSE,
  a DPC read, IC_SEL, IC_INFO) is kept in its own register and handed to the cell in the next
  cycle, the cycle in which the operation completes, so the done flag rises at the same edge as
  before.
* After each core reset the access port accepts an operation only once the synchronized start
  has been low at least seven cycles after the release, that is once ``od_dbg_exec`` has finished
  with the operation it presented before or as the reset asserted (with the result whose done
  flag crossed before the reset, or with ``ERR_RESET``); an operation answered with
  ``ERR_RESET`` is never performed after the reset. An
  operation is therefore never performed again after a reset, and a read across a core reset
  returns its data or ``ERR_RESET``. The done flag and its tag reach ``od_dbg_exec`` changing
  together when the flag rises; the executor waits for one tag value, which both show only from
  that edge on, so a skew delays the result by a cycle and never makes one.
* The core-live flag of the cell (a flop reset by ``rst_ni`` alone, low in the first cycle after
  the release) reaches ``od_dbg_exec`` through the cell's synchronizer, which resets it to 1:
  right after a debug reset no request can be pending, and the core is not taken for one in
  reset. ``od_dbg_run`` samples the configuration, which changes at clock edges only (above).

Register map
------------

All registers are 32 bits, word aligned. Access: R read, W write, RW both; *core* marks a
register whose access crosses into the core domain (PREADY low for the round trip); *halted*
marks one that needs a halted core (else ``ERR_NOT_HALTED``). A read of a write-only register,
a write of a read-only one, an address not listed, an address with ``PADDR[1:0] != 0`` and a
write with ``PSTRB != 4'hF`` end with PSLVERR and ``ERR_DECODE``. ``PPROT`` is ignored. Bits not
listed read 0 and ignore writes. A refused access changes nothing; its PRDATA is 0.

=================  ==========  ===========  =================================================
offset             name        access       content
=================  ==========  ===========  =================================================
``0x0000``         ID          R            [31:24] 0xD5, [23:20] version 1, [19:16] log2 of
                                            the loop-buffer ways, [15:8] loop-buffer lines,
                                            [7:4] watchpoints, [3:0] breakpoints
``0x0004``         STATUS      R            [0] HALTED, [1] HALT_REQ (a halt is requested or
                                            held), [2] CORE_RESET (sticky: the core was reset
                                            since the last CLR_RESET), [3] IN_RESET (the core is
                                            in reset now); synchronized from the core domain
``0x0008``         CMD         W, core      [0] HALT, [1] RESUME, [2] STEP, [3] CLR_RESET; at
                                            most one of [2:0] per write (else ERR_ILLEGAL);
                                            while the core is in reset: Resets, Commands
                                            while the core is held in reset
``0x000C``         CTRL        RW, core     [0] HALT_ON_RESET, [1] EBREAK_HALT (an EBREAK
                                            halts instead of trapping)
``0x0010``         CAUSE       R, core      [2:0] cause of the last halt (below), [9:8] index
                                            of the breakpoint or watchpoint
``0x0014``         ERR         R, W clears  [2:0] code of the last failed access (below); a
                                            write of any value clears it
``0x0020``         MEM_ADDR    RW           byte address of the next memory access
``0x0024``         MEM_CTRL    RW           [1:0] SIZE (0 byte, 1 halfword, 2 word; 3 is
                                            refused with ERR_ILLEGAL), [4] AUTOINC; reset:
                                            SIZE 2, AUTOINC 0
``0x0028``         MEM_DATA    RW, core     a read or write performs the memory access
``0x0100 + 4n``    BP_ADDR[n]  RW, core     [31:1] instruction address, [0] enable;
                                            n < ``Cfg.num_breakpoints``
``0x0200 + 16n``   WP_ADDR[n]  RW, core     watched address; n < ``Cfg.num_watchpoints``
``0x0204 + 16n``   WP_MASK[n]  RW, core     a 1 excludes that address bit from the compare
``0x0208 + 16n``   WP_CTRL[n]  RW, core     [0] LOAD, [1] STORE (match enables)
``0x1000 + 4n``    GPR x[n]    RW, halted   x0 reads 0 and ignores writes; a write sets
                                            the register's Z and S flags from the value and
                                            clears V
``0x1080 + 4n``    FPR f[n]    RW, halted   ERR_ILLEGAL while the core has no FPU;
                                            reachable whatever ``mstatus.FS`` (Off
                                            included); a write leaves FS unchanged
``0x1100``         DPC         RW, halted   PC of the next instruction; a write sets where the
                                            core resumes (bit 0 set: ERR_ILLEGAL)
``0x2000 + 16i``   LB[i].TAG   R, core      {line address [31:3], L, E, V} of loop-buffer
                                            line i (i < ``Cfg.lb_lines``; set i mod sets, way
                                            i / sets)
``0x2004 + 16i``   LB[i].LO    R, core      line data [31:0]
``0x2008 + 16i``   LB[i].HI    R, core      line data [63:32]
``0x3400``         IC_SEL      RW, core     instruction cache position: [0] way, [2:1] fetch
                                            line, [15:4] set (bits at and above log2 of the
                                            set count read 0 and ignore writes); reset 0
``0x3404``         IC_TAG      R, core      the cache's tag word at ``IC_SEL``
                                            (doc/icache.rst, Register and CSR map)
``0x3408``         IC_DLO      R, core      data [31:0] of the selected fetch line
``0x340C``         IC_DHI      R, core      data [63:32]
``0x3410``         IC_DPAR     R, core      stored parity and parity errors of the two words
``0x3414``         IC_INFO     R, core      ``ICINFO`` (sets, ways, log2 line bytes)
``0x3800 + x``     trace       RW, core     the trace encoder's registers (doc/trace.rst,
                                            Registers), x = 0x00 .. 0x2C; answered by
                                            ``u_trace`` through its own crossing (PSEL is
                                            routed by ``od_dsp_top``); other offsets of
                                            0x3800 .. 0x3FFF end with PSLVERR
``0x4000 + 4n``    CSR n       RW, halted   CSR number n (0 to 4095), with machine privilege;
                                            an illegal access gives ERR_ILLEGAL; fflags, frm
                                            and fcsr, reads included, are illegal while
                                            ``mstatus.FS`` is Off, and a write of one of
                                            them sets FS to Dirty (below)
=================  ==========  ===========  =================================================

Instruction cache window: each read of ``IC_TAG``, ``IC_DLO``, ``IC_DHI`` or ``IC_DPAR`` is one
inspection read of the cache (``ic_rd_o`` for one cycle with the position of ``IC_SEL``; the
answer ``ic_rd_i`` two cycles later); it changes no cache state (doc/icache.rst, Debug). A
write of a word other than ``IC_SEL`` ends with PSLVERR and ``ERR_DECODE``, as does every other
offset of 0x3000 to 0x37FF. IC_SEL and IC_INFO are answered by ``od_dbg_access`` without a cache
read.

Debugger software: ``sw/include/od_dbg_regs.h`` gives the offsets and fields of this map. The trace
window is not part of ``od_dbg``: ``od_dsp_top`` gives the transfers of ``PADDR[15:11] = 00111``
to ``od_trace_apb``; its error answers (unlisted offset, misaligned ``PADDR``, partial strobes,
an access during a core reset) are PSLVERR without a change of ``ERR``.

Floating-point state and ``mstatus.FS``. The FPR window is a port of the FPR file, like the GPR
window: it reads and writes f0 to f31 of a halted core whatever ``mstatus.FS`` holds, Off
included, and never changes FS (a debugger that changes an FPR of a program that relies on FS
for lazy saving writes FS = Dirty through the CSR window itself). The CSR window behaves like a
CSR instruction with machine privilege: while FS is Off, every access of ``fflags``, ``frm`` and
``fcsr``, reads included, ends with ``ERR_ILLEGAL`` and changes nothing, as the registers page
gives for instructions; with FS not Off, a write of one of them sets FS to Dirty, like the CSR
instruction (it is the same W write broadcast). To reach them with FS Off, the debugger writes
``mstatus.FS`` (Initial, for example), makes the access and writes the old ``mstatus`` back.

Reset values: every register 0 except ``MEM_CTRL`` (0x2) and ``STATUS.CORE_RESET`` (set when the
core was in reset after the debug side left reset, which is the case at power-on).

Halt causes (``CAUSE[2:0]``, ``od_dbg_cause_e``): 0 none since reset, 1 HALT command, 2 step, 3
breakpoint, 4 watchpoint, 5 halt on reset, 6 EBREAK (``CTRL.EBREAK_HALT``). The cause is
recorded when the halt is requested; when several requests start the same halt, the priority is
watchpoint, breakpoint, step, HALT command, reset. An EBREAK that halts records cause EBREAK
even when a halt is already requested (a step or a HALT command in progress), since DPC is then
at the EBREAK, which did not execute.

Error codes (``ERR[2:0]``, ``od_dbg_err_e``, also the status of a response word):

=====  ==================  ================================================================
code   name                meaning
=====  ==================  ================================================================
0      ERR_NONE            no error
1      ERR_NOT_HALTED      GPR, FPR, CSR or DPC access, or STEP, while the core runs
2      ERR_ILLEGAL         illegal CSR access (fflags, frm, fcsr while ``mstatus.FS`` is Off
                           included), FPR without FPU, odd DPC, two run commands in one CMD
                           write (in every state), MEM_CTRL size 3
3      ERR_ACCESS          memory access to the core-local region, or a bus error of the BIU
4      ERR_RESET           the core is in reset (or was reset during the access); every CMD
                           write with a bit set and not ERR_ILLEGAL while the core is in
                           reset
5      ERR_DECODE          undefined address or direction, misaligned PADDR, partial PSTRB
6      ERR_ALIGN           MEM_ADDR not aligned to the access size
7      ERR_ECC             the TCM word read (or the base word of a partial write) has an
                           uncorrectable ECC error; a write is not performed (doc/tcm.rst, ECC)
=====  ==================  ================================================================

Accesses and latency
--------------------

A local register completes in the second cycle of its access phase (one wait state, PREADY and
PRDATA from registers). A core access: first access cycle, decode; second, the request enters
the crossing; ``SyncStages`` (2) core cycles later it is visible to ``od_dbg_exec``, which
decides it in the next cycle; a debug register of ``od_dbg_exec`` answers in the cycle after
that; an operation adds two cycles for the synchronized start (``u_op_hs``), its own cycles
in ``od_dbg_access`` and two for the synchronized done flag; the response crosses in ``SyncStages`` debug cycles, the APB side takes it in the next
cycle and completes in the one after. Measured in the unit testbench (debug 10 ns, core
2.502 ns, phase drifting), access phase including the completing cycle; these are the unit
testbench's figures (``dv/unit/debug/run.sh``), not top-level measurements:

=======================================  ==================  ==========================
access                                   debug cycles        time
=======================================  ==================  ==========================
local register (STATUS)                  2                   20 ns
core-side debug register (CTRL, BP, WP)  6 to 7              60 to 70 ns
GPR of a halted core                     8                   80 ns
memory read, X DTCM granted at once      8 to 9              80 to 90 ns
=======================================  ==================  ==========================

Each synchronizer can add one cycle of its clock in silicon (sampling uncertainty); the
testbench bounds (5 to 9 for a debug register, 6 to 11 for a GPR, 6 to 12 for memory) allow
for it. The unit testbench's TCM model can grant a request in the cycle it is presented; the
TCM arbiter grants a debug request at the earliest in the next core cycle (its debug register),
which adds one core cycle to a memory access at the top level.

Trace window (``0x3800`` to ``0x3FFF``, ``od_trace_apb``; doc/trace.rst, Core-local and APB
accesses): first access cycle, decode; second, the request enters the crossing; in the core
cycle it becomes visible (``SyncStages`` core cycles later) the bridge's core side starts it and
presents it from the next cycle; it reaches the register block through the reset-domain
handshake ``u_apb_hs`` (doc/common.rst, Reset-domain handshake: two cycles) and is taken in the
cycle it arrives (a ``TRRDATA`` read that meets a core-local read of the trace RAM one cycle
later); the answer is registered in the cycle after the take with its done flag, which returns
through the handshake's synchronizer (the request ends two cycles after the answer); the
response enters its crossing in the next cycle, crosses
in ``SyncStages`` debug cycles, and the APB side takes it and completes in the next cycle. That
is 9 core cycles from the visible request to the response entering its crossing (10 for such
a ``TRRDATA`` read), and 8 debug cycles for the access phase including the completing cycle at
100/400 MHz, at every phase of the two clocks; the sampling uncertainty of the synchronizers
and the ``TRRDATA`` wait add at most 2: at most 10 debug cycles (100 ns). Core-local traffic,
a core-local access in every core cycle included, does not lengthen it. These are the page's
figures from the cycle counts above, not measurements.

Memory accesses: ``MEM_DATA`` performs one access of ``2^SIZE`` bytes at ``MEM_ADDR``; a read
returns the data zero-extended from bit 0, a write takes it from the low bits of PWDATA. After a
successful access with ``AUTOINC``, ``MEM_ADDR`` advances by ``2^SIZE``; a refused access leaves
it. The region of the address (``od_pkg::addr_region``) picks the path:

* ITCM, X DTCM, Y DTCM: the debug requester port of that TCM's arbiter (doc/tcm.rst): the
  request (byte offset, byte enables, data in its lanes; for the ITCM the word placed in its
  half of the 64-bit line) is held until granted, read data arrive in the cycle after the grant.
  The arbiter takes the request into its debug register first, so the grant comes at the
  earliest in the core cycle after the request is presented (doc/tcm.rst, Requesters and
  priority). Debug has the lowest priority, and like the AXI slave it has a wait counter and the
  forced slot of the arbiter (doc/tcm.rst, Starvation counters and forced slot): even while the
  core takes the bank in every cycle, a debug request is granted within ``L + 1`` core cycles of
  being presented for ``L >= 5`` (``L`` = 10 at reset: 11), within 6 for ``1 <= L <= 4``, reads
  and writes, partial writes included. A partial
  write is a read-modify-write in the bank controller: the access ends one cycle after its
  grant, with the merge's result (an uncorrectable base word: ``ERR_ECC``, nothing written;
  doc/tcm.rst, ECC); a read whose word is uncorrectable ends with ``ERR_ECC`` and its data as
  read. (Every ITCM write is partial: it writes one half of the line.) One cycle after the grant
  of an ITCM write,
  ``lb_inval_o`` invalidates the loop buffer, which may hold the old line.
* The core-local region: ``ERR_ACCESS`` (the interrupt controller, timer and bus-error capture
  are reached by the LSU only).
* Every other address: the BIU debug port (below). A bus error gives ``ERR_ACCESS``.

Memory accesses do not need a halted core. They are not ordered with the core's own accesses;
a store of the core in its store buffer is not seen until it has drained.

Run control
-----------

Halt. ``od_dbg_run`` raises ``halt_req_o``; the core issues nothing more from D (halt request
and ``issue_block_o``), lets the instructions in E1, E2 and W complete (commit or trap) and is
halted in the first cycle in which a halt is requested and E1, E2 and W are empty; it reports
``halted_i`` (a register) from the next cycle. The halt is precise: every older instruction has
left W, none younger has executed, and DPC (``dpc_i``) is the PC of the next instruction in
program order: the next PC of the last instruction that left W (its retire-record ``next_pc``:
the target of a taken transfer, the loop start after a taken back edge, the trap entry after an
exception, ``mepc`` after MRET), or the boot address when none has left W since reset. No
instruction that reached E1 is discarded, so a halt never repeats a memory access. A WFI in W
retires when a halt is requested (the halt request counts as a wake-up). While a halt is
requested or the core is halted, interrupts are not taken (``irq_mask_o``). A halt request that
meets a load waiting for the AXI master waits for that load.

Resume. ``CMD.RESUME`` lowers the halt request; a halted core redirects fetch to DPC (a debug
redirect that also rebuilds the fetch-side loop state from the committed loop registers) and
runs. The RESUME transfer completes when the core has left the halted state, so a STATUS read
after it never shows the old halt. RESUME of a running core withdraws a pending halt request.

Step. ``CMD.STEP`` (halted core only) resumes with ``step_o`` set: the core issues the older
instruction of its next bundle alone, ``od_dbg_run`` requests a halt in the cycle after that
issue, and the core halts once the instruction has left W (cause STEP). Exactly one instruction
leaves W: it commits, or it traps, and then DPC is the trap entry. A step of the last
instruction of a hardware-loop body commits it, which decrements the count once, and DPC is the
loop start when the back edge was taken (the instruction's next PC), the sequential PC on the
last iteration. Interrupts are masked during a step.

EBREAK. With ``CTRL.EBREAK_HALT`` set, an EBREAK or C.EBREAK that reaches W in any privilege
mode does not take the breakpoint exception: it does not commit, no younger instruction has
issued (it is serializing) and none issues after it (the halt request blocks D from the next
cycle on; what fetch delivered meanwhile is discarded by the resume redirect), and
``od_dbg_run`` requests the halt (cause EBREAK); the core halts when
the pipeline is empty with DPC at the EBREAK itself, so that a debugger that planted it restores
the original instruction and resumes there. No CSR changes (``mepc``, ``mcause``, ``mtval`` keep
their values). An EBREAK in the shadow of an older trap or mispredict does not halt. Without
``EBREAK_HALT`` an EBREAK traps as the trap page describes. During a step, an EBREAK with
``EBREAK_HALT`` set halts with cause EBREAK and DPC at it (the step retires nothing).

Halt on reset. With ``CTRL.HALT_ON_RESET`` set, ``od_dbg_run`` requests a halt in the first
cycle after a reset; the core halts before its first instruction issues, DPC is the boot
address, cause RESET. The setting is kept across core resets (debug reset only).

Breakpoints are compared at D with the PCs of both bundle positions (``d_pc_i[p]`` bits
[31:1], so 16-bit instructions are matched at any halfword). A matching position and every
younger one do not issue. When the matching instruction is the oldest in D and E1, E2 and W are
empty, the breakpoint fires: halt request, cause BP and the lowest matching index. The halt
therefore happens before the instruction executes, with DPC at it. Because it waits for an empty
pipeline, an instruction on a path that an older branch or trap discards never fires. The first
instruction issued after a resume or step ignores a breakpoint at position 0, so execution leaves
a breakpoint address; the breakpoint fires again on its next pass.

Watchpoints are compared with the slot-0 data access in E2 (``e2_acc_i``: both addresses of
the dual load): watchpoint n matches when it is enabled for the kind (load or store) and
``((addr ^ WP_ADDR) & ~(WP_MASK | size_bits)) == 0``, where ``size_bits`` are the low address
bits inside the access (0, 1 or 3): a watched byte matches every access that covers it.
``wp_hit_o`` goes with the instruction into W. The halt comes after the access: when the
instruction commits, the core kills everything younger and refetches its next PC (like the
refetch of FENCE.I), and reports ``wp_commit_i``; ``od_dbg_run`` requests the halt, cause WP
with the lowest index. DPC is the PC after the access. A predicated-off or faulting access does
not match; an instruction that traps does not halt.

od_dbg_core ports
-----------------

Parameters: ``Cfg``; type parameters ``dbg_req_t``, ``dbg_rsp_t`` (crossing words),
``rf_req_t``, ``rf_rsp_t``, ``pc_wr_t``, ``acc_t``, ``biu_req_t``, ``biu_rsp_t`` (defaults in
``od_dbg_pkg``), ``csr_rd_req_t``, ``csr_wr_t`` (od_pkg), ``itcm_req_t``, ``itcm_rsp_t``,
``dtcm_req_t``, ``dtcm_rsp_t`` (od_tcm_pkg). ``NumWp = max(1, Cfg.num_watchpoints)``;
``LbIdxPW``, ``LbWayPW`` as the loop buffer's set and way port widths. ``od_dbg`` has the same
core-side ports plus ``dbg_clk_i``, ``dbg_rst_ni``, ``apb_req_i``, ``apb_rsp_o`` and
``dbg_core_rst_ni`` (the name of ``dbg_rst_ni`` of ``od_dbg_core``).

======================  ===  ======================  ==========================================
port                    dir  type                    meaning and timing
======================  ===  ======================  ==========================================
``clk_i``               in   ``logic``               core clock
``rst_ni``              in   ``logic``               core-domain reset
``dbg_rst_ni``          in   ``logic``               debug reset released in ``clk_i``
``req_valid_i`` ...     \-   \-                      request crossing (destination side):
``req_ready_o``,                                     valid, ready, word; response crossing
``req_i``,                                           (source side): valid, ready, word
``rsp_valid_o``,
``rsp_ready_i``,
``rsp_o``
``status_o``            out  ``od_dbg_status_t``     halted, halt requested, reset flag, in
                                                     reset; registers, to ``od_sync``
**run control**
``halt_req_o``          out  ``logic``               register-based: stop issue, drain, halt
``step_o``              out  ``logic``               register: a step is in progress
``irq_mask_o``          out  ``logic``               take no interrupt (halt requested, halted
                                                     or stepping)
``halted_i``            in   ``logic``               core register: halted (E1, E2, W empty,
                                                     nothing issues)
``issue_i``             in   ``logic``               D hands at least one instruction to E1 at
                                                     the end of this cycle (not discarded)
``pipe_empty_i``        in   ``logic``               E1, E2 and W are empty (registers)
**breakpoints (D)**
``d_valid_i[2]``        in   ``logic``               align bundle position valid, [0] older
``d_pc_i[2]``           in   ``word_t``              its PC (align registers)
``issue_block_o[2]``    out  ``logic``               combinational: the position may not issue
                                                     in this cycle
**watchpoints**
``e2_acc_i``            in   ``acc_t``               slot-0 access in E2 (E2 registers): valid
                                                     when performed, store, size, address, dual
                                                     load and its Y address
``wp_hit_o[NumWp]``     out  ``logic``               combinational: watchpoint n matches;
                                                     registered by the core with the W record
``wp_commit_i[NumWp]``  in   ``logic``               the W instruction with these hits commits
                                                     in this cycle
**EBREAK halt**
``ebreak_halt_o``       out  ``logic``               register: ``CTRL.EBREAK_HALT``
``ebreak_i``            in   ``logic``               one cycle: an EBREAK in W halts instead of
                                                     trapping (it does not commit)
**registers (halted)**
``gpr_req_o``           out  ``rf_req_t``            one cycle: valid, write, index, data; the
                                                     core reads or writes the register then
``gpr_rsp_i``           in   ``rf_rsp_t``            same cycle: ``err`` (0), read value
``fpr_req_o``           out  ``rf_req_t``            as GPR, for the FPR file
``fpr_rsp_i``           in   ``rf_rsp_t``            ``err`` set while there is no FPU
``csr_rd_req_o``        out  ``csr_rd_req_t``        one cycle: ``re`` and number, on the E1
                                                     read port of the CSR bus
``csr_rd_we_o``         out  ``logic``               the access writes (read-only check)
``csr_rdata_i``         in   ``word_t``              same cycle: merged read data
``csr_illegal_i``       in   ``logic``               same cycle: illegal with machine privilege
``csr_wr_o``            out  ``csr_wr_t``            one cycle after a legal check: the W write
                                                     broadcast
``dpc_i``               in   ``word_t``              the core's next PC (valid while halted)
``dpc_wr_o``            out  ``pc_wr_t``             one cycle: new next PC
**memory**
``itcm_req_o``,         out  ``itcm_req_t``,         debug requesters of the ITCM, X DTCM and Y
``xdtcm_req_o``,             ``dtcm_req_t``          DTCM arbiters (doc/tcm.rst), from
``ydtcm_req_o``                                      registers, held until granted, one at a
                                                     time
``*_gnt_i``             in   ``logic``               the arbiter's debug grant (late)
``*_rsp_i``             in   ``*_rsp_t``             read data the cycle after the grant
``lb_inval_o``          out  ``logic``               register: an ITCM write was granted last
                                                     cycle; invalidate the loop buffer
``biu_req_o``           out  ``biu_req_t``           BIU debug request, held until ``gnt``
``biu_gnt_i``           in   ``logic``               the BIU takes the request
``biu_rsp_i``           in   ``biu_rsp_t``           one response per granted request
**loop buffer**
``lb_req_o``,           out  ``logic``, set, way     one cycle: read line (set, way) through the
``lb_set_o``,                                        debug read port of ``od_loop_buffer``
``lb_way_o``
``lb_valid_i``,         in   as ``od_loop_buffer``   the response of the read of the previous
``lb_line_i``,                                       cycle
``lb_v_i``,
``lb_e_i``,
``lb_l_i``,
``lb_data_i``
======================  ===  ======================  ==========================================

BIU debug port (``od_dbg_biu_req_t``, ``od_dbg_biu_rsp_t``): request ``valid``, ``we``, byte
``addr`` (naturally aligned), ``size`` (log2 bytes), ``be`` (byte enables of the word holding
the access), ``wdata`` (in its byte lanes); held, unchanged, until ``gnt`` (same cycle). One
response per granted request, in order: ``valid`` for one cycle, ``err`` for SLVERR or DECERR,
``rdata`` the 32-bit word holding a read (bytes in their lanes). A write answers when its B
response has returned, so its error is reported to the debugger (not the imprecise bus-error
interrupt). The BIU serves it as a third requester of single-beat AXI transactions with its own
ID, after loads and fetches. Until the BIU has this port, ``od_dsp_top`` answers every request
in the cycle after it with ``err``, so every non-TCM address outside the core-local region ends
with ``ERR_ACCESS`` (PSLVERR).

Integration into the core and the top level
-------------------------------------------

``od_dsp_top`` instantiates ``od_dbg`` as ``u_dbg``; ``od_core`` has the core side of the ports
above as its ``dbg_*`` ports. The glue inside the core is ``od_core_dbg`` (``u_core.u_dbg``);
the other pipeline modules gain only the ports named below.

1. D stage (``od_core_id``, ``od_issue``). ``issue_block_o`` enters ``od_issue`` as
   ``d_block_i``, ANDed last into the issue terms of the older and the younger position (a late
   input; the scoreboard is unchanged). ``d_valid_i`` and ``d_pc_i`` are ``bundle[p].valid`` and
   ``bundle[p].pc`` of the align unit; ``issue_i`` is the OR of the issued, not killed, slots.
   The interlock event (``HPM_INTERLOCK``) counts interlock cycles only, not cycles blocked by
   debug.
2. Halted state and debug PC (``od_core_dbg``). ``halted_i`` is set in the cycle after a cycle
   with a halt request, E1, E2 and W empty, no interrupt entry between its take and its push
   (``od_trap``'s ``issue_hold_o``) and no vector read pending (a tail chain has no push: the
   handler address is known only once the vector word is read); it is cleared in the cycle after
   the request drops, and in that cycle ``od_trap`` registers a ``REDIR_DEBUG`` redirect to the
   debug PC (``dbg_resume_i``; nothing else redirects then, asserted), so the redirect into F1
   stays a register. It empties the align unit and rebuilds the fetch-side loop state from the
   committed loop registers, like every trap redirect. The debug PC is a register with its own
   reset flag: it reads the boot address until the first update after a reset and then takes, by
   priority, a DPC write, the PC of an EBREAK that halts, ``mtvec`` at an exception entry (the
   overflow and underflow traps included), the handler address at a push or at the handler
   redirect of a vector read (``od_fetch``'s ``vec_pc_o``), and the next PC of the youngest
   retire record leaving W. ``od_trap``'s own next-PC register (the return PC of an interrupt)
   takes the debug PC at the lowest priority while the boot flag is set and in the resume cycle
   (``pc_wr_i``), so an interrupt taken right after a resume returns where a DPC write pointed.
   A WFI is woken by a halt request (``od_trap``'s ``irq_wake_i`` sees ``irq_wake`` OR the halt
   request). ``irq_mask_o`` gates ``od_trap``'s request and candidate inputs, so no take, late
   arrival or tail chain starts while a halt is requested, while halted or while stepping; an
   entry already taken completes (the halt waits for its push, and the debug PC is then the
   handler address).
3. Watchpoints (``od_core_wb``). ``e2_acc_i`` is formed from the E2 slot-0 record and the LSU
   response: valid when the access is performed (not predicated off, no fault, a load, store or
   dual load), store, ``lsu_size`` (2 for the dual load), ``addr``, ``addr_y``. ``wp_hit_o`` is
   registered with the slot-0 W record (a register beside it, same enable). When a slot-0
   instruction with hits commits, the younger instruction does not leave W and the commit
   requests a refetch of its next PC, as for FENCE.I; ``wp_commit_i`` carries its hits in that
   cycle.
4. EBREAK (``od_core_wb``). With ``ebreak_halt_o`` set, an older W instruction with the
   breakpoint exception (EBREAK, C.EBREAK; serializing, so alone in W) reports no exception: no
   flush, no CSR update, no retire record, no commit; ``ebreak_i`` is set for that cycle and the
   debug PC takes its PC. Nothing younger is in E1 or E2 (the EBREAK was issued alone and no
   instruction issues behind a serializing one in flight); the align unit keeps what it
   fetched, the halt request blocks D from the next cycle on, and the resume redirect empties it.
5. Registers. While halted, read port 0 of ``od_regfile`` and of ``od_fpr_file`` take the debug
   index (``od_core_id``, the select is the halted register) and their values are
   ``gpr_rsp.rdata`` and ``fpr_rsp.rdata``; ``err`` is 0 for both (the FPU is part of every
   configuration). Write port 0 of the GPR file, dynamic-flag port 0 of the branch file (z and s
   of the value, v = 0; none for x0) and the FLW write port of the FPR file take a debug write.
   The E1 CSR read port (``csr_rd_req``, ``csr_rd_we``) and the W write broadcast (``csr_wr``)
   are multiplexed on the halted register, so every CSR owner (``od_csr``, ``od_trap``, the
   loops in ``od_core_fe``, the LSU's address registers, the MAC's accumulators, the branch
   file's flags, the FPU's ``fcsr``, ``od_pmp``) serves a debug access. ``od_csr`` has a second
   legality output ``illegal_m_o`` (machine privilege, no counter-enable check; the read-only
   and FS rules stay) that answers ``csr_illegal_i``.
6. Loop buffer. ``od_core_fe`` connects the debug read port of ``u_loop_buffer`` to the
   ``lb_*`` ports and ORs ``lb_inval_o`` into its ``inval_all_i``.
7. ``od_dsp_top``: ``u_dbg``; the third reset synchronizer ``u_rst_sync_dbg_core``
   (``od_rst_sync`` of ``dbg_rst_ni`` in ``clk_i``) for ``dbg_core_rst_ni``; ``apb_req_i`` and
   ``apb_rsp_o``; the debug ports of ``u_itcm_arb``, ``u_xdtcm_arb`` and ``u_ydtcm_arb`` (three
   separate requests); the BIU debug port of ``u_biu`` (``dbg_req_i``, ``dbg_gnt_o``,
   ``dbg_rsp_o``, "BIU debug port" above); ``halted_o`` from the core's halted register through
   two registers, the delay of the retire trace ``retire_o``, so that no retire record appears
   on the trace while ``halted_o`` is set.
   ``step_o`` is left open: the issue block already lets only the stepped instruction issue.
   ``rtl/od_dsp.f`` includes ``rtl/debug/debug.f`` after ``rtl/common/common.f``.
8. Constraints (``syn/od_dsp.sdc``): the ``src_data_q`` registers of ``u_dbg.u_req_cdc`` and
   ``u_dbg.u_rsp_cdc`` need the crossing max delay of the common-cells page; the ``sync_q[0]``
   inputs of both crossings and of the status synchronizer ``u_dbg.u_status_sync`` are
   asynchronous, and so are those of the reset-domain synchronizers
   ``u_dbg.u_core.u_sync_rdc``, ``u_dbg.u_core.u_op_hs.u_sync_req``,
   ``u_dbg.u_core.u_op_hs.u_sync_rsp`` and ``u_dbg.u_core.u_sync_dbg_live`` (same clock,
   reset-domain crossings only), and the first stage of the combined reset
   ``u_dbg.u_core.u_rst_both`` (its input is formed from two resets that assert
   asynchronously);
   ``u_rst_sync_dbg_core`` is a reset synchronizer like the other two.

Timing of the integration at 2.5 ns: the halted register, the boot flag and the resume redirect
(``od_trap``'s redirect register) are registers; the multiplexers of the register-file write
ports, the CSR bus and the read ports are selected by the halted register; ``issue_block_o`` is
the late input described
below; ``wp_hit_o`` ends in a register beside the W record; the EBREAK decision is an AND of
the ``EBREAK_HALT`` register with a flag registered beside the W record (the E2 instruction is
an EBREAK), one gate level in front of the existing W exception decode.

Timing
------

Targets: 10 ns for ``dbg_clk_i``, 2.5 ns for ``clk_i``, ASAP7 slow corner. Not synthesized
yet. The core-domain paths:

* ``issue_block_o``: the bundle PCs (align registers) against every breakpoint (31-bit equality,
  about five gate levels), OR over the breakpoints, AND with registered state: about 0.3 ns, in
  parallel with decode, into the issue equations (a late input of ``od_issue``, which already
  ANDs ``d_stall`` at its end).
* ``wp_hit_o``: E2 address registers, XOR, AND with the mask, 32-input OR, about 0.3 ns, into
  the W record register of the core.
* Memory grants are late (they depend on the LSU address): ``od_dbg_access`` uses them only in
  its state, done and lane registers. TCM read data pass one extract multiplexer into the
  result register.
* The CSR read goes from ``od_dbg_access`` registers through ``od_csr``'s decode and merge into
  its result register: the same path as the E1 CSR read.
* Everything else is register to register through a few gates; the debug domain has no path
  longer than a 16-bit compare and a 32-bit multiplexer.

Assertions
----------

``od_dbg_apb``: the APB access phase held until PREADY, PREADY only in an access phase and for
one cycle, the crossing request held until taken, a response only for the request in flight.
``od_dbg_exec``: the response crossing free when a response is presented, the request held
while it is executed, an operation started only when the handshake is idle, no configuration
write while the synchronized debug reset holds the configuration. ``od_dbg_run``: at most one
command per cycle, STEP only to a halted core, no issue while a halt is requested or the core is
halted, a halt only after a request, no commit while halted. ``od_dbg_access``: TCM and BIU
requests held until granted, at most one core port used per cycle, TCM read data and the
loop-buffer response in the cycle after the request, register ports used only while halted, an
operation completed only while one is accepted, no operation accepted while the synchronized
debug reset shows. ``od_dbg_core``: the core leaves the halted state in the cycle after the
release; the synchronized debug reset clears the halt request, ``EBREAK_HALT`` and the issue
block. The crossing, handshake, reset and synchronizer cells carry their own (the operation tag
never changed while the start is up or as it rises, the operation word stable while presented,
no acceptance with an unsettled tag, no done flag while the synchronized debug reset shows or
from an operation that outlived it: doc/common.rst, Reset-domain handshake).

Verification
------------

Unit testbench ``dv/unit/debug`` (``run.sh``): Verilator with timing and assertions, random
initial state, both configurations, ten tests, each on a fixed seed per configuration; the last
line is ``N passed, N failed`` and the script exits nonzero on any failure (about 35 s for the
two builds and 20 runs on this machine). The debug clock runs at
10 ns, the core clock at 2.502 ns from a random initial phase, so the phase drifts through every
relation. The three resets pass ``od_rst_sync`` as at the top level. The models were written from
this page:

* ``od_dbg_apb_bfm``: APB4 master (setup and access phase, PREADY sampled, hang detection).
* ``od_dbg_core_model``: the pipeline behaviour the ports describe: a program of one record per
  halfword (ALU, jump, loop end with a loop count, loads, stores, dual loads, trapping
  instructions, mispredicted branches) run through D, E1, E2 and W with random holds, bubbles,
  interlocks and pairing; it obeys ``issue_block_o``, halts on an empty pipeline, resumes at its
  next PC, kills and refetches after a committed watchpoint hit, keeps the GPR, FPR and CSR files
  and the next PC, and checks the port rules (register ports only while halted, a CSR write only
  after a legal check, interrupts masked).
* ``od_dbg_mem_model``: TCM debug responders (random grants, read data after the grant, write
  byte enables, requests stable until granted, offsets inside the TCM, the loop-buffer
  invalidation one cycle after each ITCM write), the BIU responder (random grant and latency,
  bus errors in a window) and the loop-buffer read port.

Tests: ``regs`` (every register, reset values, every writable bit, the GPR, FPR, CSR, DPC and
loop-buffer windows against the models), ``err`` (every PSLVERR case with its ERR code,
including accesses and every kind of ``CMD`` write while the core is held in reset), ``cdc`` (round-trip latency of local,
core-side and operation accesses; 600 back-to-back mixed accesses returning the last value
written), ``halt`` (halt and resume handshakes with drains of random length, no commit while
halted, DPC, HALT/RESUME races, halt on reset), ``step`` (one instruction per step through
straight code, a 16-bit pair, a three-iteration loop end with its count, a jump, a trap, a
breakpoint), ``bp`` (every index, odd halfword, younger bundle position, disabled, two on one
PC, the wrong path of a mispredicted branch, skip after resume), ``wp`` (every index, load and
store enables, byte inside a halfword, masks, the dual load's Y address, disabled, two on one
access), ``mem`` (all sizes and regions with random grants and latencies, running and halted,
auto-increment blocks, loop-buffer invalidations), ``reset`` (core reset during a TCM grant wait
and a BIU response wait, of a halted core, debug reset of a halted core and during a transfer,
24 random resets of either or both sides under random traffic) and ``random`` (a mixed random
sequence with every check). Measured figures are in the latency table above. Result:
20 of 20 runs pass (``dv/unit/debug/run.sh``, one seed per test and configuration).
Six one-line faults planted in the RTL (no breakpoint skip after a step, a breakpoint that
ignores the empty-pipeline condition, a step that lets the younger instruction issue, no size
bits in the watchpoint compare, a fixed auto-increment of 4, no abort on a core reset) were each
caught by the test named for the feature; one more (RESUME answering before the core has left
the halted state) is not observable at these clock ratios, because the response crossing takes
longer than the core needs to leave the halted state.

This bench is written from this page and checks the unit alone; the unit's verification in
``od_dsp_top`` is the top-level debug tests of the test plan. The bench's core model drives ``ebreak_i`` low and does not
model the EBREAK halt; its ``regs`` test checks the two CTRL bits. Not covered by this bench:
the unit inside ``od_dsp_top`` with the real pipeline, ``od_tcm_arb`` arbitration with debug
requests and the BIU debug port (the top-level debug tests of the test plan exercise those),
metastability (simulation samples exactly), and synthesis.
