Known issues
============

One list of every failing test, missed or unmeasured target, unbuilt feature and known weakness,
a line and a reason each. Work lands with these open; a release has every feature and no known
data corruption or hang.

Features not built
------------------

=====================================  ========================================================
feature                                state and reason
=====================================  ========================================================
interrupt during FDIV/FSQRT            ``irq_fdiv`` takes interrupts at 48 request phases over
                                       two FDIVs and two FSQRTs (each take cancels one, which is
                                       replayed); it does not sweep every cycle of an iteration
layout                                 ``make pnr`` (sensor-hub, unit by unit) has routed 3
                                       of its 20 units (``od_rst_sync``, ``od_trap``,
                                       ``od_tcm_bank``; all met at WC and BC, no DRC)
                                       (doc/timing.rst, Layout); the other units did not run
                                       in the session (one flow at a time on a shared machine,
                                       about 1.5 hours for a 12,000-cell unit); the glue logic
                                       of ``od_core`` and ``od_dsp_top`` and the ITCM instances
                                       of ``od_tcm_bank`` and ``od_tcm_arb`` are in no unit
loop setup without refetch             LPSETUP still serializes and refetches its successor
                                       (see the FIR line below); the architecture's early,
                                       speculative loop-register write is not built
halfword-aligned packed loads          a packed 2x16 load must be word aligned; a load spanning
                                       both DTCM banks in one cycle and ``loop_fir_circ`` are not
                                       built
=====================================  ========================================================

Failing tests
-------------

Listed in ``dv/tests/known_failures.list``; they run in every ``make test``, are reported as known
failures and do not fail CI.

==================  =======  ==================================================================
test                config   reason
==================  =======  ==================================================================
ctrl_ipc            npu      table-driven control code (command sequencer with jump-table
                             dispatch and a table-driven state machine, gcc -O2): IPC 1.05,
                             target 1.1. 701 mispredicts in 21,003 cycles (jump-table JALRs
                             with a changing target, one BTB target per entry; data-dependent
                             byte compares) and 1,955 interlock cycles (descriptor load, index,
                             table load, JALR chain)
ctrl_ipc_asm        npu      the same work in assembly with threaded dispatch: IPC 1.02
                             (545 mispredicts in 14,653 cycles, 2,342 interlock cycles)
dbg_lb_lock         both     with loop-buffer lock mode on, lines fetched only on a wrong path
                             (the fall-through of mispredicted taken branches) are allocated
                             and locked: 8 (npu-control) and 5 (sensor-hub) locked lines hold
                             no committed instruction (the weakness listed below)
==================  =======  ==================================================================

Targets not met or not measured
-------------------------------

=================================================  ===========================================
target (requirements)                              state
=================================================  ===========================================
64-tap Q15 FIR: two MACs and >= 1.9 IPC in the     met in ``loop_fir`` (``make test``,
inner loop, no ITCM reads after the first          npu-control): 2.0 IPC in the inner loop,
iteration                                          0 ITCM reads after the first pass
interrupt entry <= 12 cycles, return <= 8          met (``make test``, interrupt monitor;
                                                   ``make dv-irq-latency``): entry 7 nominal,
                                                   worst 9 over the suite; the worst-case
                                                   program ``irq_latency`` 7; return worst 7.
                                                   The bound does not cover a request that
                                                   arrives while another entry or return
                                                   sequence is in progress (it waits for
                                                   it): worst seen 13 cycles, a request
                                                   arriving one or two cycles before an MRET
                                                   that tail-chains to an older candidate
                                                   (no late arrival in a chain). The +1/+2
                                                   cycle variations the trap page lists
                                                   (ITCM load or store drains at the vector
                                                   read) were not observed in any run
table-driven control code IPC >= 1.1               missed (``ctrl_ipc``, ``make test``,
                                                   npu-control): 1.05 (C, -O2), 1.02
                                                   (assembly); failing tests above
predicted-taken branch <= 1 bubble; mispredict     met (``perf_taken_branch``,
3 cycles                                           ``perf_mispredict``): 0 bubbles, 3 cycles;
                                                   a target straddling two lines costs 4
AXI slave during the FIR: >= 0.5 beats per cycle,  met (``fir_axi``, ``make test``,
core slowed <= 10 %                                npu-control): 0.661 to 0.683 beats per
                                                   cycle, the filter 0.02 % slower; streaming
                                                   full-strobe bursts only
400 MHz at the ASAP7 slow corner                   after synthesis only (ideal clocks, no
                                                   wires; ``make synth``, ``make synth
                                                   CFG=sensor``, doc/timing.rst): met on the
                                                   merged tree with the debug unit (its RTL
                                                   of 05:59 UTC on 2026-12-19, before the
                                                   last debug fixes), worst +256.7 ps
                                                   (npu-control), +201.1 ps (sensor-hub,
                                                   ``boot_addr_i`` into the fetch PC); the
                                                   debug clock +6144 ps at 10 ns; the landed
                                                   tree (``2dd0192``) in sensor-hub +379.1 ps
                                                   (``make synth CFG=sensor``; the W record
                                                   into the multiplier's E1 register enable),
                                                   npu-control not synthesized again; after
                                                   layout (``make pnr``, WC and BC, setup and
                                                   hold) only the units of doc/timing.rst,
                                                   Layout: ``od_rst_sync`` and ``od_trap``
                                                   met at WC and BC (``od_trap`` hold +0.6 ps
                                                   at BC), ``od_tcm_bank`` met with the 20 ps
                                                   hold margin (+13.6 ps at BC; -1.4 ps
                                                   without it); 17 units have no layout
sensor-hub netlist passes one top-level test and   met (``make gls``, Icarus 13.0, landed
leaves reset from X with every control output      tree): ``rv32i_alu`` passes on the netlist
known                                              in 1,075 cycles, every control output
                                                   known from the reset release on; zero-delay
                                                   simulation, one test
starvation guarantee: at most one lost core        the slave and debug are granted within
cycle in limit + 1, the slave granted within the   limit + 1 in every case (``axi_starve``,
limit, partial writes included                     ``dv/unit/tcm``), but a stream of
                                                   partial-strobe writes into a bank the core
                                                   reads in every cycle costs the core two
                                                   cycles in eleven, four with a debug partial
                                                   write contending at the same bank
                                                   (``pw_stream`` 0.182, ``pw_contest``
                                                   0.363 of the core's cycles in the TCM
                                                   unit bench). A read-modify-write needs two
                                                   cycles of a one-port macro without byte
                                                   writes; doc/tcm.rst shows that no
                                                   arbitration meets both figures there
CI with coverage, formal and mutants in half an    not measured whole: a clean-clone
hour                                               ``.ci/run`` of this tree's predecessor
                                                   finished lint, test, elab, formal and
                                                   coverage in 20.6 minutes and stopped at
                                                   four coverage bins since excluded; the
                                                   mutant stage alone (``make -j8 mutants``,
                                                   final tree) 12 min 18 s: 28 killed, 2
                                                   waived, 0 errors; together about 33
                                                   minutes, past the half hour
=================================================  ===========================================

Known weaknesses
----------------

* A mispredicted branch whose target is a 32-bit instruction starting in the last halfword of a
  fetch line costs four cycles instead of three (the second line needs one more fetch); a
  static, documented rule. The same holds for a handler whose first instruction straddles two
  lines (+1 on the interrupt entry). A data-side ITCM access that holds the bank also delays
  fetch.
* The BTB is direct-mapped with one branch per fetch line; two taken branches in one line share
  an entry. FENCE.I does not flush the BTB (stale entries cost a mispredict or a refetch).
* DIV and REM issue without a partner, by design (doc/core.rst gives the reason); the
  covergroup bin of a DIV in slot 1 can never be hit and is excluded from the cover-point check
  with that reason.
* Each LPSETUP costs its serialization plus a two-cycle refetch of its successor; the 64-tap FIR
  spends 0.87 cycles per tap over the whole filter (2.0 IPC in the inner loop).
* Lines fetched on a wrong path while loop-buffer lock mode is on are locked too (``dbg_lb_lock``
  fails); a locked line must be one the program executes. A wrong-path line takes a locked way
  until the next unlock.
* A tail chain is decided at the MRET with the candidate of that cycle; a higher request that
  arrives during the chain's vector read preempts only after the chained handler's first
  instruction has committed (see the entry-latency line above).
* The overflow trap overwrites ``mepc``, ``mcause`` and ``mstatus.MPP/MPIE`` of the interrupted
  handler like any exception (doc/trap.rst); a handler that reads them after a nested return may
  read cause 24.
* The shadow stack's spilled-entry counter saturating at 255 is not tested; the reference model's
  in-service check assumes software fills in the order it spilled.
* The retire port shows an instruction two cycles after it leaves W (the FPU results are filled
  into a registered retire stage); a tail-chaining MRET's record leaves three cycles after the
  MRET left W, when the vector word is known.
* ``mstatus.FS`` becomes Dirty on every committed FPU instruction, even one that changes no
  state (allowed by the privileged architecture); FPRs are not reset (software initialises them).
* A reader stalls one extra cycle when a younger FLW in E2 and an older FPU instruction in W write
  the same FPR.
* PMP: the vector-table read is not checked (the table is in the ITCM and the read is implicit);
  the loop-buffer case of the PMP tests relies on lock mode to hold the line; the refetch after a
  PMP CSR write is not observed directly; FLW/FSW under PMP and speculative-path fetch denials
  are not tested at the top level.
* The core-local register-port load request is not registered in the LSU: the PMP data check
  and the E2 kill sit on that path into the interrupt controller (doc/lsu.rst); it was not
  among the worst paths of any synthesis run.
* The hardware-loop unit testbench ties off the shadow-stack context and vector-rebuild ports;
  they are exercised by the top-level interrupt tests only.
* Starvation: the TCM reference model and bound checker of ``dv/unit/tcm`` were updated by the
  arbiter's designer; the condition by which ``od_axi_bank_probe`` counts a request as in the
  partial-write case (figure 7 of ``axi_starve``) was changed by the designer too, because the
  refusal it counted no longer happens. A core reset loses up to two merged words per bank
  (doc/tcm.rst). Forced cycles can come in bursts of up to four, which can add cycles to an
  interrupt entry under AXI or debug partial-write traffic into the ITCM (doc/irq.rst).
  ``dbg_mem_starve`` keeps the core on the bank in 85 % of the cycles only, so its debug reads
  never needed a forced cycle.
* Paths with the least margin after synthesis (doc/timing.rst): the W commit decision into the
  MAC clock-gate enable (time borrowed at the behavioural latch in the whole-design runs, which
  predate the clock-gate cell; +2051 ps at the cell's enable in ``make synth-unit UNIT=od_mac``),
  the address-register index fan-out into the DTCM address, the 64-bit counter carry chain.
* ``od_clk_gate`` maps to the platform's integrated clock-gate cell in synthesis only
  (``OD_ASAP7_CELLS``); the RTL benches simulate the latch-and-AND model, and the cell itself
  (the platform's cell model) only in the gate-level check (``make gls``, one test, zero delays);
  the ENA hold margin of the accumulator gate is +39 ps with ideal clocks (``make synth-unit
  UNIT=od_mac``).
* Synthesis removes the third macro column of each ITCM bank RAM (four ``fakeram7_256x32``,
  the bits above the 64 data bits kept for check bits), which nothing reads: the sensor-hub
  netlist has 24 macros, ``syn/sensor/macros.mk`` and ``make dv-macro-count`` count the 28 of
  the RTL (doc/timing.rst, Whole design). SECDED of the next release reads them.
* The gate-level check (``make gls``) runs one program with idle AXI, APB and interrupt inputs;
  it does not cover the AXI ports, debug or interrupts at gate level.
* Hold after layout: ``od_rst_sync`` and ``od_trap`` were routed with the flow's hold repair to
  zero margin (``od_trap`` +0.6 ps at BC, ``make pnr UNIT=od_trap``); the 20 ps margin of
  ``syn/common.mk`` was set after ``od_tcm_bank`` missed hold by 1.4 ps and has run on that
  unit only.
* ``make pnr`` unit by unit times each unit's ports against the 30 % block budget, not against
  the neighbouring units: a path that crosses units is timed only by ``make synth`` (ideal
  clocks, no wires).
* Without ``SYNTHESIS`` (assertions compiled), slang's extra warnings flag a redundant cast in
  an ``od_store_buffer`` assertion; CI lints with ``SYNTHESIS`` defined and does not see it.
* The elaboration check flattens the design before the loop check; an earlier version did not
  and passed a cross-module combinational loop that existed briefly in the work tree.
* Logic written more than once, to fold into shared cells: the carry-save reduction tree of
  ``od_mul``, ``od_mac_mul`` and ``od_fpu_csa_tree``; the iteration control of ``od_div`` and
  ``od_fdivsqrt``; the request queues of ``od_axi_slave_rd`` and ``od_axi_slave_wr`` (found by
  the ``duplicates`` tool, not yet reworked). Also the simulation backdoor of the macro tiles,
  written in both ``od_ram_1p`` and ``od_ram_1r1w`` (a function of ``od_macro_pkg`` could serve
  both), and the three fakeregfile models in ``dv/macros``, which differ only in name and depth
  (one parameterized model behind three named modules could serve them). The ``duplicates``
  tool also names, among the files added with the debug port, coverage and formal: the reset
  and first-cycle idiom of every ``dv/formal`` property module (about ten lines each), the
  bank-hammer code of ``dbg_mem_starve.S`` and ``axi_starve.S``, and the measured branch block
  of ``mut_btb_taken.S`` and ``perf_taken_branch.S`` (alike, not identical).
* Modules past about 600 lines without comments and blank lines, due for a split:
  ``od_core`` (1040, most of them port connections of its sub-units; the debug glue is its own
  ``od_core_dbg``), ``od_trap`` (677: the exception path, the interrupt sequencer and its CSRs),
  ``od_lsu`` (708); ``od_fetch`` is at 599.
* The AXI slave returns responses in order per direction across all IDs (legal, not the most
  concurrent choice).
* The retire record's extension-state fields (``xs_*``) carry the loop setup, ARWR and LBCTL
  writes as the W record holds them, not as the unit's register latched them; the loop-end
  count decrements are not in the record (checked through ``next_pc`` and later reads of the
  count). ``od_core_retire`` repeats the LBCTL operation codes of ``od_hwloop``. The bench lint's
  class-member waivers (``lint/tb.vlt``) match Verilator's message text.
* Reads of ``mcycle``, the event counters and the core-local registers other than ``INFO`` and
  ``MSIP`` are taken from the design by the scoreboard, not predicted by the reference model; the
  choice and timing of the interrupt source are checked by a cycle model of the controller run in
  lockstep, not by the reference model.
* ``make dv-ref-run`` (the model alone, not in CI) fails the ``irq_*`` programs and ``loop_lb``:
  without the design the model receives no interrupt and reads no event counter.
* The QEMU comparison covers user-level programs only (PCs, GPR and FPR writes, ``fcsr``); Spike
  is not served by any registry reachable here.
* The RAM macro models are cycle models written from the platform views' pins and Liberty
  functions; the fakeregfile write-mask polarity and read-during-write order are not given by
  the views (no fakeregfile is instantiated today). ``make test`` runs a subset of the suite on
  the macro build; the whole list ran once by hand.
* The test bench holds reset for four clock edges before loading the memories: the simulator
  starts flops at random values and applies an asynchronous reset only on a falling edge.
* The unit testbenches of the AXI slave, BIU, TCM arbiter, interrupt controller, hardware-loop
  unit, PMP, AGU, execute units, debug unit, trap unit and common cells were written by the
  units' designers (against models written from the units' pages). Top-level tests written from
  the specification by other engineers cover the interrupt path, PMP, the FPU, the debug port
  (``dbg_*``: the APB agent, the debug predictor on the model) and (``ind_*``) the AXI slave,
  BIU, hardware loops and AGU; the BIU's debug port is reached by ``dbg_mem`` only.
* Debug (doc/debug.rst): ``mcycle`` and the event counters count while the core is halted; a
  debug FPR write does not make ``mstatus.FS`` Dirty; fetch keeps filling its queue while halted
  (the resume redirect discards it); ``halted_o`` is delayed two cycles to agree with the retire
  port. The page does not say how run commands other than HALT are answered while the core is
  held in reset, so they are not tested (4 of 15 command-by-state bins empty), nor whether FP
  CSRs are reachable with ``mstatus.FS`` Off (the predictor accepts either). The latency bounds
  of the 7.31 ns tests are derived from the page's description of the round trip; at exactly
  400:100 the phase does not drift within a run. ``dbg_random`` writes GPRs with their own
  values and makes no memory writes or AXI accesses; the predictor accepts any of the causes
  that can start a halt and does not predict ``ERR_RESET``; a tail chain during a stepped MRET
  and breakpoints or watchpoints inside a handler are not tested; the loop-buffer comparison of
  ``dbg_loop_step`` is set by set at four points; the entry latency after a resume is measured
  from the fall of ``halted_o`` (possibly one cycle optimistic). FPR access without an FPU is
  not testable (both configurations have one). ``make dv-ref-run`` cannot run the debug
  programs (they wait for the debugger).
* Coverage (``make coverage``): the unit benches' coverage is not merged into the figures
  (``dv/unit/debug`` built by hand: 99.0 % of its line points, 95.9 % of branches); three
  ``od_lsu`` branches need E2 held in the cycle AXI load data arrive and may be unreachable;
  Verilator never counts a block that ends in ``return`` (such lines are excluded as
  unmeasurable); regular-expression exclusions that stop matching warn without failing.
* Formal (``make formal``): the AXI slave's request queues and the BIU write side's properties
  at 8 outstanding (both groups; PDR runs past the time limit there) are not proved; the bind files name BIU and interrupt-tree
  internals, so renaming one breaks the bench build.
* Mutants (``make mutants``): the control/data label of a line follows a naming rule (a few are
  debatable); all four debug rows are killed by the debug unit bench's ``regs`` test; no row
  runs in npu-control (sensor-hub has every drawn line); two rows are waived (m29, m30, reasons
  in the table), neither proved equivalent; the eqy path of ``run.sh`` has never run;
  ``draw.sh`` needs openssl (it is not part of CI).
