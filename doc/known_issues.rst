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
BIU write-error capture register       the BIU captures write errors and drives ``bus_err_o``,
                                       but the capture register is not memory-mapped (the
                                       core-local decoder is not built) and no top-level test
                                       injects AXI errors (the reference model has no
                                       bus-error hook)
interrupt controller, machine timer,   built as units with a unit testbench (``dv/unit/irq``),
software interrupt                     not at the top level: no interrupt is ever taken,
                                       ``irq_i`` is unused, the core-local region faults on
                                       every access
shadow stack, interrupt entry and      not built (depend on the interrupt controller)
return timing, tail-chaining,
priority morphing at the top
FPU (F extension)                      built as a unit (``rtl/fpu``), not in the pipeline: F
                                       instructions are illegal and ``misa`` has no F; the
                                       reference model implements F; ``mstatus.FS`` is not
                                       implemented in the model (reads 0) while the FPU page
                                       proposes reading Dirty: to settle at integration
PMP                                    built as a unit (``rtl/trap/od_pmp.sv``,
                                       ``dv/unit/pmp``), not in the pipeline: ``pmpcfg`` and
                                       ``pmpaddr`` are illegal, no access is checked; its unit
                                       testbench was written by its designer (the rule asks
                                       for another engineer)
debug unit (APB)                       built as a unit (``rtl/debug``, ``dv/unit/debug``,
                                       testbench by its designer), not at the top level: APB
                                       answers every access with PSLVERR; ``halted_o`` is 0
starvation-limit register              the TCM arbiters keep the reset limit (10); no CSR or
                                       memory-mapped register writes it yet
=====================================  ========================================================

Failing tests
-------------

None today. Tests that fail are listed here and in ``dv/tests/known_failures.list``; they run in
every ``make test``, are reported as known failures and do not fail CI.

Targets not met or not measured
-------------------------------

=================================================  ===========================================
target (requirements)                              state
=================================================  ===========================================
64-tap Q15 FIR: two MACs and >= 1.9 IPC in the     met in ``loop_fir`` (``make test``,
inner loop, no ITCM reads after the first          npu-control): 2.0 IPC in the inner loop,
iteration                                          0 ITCM reads after the first pass
interrupt entry <= 12 cycles, return <= 8          not measured: no interrupt controller in
                                                   the pipeline
table-driven control code IPC >= 1.1               not measured: no such program yet
predicted-taken branch <= 1 bubble; mispredict     met (``perf_taken_branch``,
3 cycles                                           ``perf_mispredict``): 0 bubbles, 3 cycles
AXI slave during the FIR: >= 0.5 beats per cycle,  met beside a dual-load stream at the FIR's
core slowed <= 10 %                                rate (``axi_slave_traffic``, ``make
                                                   test``): 0.535 beats per cycle, no core
                                                   slowdown; not measured with the MAC FIR
                                                   program itself
400 MHz at the ASAP7 slow corner                   after synthesis only (ideal clocks, no
                                                   wires; ``make synth``): both configurations
                                                   meet, with 0 ps at a MAC clock-gate latch
                                                   (time borrowed) and +324 ps (npu-control),
                                                   +280 ps (sensor-hub) on data pins; the FPU,
                                                   interrupt controller, PMP and debug unit are
                                                   timed only as units; no layout (``make
                                                   pnr``) of the design run; doc/timing.rst
coverage, formal, mutants in CI                    not in CI: they join once every unit runs
                                                   at the top level (the FIFO and arbiter
                                                   proofs exist in ``dv/formal/common``)
=================================================  ===========================================

Known weaknesses
----------------

* A mispredicted branch whose target is a 32-bit instruction starting in the last halfword of a
  fetch line costs four cycles instead of three (the second line needs one more fetch); a static,
  documented rule. A data-side ITCM access that holds the bank also delays fetch.
* The BTB is direct-mapped with one branch per fetch line; two taken branches in one line share
  an entry. FENCE.I does not flush the BTB (stale entries cost a mispredict or a refetch).
* DIV and REM issue without a partner.
* Each LPSETUP costs its serialization plus a two-cycle refetch of its successor; the 64-tap FIR
  spends 0.87 cycles per tap over the whole filter (2.0 IPC in the inner loop).
* Lines fetched on a wrong path while loop-buffer lock mode is on are locked too.
* Interrupts inside a loop body are not exercised (no interrupt at the top level yet); the
  loop buffer's debug read port is tied off until the debug unit is integrated.
* Paths with the least margin after synthesis (doc/timing.rst): the W commit decision into
  the MAC clock-gate enable, the loop-buffer F2 allocation into its clock gate, the
  address-register index fan-out into the DTCM address, and the 64-bit counter carry chain.
* Without ``SYNTHESIS`` (assertions compiled), slang's extra warnings flag a redundant cast in
  an ``od_store_buffer`` assertion; CI lints with ``SYNTHESIS`` defined and does not see it.
* ``syn/sensor/macros.mk`` describes 8 fakeram7_256x32 instances for the sensor-hub DTCMs, while
  a Yosys elaboration of the macro build instantiates 12; the comment or the tiling is to be
  rechecked against the synthesis netlist.
* The elaboration check flattens the design before the loop check; an earlier version did not
  and passed a cross-module combinational loop that existed briefly in the work tree.
* Logic written more than once, to fold into shared cells: the carry-save reduction tree of
  ``od_mul``, ``od_mac_mul`` and ``od_fpu_csa_tree``; the iteration control of ``od_div`` and
  ``od_fdivsqrt``; the request queues of
  ``od_axi_slave_rd`` and ``od_axi_slave_wr`` (found by the ``duplicates`` tool, not yet
  reworked).
* ``od_core`` and ``od_fetch`` are near or past 600 lines (mostly port connections in
  ``od_core``); splitting them is due.
* The AXI slave returns responses in order per direction across all IDs (legal, not the most
  concurrent choice).
* An AXI-slave request to a bank that is finishing a partial write in a forced cycle waits past
  the eleventh cycle; the debug requester has no starvation guarantee.
* The retire record has no field for ARWR writes of the modifier, base and length registers,
  for LPSETUP's loop registers or for LBCTL; the scoreboard does not check those writes directly
  (later reads of the state do).
* Reads of ``mcycle`` and the event counters are taken from the design by the scoreboard, not
  predicted by the reference model.
* The QEMU comparison covers user-level base-ISA programs only (PCs and GPR writes); Spike is not
  served by any registry reachable here.
* The RAM wrappers' macro connections are elaborated but not simulated; the fakeregfile
  write-mask polarity and read-during-write behaviour are taken from the pin names.
* The test bench holds reset for four clock edges before loading the memories: the simulator
  starts flops at random values and applies an asynchronous reset only on a falling edge.
* The unit testbenches of the AXI slave, BIU, interrupt controller, hardware-loop unit, PMP,
  AGU, execute units, debug unit and common cells were written by the units' designers (against models
  written from the units' pages); the rule asks for another engineer. The top-level suite and
  the align, TCM, MAC, loop-buffer and FPU testbenches are independent.
* The test bench itself is not lint-clean under Verilator ``-Wall`` (class-member warnings).
