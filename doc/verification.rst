Verification environment
========================

The top level of the core complex is verified by a class-based SystemVerilog test bench run in
Verilator 5.052, which checks every retired instruction against the C++ reference model
(doc/refmodel.rst) over DPI, and by a second, independent comparison of base-ISA programs with
QEMU. Test programs are assembled with ``gcc-riscv64-unknown-elf``; extension instructions are
written through ``.insn``. The test plan (doc/testplan.rst) maps features to tests and cover
points. Unit test benches of the hardest units are described in doc/unit_tb.rst.

Everything builds into ``build/dv`` through ``dv/dv.mk``, included by the top Makefile.

Layout
------

=====================  =========================================================================
folder                 content
=====================  =========================================================================
``dv/sw``              ``crt0.S``, linker scripts (``od_npu.ld``, ``od_sensor.ld`` around the
                       common ``od_sections.ld``), ``od_dsp_asm.h`` (macros for every extension
                       instruction, CSR numbers), ``od_test.h`` (test macros),
                       ``od_pmp_test.h`` (PMP test handler and probe macros), ``od_dsp.h`` (C
                       view), ``elf2img.py`` (ELF to per-region memory images)
``dv/tb``              ``tb_top`` (clocks, resets, design, the bus agents' strobe, idle APB and
                       interrupt ports), the interfaces ``od_tb_if`` and ``od_tb_backdoor_if``,
                       ``tb_ref_only`` (model alone)
``dv/env``             the environment package ``od_env_pkg``, one class per file
``dv/tests``           test classes (``od_test_pkg``), ``tests.list``, the programs in
                       ``cases/``
``dv/gen``             ``od_gen.py``, the constrained-random instruction-stream generator
``dv/scripts``         suite rules from the test list, test runner, summary, QEMU comparison,
                       coverage report
``dv/ref``             the reference model (its own document)
=====================  =========================================================================

Environment architecture
------------------------

::

   tb_top
     clk (400 MHz), dbg_clk (100 MHz, 10.002 ns, drifting phase), rst_ni, dbg_rst_ni
     od_dsp_top dut  <-- APB held idle, irq_i = 0
     od_tb_if  (clocks, resets, boot address, hart ID, retire_o, status outputs, both AXI ports,
                the bus agents' strobe, the Y DTCM arbiter observation)
     od_tb_backdoor_if  (hierarchical access to the TCM bank RAM arrays)
     test = od_test_factory::create(+test=...)           od_test_program / od_test_reset
       od_env
         od_mem_image --------> design TCMs (od_tb_backdoor over od_tb_backdoor_if)
                     \--------> od_ref_adapter --> od_ref_pkg::od_ref_model (C++ over DPI)
         od_retire_monitor (samples retire_o every falling clock edge)
            |-- od_scoreboard  steps the model per record, compares, reports mismatches
            |-- od_coverage    covergroups sampled from the records
            |-- od_eot         tohost (end of test) and result (measured figures)
            \-- od_commit_log  per-instruction log for the QEMU comparison
         od_watchdog  (no retirement for +stall_cycles cycles, or past +max_cycles)
         od_test_status  (verdict shared by all components)
         od_axi_mst_agent --> axis_req_i / axis_rsp_o (driver, monitor, checker, scoreboard)
         od_axi_slv_agent --> axim_req_o / axim_rsp_i (memory model, responder, checker)
         od_axi_mbox  (program commands through mscratch)   od_axi_bank_probe  (Y arbiter)

Plain classes with constructors and explicit handles connect the components; the monitor calls
its listeners (``od_retire_listener``) for every record, ``rec[0]`` before ``rec[1]``, and once
per cycle after the group. No UVM-style factory, phases or configuration database are used.

The AXI agents are described in their own section below; until the BIU exists the design keeps
its master port idle and the AXI slave agent on it sees no transfer. The APB agent and the
interrupt agent are added when those ports are built; until then those ports are tied idle in
``tb_top``.

Program flow
------------

* ``crt0.S`` runs from the boot address: it clears all GPRs (the register file has no reset; the
  model and QEMU start from zero), sets ``sp`` to the top of X DTCM, clears ``.bss`` and
  ``.ybss``, calls ``main`` and passes its return value to ``od_finish``. It accesses no CSR.
* Memory map of the programs: text, read-only data and ``.idata`` (writable data) in ITCM from
  0x0, ``.tohost`` (the words ``tohost`` and ``result``), data, bss and stack (top of X DTCM) in
  X DTCM at 0x20000, ``.ydata``/``.ybss`` in Y DTCM at 0x30000. ``od_sensor.ld`` gives the
  sensor-hub sizes (8 KB, 4 KB, 4 KB); every program of the suite links in both.
* Programs that use the extension call ``OD_DSP_INIT`` first: the design does not reset datapath
  state (flags, GPR saturation flags, address registers), the model starts at zero.
  ``OD_MAC_INIT`` and ``OD_LOOP_INIT`` do the same for the accumulators and loop registers.
* ``elf2img.py`` writes ``PREFIX.itcm.hex``, ``PREFIX.xdtcm.hex`` and ``PREFIX.ydtcm.hex``
  (``$readmemh`` words relative to the region base); ``riscv64-unknown-elf-nm`` gives the
  addresses of ``tohost`` and ``result``, passed as ``+tohost=`` and ``+result=``.
* The test bench loads the same image into the design memories and into the model over the
  whole of every TCM (zero where the image is empty), so both start from identical memory. The
  design RAMs are written by hierarchical reference to the behavioural arrays of ``od_ram_1p``
  (``dut.g_itcm[b].u_bank.u_ram.mem`` and the X/Y equivalents; the bank and index mapping is
  commented in ``od_tb_backdoor_if.sv``, the only file that names design instances) and read
  back before the run.

End-of-test convention
----------------------

A program ends by storing ``(code << 1) | 1`` to ``tohost``: 1 is a pass, anything else a
failure with ``code`` (``OD_PASS`` / ``OD_FAIL(code)`` in ``od_test.h``, or main returning the
code). The test bench watches committed stores to that address in the retire records and ends
the test when one retires; the records of the same cycle are still compared. Every store to
``result`` is a measured figure: printed as ``RESULT name cfg #k = value`` and checked against
``+result_min``/``+result_max`` (all figures) or ``+resultK_min``/``+resultK_max`` (figure k).
A test with limits that stores fewer figures fails. After the tohost store, ``od_finish`` makes
the exit system call, which ends QEMU user-mode runs.

A test passes only when the simulator exits with 0 and prints ``TEST name cfg PASSED``: a crash,
an assertion, a missing file, a watchdog expiry, a scoreboard mismatch, a figure outside its
limits or a program failure code all fail it.

Comparison with the reference model
-----------------------------------

For every retired record the scoreboard calls ``od_ref_model::step()`` once and compares:

* always: ``pc``, ``raw`` (16-bit instructions in [15:0]), ``rvc``, ``pred_off``, ``trap``,
  ``intr_before``, every write enable (``gpr_we``, ``gpr2_we``, ``fpr_we``, the ``acc_we``
  mask, the ``ar_we`` bits, ``sflag_we``, ``csr_we``), both memory access kinds and ``next_pc``;
* under their enable: ``trap_cause`` and ``trap_tval`` (when either side traps), register
  indices and data, accumulator data (one or two values), address-register index and value,
  the static flag set, CSR number and value, memory address and size, store data masked to the
  access size, load data after extension.

A write to x0 counts as no write on both sides. Reads of cycle, mcycle and the event counters
(and their high halves) are not predictable: the scoreboard passes the value the design wrote to
the destination register as ``dut_csr_rdata``, and the model uses it only for those reads.
A mismatch prints every differing field, both records in full, and the eight instructions
retired before; the test stops at the first mismatch (``+max_errors=N`` to go on).

Interrupts, debug halts and imprecise bus errors are not modelled yet (``intr_before`` is always
0 in the model); they are handed to the model when the interrupt and debug agents exist.

Random initial state, reset and watchdog
----------------------------------------

The test bench is built with ``--x-assign unique --x-initial unique`` and every run uses
``+verilator+rand+reset+2`` with a seed fixed per test and configuration (CRC-32 of the names),
so every flop and RAM word starts random but each run is reproducible. The resets start inactive
and fall at 0.5 ns, before the first clock edge, so every asynchronously reset flop sees a
falling edge; they are held for 10 core cycles and released on a falling clock edge.

``od_test_reset`` asserts both resets in the middle of a cycle after ``+reset_at`` cycles while
instructions are in flight, reloads the memories, replaces the model and runs the program again
from the boot address to its end; it fails if the program had already finished.

The watchdog fails a test when no instruction retires for ``+stall_cycles`` (2000) cycles or
when it runs past ``+max_cycles`` (from the test list).

Assertions of the design are compiled in (``--assert``) and stop the simulation when they fail.

Coverage
--------

``od_coverage`` samples covergroups from the retire records (built with ``--coverage-user``;
each run writes ``NAME.cov.dat``): instruction class per slot (the slot inferred from the
steering rules), dual-issue pairings by unit group in both orders, register hazards by producer
(ALU, load, multiply or extract) and distance in retire groups (1, 2, 3) and for adjacent
instructions, address-register modes by direction and the dual load, pointer updates (linear,
modulo without wrap, wrap forward, wrap backward, bit-reversed), predication (static/dynamic,
each dynamic condition, true/false), control transfers (kind, taken, direction) and exception
causes. Only legal combinations are bins (Verilator ignores ``ignore_bins``). Verilator's
``get_coverage()`` returns 0, so the test prints its own bin counts and
``dv/scripts/cov_report.py`` adds up the coverage files of a run.

AXI agents
----------

Both AXI4 ports of ``od_dsp_top`` are connected to ``od_tb_if`` in ``tb_top`` (``axis_req`` /
``axis_rsp`` on the slave port, ``axim_req`` / ``axim_rsp`` on the master port); both agents run
in every test, and the suite's other tests leave the slave port idle. Every agent runs one
process per cycle: it drives after the falling clock edge and samples on ``smp``, a strobe
``tb_top`` raises 0.25 ns before each rising edge, so it sees exactly what the edge captures,
combinational responses included. Random choices are ``$urandom`` draws (``randomize()`` is too
slow here), so the fixed simulation seed of each test fixes its traffic.

================================  ==================================================================
class                             function
================================  ==================================================================
``od_axi_txn``                    one burst: AW/AR fields, beats, strobes, timing; beat addresses
                                  and byte lanes by the AXI4 formulas; legality and the expected
                                  SLVERR by doc/axi_slave.rst (size above 3, burst type 3, WRAP not
                                  2/4/8/16 beats or unaligned, FIXED above 16 beats, INCR across 4
                                  KB, bytes outside the TCMs or in two TCMs)
``od_axi_traffic``                a traffic profile and its generator: writes only into regions the
                                  program reserved, reads anywhere in the TCMs; INCR (up to 256
                                  beats), WRAP, FIXED, sizes 1 to 8 bytes, unaligned starts, strobes
                                  full, none, partial or outside the lanes, random, one or two IDs,
                                  exclusives, illegal bursts of eight kinds; valid delays, W ahead
                                  of AW, B and R back-pressure; a streaming setting (16-beat 64-bit
                                  INCR back to back, no delays) for throughput
``od_axi_mst_driver``             AW, W, AR, ``b_ready``, ``r_ready`` of the slave port; valid and
                                  payload held until ready; random payloads on idle channels
``od_axi_mst_monitor``            rebuilds bursts from the bus; WLAST and RLAST positions, B and R
                                  only for outstanding bursts, B after the last W beat, order per ID
                                  and across IDs (the slave answers in request order), at most
                                  ``Cfg.axis_outstanding`` bursts per direction; beat counts per TCM
``od_axi_scoreboard``             byte shadow of the three TCMs (image, committed program stores
                                  from the retire records, the agent's writes at their B); checks
                                  every B and R response and the R data on every beat's byte lanes;
                                  at the end compares every byte the program never stored to with
                                  the RAMs through the backdoor
``od_axi_checker``                per port and channel: valid never unknown, low in reset, held with
                                  an unchanged payload until ready
``od_axi_mst_agent``              the slave port's agent: issues bursts from the test or a profile;
                                  a burst waits while a burst of the other direction in flight
                                  overlaps it; checks that the slave's outputs do not change between
                                  clock edges (they are functions of registers)
``od_axi_slv_mem``                the master port's memory: sparse bytes, unwritten bytes a pattern
                                  of their address, error regions, random SLVERR injection,
                                  exclusive monitor per ID
``od_axi_slv_driver``             the master port's responder: random ready, B and R latency, gaps
                                  between R beats, responses reordered across IDs (order kept per
                                  ID); checks WLAST
``od_axi_slv_agent``              the master port's agent (memory, responder, checker)
``od_axi_mbox``, ``od_axi_cmd``   the program's commands to the test (below)
``od_axi_bank_probe``             observation of the Y DTCM arbiter: wait of every slave request per
                                  bank, forced cycles, busy banks, modulo-wrap collisions
================================  ==================================================================

Expected values. The agent never has a read in flight that overlaps one of its writes in flight,
so each byte a read returns has one expected value from the agent's side; writes apply in B
order, which the slave keeps in AW order (checked). A program store reaches its bank from the
store buffer at a time the ports do not show: a read that starts within 2,000 cycles of a
program store to one of its bytes may return the value before or after it. The agent writes only
regions the program reserved for it; the reference model does not see the agent's writes, so a
program access inside such a region is an error. A reset drops the bursts in flight; the bytes
of the writes among them are no longer checked until written again.

Program commands. A program talks to its test by writing ``mscratch``: the committed write is in
the retire record, so no memory address is needed and the model sees an ordinary CSR write.
``csr_wdata[7:0]`` is the command, ``[31:8]`` the argument: ``0x01`` REGION (a region reserved
for the agent, 256-byte aligned base), ``0x02`` SIZE (its size), ``0x10`` START / ``0x11`` STOP
(a traffic phase), ``0x20`` BEGIN / ``0x21`` END (a measured window), ``0x30`` FIGURES,
``0x40`` PHASE, ``0x41`` MODBASE / ``0x42`` MODCFG (the modulo walk of the Y pointer). Each
command is recorded with its retire cycle and the monitor's beat counts at that moment, so a
window's throughput is the difference of two snapshots over the cycles between the two commands.
The figures a test bench measures take their place in the result list at FIGURES: they are
numbered after the figures the program stored so far, printed as ``RESULT name cfg #k = value``
and checked against the same ``+resultK_min`` / ``+resultK_max`` limits.

Reserved regions. The programs put them in ``.ydata`` (2 KB, aligned to 2 KB, so that the region
ends at a 4 KB boundary in both configurations) and, for the error test, in ``.idata`` (4 KB of
ITCM from 0x1000); neither is cleared by ``crt0``.

Observation of the Y DTCM arbiter. ``tb_top`` connects the ports of ``u_ydtcm_arb``
(``core_req_i``, ``core_gnt_o``, ``slv_req_i``, ``slv_gnt_o``, ``bank_busy_i``, ``force_o``) to
``od_tb_if`` by hierarchical reference, read only; besides the backdoor interface this is the only
place that names design instances. The probe counts, for every slave request, the cycles it is
presented up to its grant, and whether a forced cycle found its bank busy with a held partial
write while it waited (doc/tcm.rst: such a request waits for the next forced cycle).

Tests of the slave port (test classes ``od_test_axi_*``, programs ``cases/axi_*.S``; limits in
the test list, figures in doc/testplan.rst):

* ``axi_slave_traffic``: two dual-load kernels reading Y DTCM on alternating banks, each timed
  with ``mcycle`` without and with traffic in one run: a stream at the FIR's rate (one dual load
  and one ADD16 per cycle, 2,048 dual loads) and a Q15 dot product (PKLL16/PKHH16 and MULH, no
  MAC instruction). Random traffic during a warm-up; then streaming writes, streaming reads and
  both. Figures: slowdowns (at most 10 %) and beats per cycle into Y DTCM (at least 0.5).
* ``axi_wrap_corner``: the requirements' corner case. Dual loads walk four modulo buffers in X
  and Y DTCM (6 words +4, 5 words +4, 8 words +8 in one bank, 6 words -4); each walk is run eleven
  times with the agent's bursts into the reserved region starting one cycle later each time. The
  probe counts the wrap cycles in which the slave requests the bank of the wrapping access and
  the forced cycles that held a wrapping dual load; the test fails unless every walk had a
  collision and the one-bank walk a forced cycle at a wrap.
* ``axi_slave_errors``: every kind of illegal and out-of-range burst as a write and a read, with
  their legal neighbours, SLVERR on every beat and the bytes of every illegal write read back
  unchanged; then 400 random bursts, 30 % of them illegal, with random timing.
* ``axi_starve``: the core reads one Y bank in every cycle; calibrated single-beat probes, then
  probes, streams with full strobes and streams with partial strobes under the hammering. The
  longest wait of a slave request must be at most 11 cycles, 22 in the partial-write case; a
  probe at most 10 cycles slower than with free banks; the core loses at most one cycle in 11.

Not covered yet: the master port (no BIU); resets during AXI traffic (the agents drop their
bursts and the scoreboard forgets the bytes, but no test asserts a reset under AXI traffic);
starvation limits other than the reset value (no register writes the limit); exclusive
responses of the slave agent's memory model are not exercised (the slave port answers exclusives
OKAY). Verilator is a 2-state simulator, so the unknown-value checks on valid and ready only act
in a 4-state simulator; the reset check catches a valid driven from an unreset flop.

Tests and the suite
-------------------

``dv/tests/tests.list`` lists every test: name, program (``cases/NAME.S`` or ``gen:SEED``),
configurations, cycle limit, flags and plusargs. ``dv_tests.py`` turns it into make rules; each
test writes ``build/dv/run/CFG/NAME.log`` and ``NAME.result``, and ``summary.py`` prints the
final line ``N passed, N failed``.

=====================  =========================================================================
target                 action
=====================  =========================================================================
``dv-sw``              build every program for both configurations
``dv-build CFG=``      verilate the test bench with the design (``rtl/*.f`` or ``RTL_FILES``)
``dv-test``            both test benches, every test of the list in parallel (``make -j``)
``dv-qemu``            QEMU comparison of the design's and the model's commit logs
``dv-qemu-ref``        the same for the model alone (needs no design)
``dv-ref-run``         every program on the model alone, which must reach its pass
``dv-cov``             covergroup bins hit over the coverage files of the last suite run
=====================  =========================================================================

Random instruction streams
--------------------------

``dv/gen/od_gen.py`` writes an assembly program for a seed name ``PROFILE_N``: the profile
selects the mix and the whole name fixes the seed. Profiles: ``alu_dense``, ``mem_alias``,
``branch_loops`` (user level, also compared with QEMU), ``dsp_mix``, ``dsp_mem``, ``exc_mix``,
``pmp_mix`` (below), and ``mac_mix``, ``hwloop_mix``, ``fp_mix`` for the units still to come.
Streams are dense in
register dependencies; loads and stores hit small windows of X DTCM, Y DTCM and ITCM so that
they alias; branches go forward over short runs, loops are counted (two deep) and always end;
address registers run inside modulo windows so that every mode, wrap included, stays inside its
buffer; exceptions are resumed after the faulting instruction by ``od_skip_handler``.

``pmp_mix`` (class ``GenPmp``, 32-bit code only) is a sequence of episodes (40 on npu-control,
16 on sensor-hub, whose 8 KiB ITCM holds no more): machine mode programs entries 1 to N-1 (N = 8
or 4, the configuration's ``pmp_regions``) with random modes (OFF, TOR with ordered, empty and
inverted bounds, NA4, NAPOT of 8 to 256 bytes, NAPOT of 2^32 and of the whole space) and random
permissions (R = 0 with W = 1 included) over four 256-byte data windows (X DTCM, Y DTCM, ITCM
data, AXI space at ``0x8000_0000``, initialized by the program so that every byte read is
defined) and a block of four small functions in the ITCM; entry 0 stays TOR over the code with R
X. The episode then runs 8 to 24 accesses in user mode (70 %) or machine mode: loads and stores
of every size at and around the bounds of the episode's regions (10 % misaligned),
address-register loads and stores, dual loads and calls into the functions. The stream's handler
resumes after a faulting instruction, at ``ra`` after a fetch fault, and in machine mode after
the ECALL that ends a user episode. The last episode locks about half of its window entries.
Expected values come from the reference model only (the scoreboard); the stream makes no checks
of its own.

QEMU comparison
---------------

Spike is not served by the package registries reachable here; QEMU is (Debian ``qemu-user``),
and is used as the independent instruction-set simulator. This QEMU (10.0) ships no TCG plugins;
the per-instruction log comes from user mode: ``qemu-riscv32 -B 0x10000000 -one-insn-per-tb -d
nochain,cpu``, which prints the PC and all GPRs before every instruction (``-B`` moves the guest
base so that the program can sit at address 0). The programs run unchanged: crt0 uses no CSR
and ``od_finish`` ends with the exit system call.

Compared by ``dv/scripts/qemu_cmp.py``, from the first instruction to the tohost store:

* the PC of every instruction (same sequence);
* every GPR write in the commit log: QEMU's state after the instruction holds the same value;
* every GPR whose value QEMU saw change: the commit log wrote it.

Not compared: memory contents and store data (user mode logs none), CSRs, anything after the
tohost store, and the initial ``sp`` (QEMU starts with its own stack pointer; crt0 overwrites
it). Only user-level base-ISA programs take part (flag ``qemu`` in the test list): QEMU user mode
has no machine mode, no custom instructions or CSRs, and handles misaligned accesses instead of
trapping. The F extension joins when the FPU is built (``qemu-riscv32 -cpu`` with F).

PMP tests
---------

The directed PMP programs (``dv/tests/cases/pmp_*.S``, doc/testplan.rst, PMP) use
``od_pmp_test.h``: a handler that records ``mcause``, ``mtval`` and ``mepc`` in s10, s9 and s8 and
resumes at s11, keeping the privilege of the trapping instruction (an ECALL from user mode returns
to machine mode, which is how a program leaves user mode; a trap with s11 = 0 ends the test with a
failure), and probe macros that run one instruction and check that it completed or trapped with
a given cause and ``mtval``. The expected causes, ``mtval`` values and read-back values in the
programs are worked by hand from doc/pmp.rst; in addition the scoreboard compares every retired
instruction, its trap cause and ``mtval`` and every CSR write's stored value with the reference
model, which has its own PMP (doc/refmodel.rst). Locks hold until reset, so ``pmp_lock`` uses each
entry once and runs the refetch case last.

The programs' own checks were tried against planted faults: a copy of the model's PMP file with
one fault each (lock of a TOR entry's lower bound ignored, R = 0 / W = 1 kept, NAPOT regions half
their size, locked entries not applied to machine mode, highest instead of lowest entry deciding,
user mode allowed without a match, a partial match allowed), the model alone
(``tb_ref_only``, npu-control) running ``pmp_csr``, ``pmp_match``, ``pmp_data``, ``pmp_fetch``,
``pmp_lock`` and ``umode``. Every fault failed at least one program except the partial match,
which no access of at most 4 aligned bytes can reach with the 4-byte grain.

What was run
------------

The programs, the generator, ``dv-ref-run`` (every program on the model alone), ``dv-qemu``
(design and model against QEMU) and ``dv-test`` (the whole suite in both configurations against
the design in the tree) were run on the build machine with the targets above. The suite's own
summary line and the per-test logs in ``build/dv/run`` are the record of a run; tests that fail
stay in the suite and are listed in the README's known issues with their first mismatch.
