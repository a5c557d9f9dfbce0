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
instruction cache (next release):      in ``od_dsp_top`` in both configurations
cached line pairs                      (doc/icache.rst, Integration in od_dsp_top), but fetch
                                       never pairs a cached line: a cached 32-bit instruction
                                       at the last halfword of a fetch line waits for the next
                                       line, so a redirect to it costs one cycle more than the
                                       page's summary figures (3-cycle mispredict, 0-bubble
                                       taken branch) and a handler in a locked way starting so
                                       enters one cycle later. Reason: the second line of an
                                       ITCM pair is PMP-checked by the F1 check of the next
                                       cycle, which only holds for a line written in F2; a
                                       cached pair answered after F2 (a miss) needs its own
                                       check of the second line, not built. The unit's pair
                                       path is unused at the top level
instruction cache: loop buffer         the loop buffer allocates ITCM lines only: a loop in
                                       cached code is fetched from the cache on every pass
                                       (hits at one line per cycle) and loop-buffer locking
                                       does not apply to it. Reason: allocation takes the bank
                                       data of the F2 line; a cached line's data comes with the
                                       cache's answer (after F2 on a miss), and a buffer hit
                                       would have to suppress the cache request, not built
instruction cache: verification        the 15 ``ic_*`` tests of doc/testplan.rst, Instruction
                                       cache, pass in both configurations except
                                       ``ic_hit_pair`` (failing tests below): npu-control 14 of
                                       15, sensor-hub 14 of 15 (``make test`` of ``a1ce784``);
                                       they cover the CSRs and core-local registers, hits at the
                                       ITCM's timing, the miss cost ``L + 3`` at ``L`` = 10 and
                                       20, the non-cacheable window, way locking and the lock
                                       masks 10 and 11, the allocation mask, ``odicpf`` and
                                       next-line prefetch, parity injection, refill errors, the
                                       event counters, the debug window (0x3400 to 0x3414), a
                                       debug write's invalidation and the interrupt bound for a
                                       handler in a locked way, also over uncached interrupted
                                       code (``ic_irq_uncached``). The cache is in formal, mutants
                                       and coverage: proofs of ``od_icache_port`` (owner, beat
                                       count, routing) and of ``od_icache_ctrl``'s request
                                       queue (``dv/formal/icache``, 8 tasks, pass), their
                                       checkers bound into every top-level test; mutant rows
                                       m33 and m34 (``rtl/icache``, killed by the unit bench);
                                       the covergroups of ``od_ic_coverage`` (26 bins, every
                                       one hit by the ``ic_*`` runs of each configuration). Not
                                       run at the top level: a parity error in a locked way,
                                       the prefetch's parity clearing, the cache under
                                       AXI-slave or debug traffic and random code from AXI
                                       space; no proof of the fill buffers, replacement or
                                       arrays; the reference model takes the cache's status
                                       values from the design (doc/refmodel.rst)
instruction trace encoder (next        RTL built (``rtl/trace``, in ``od_dsp_top``); checked by
release): verification                 the trace checker (decoder from doc/trace.rst, port
                                       agent, comparison with the retire stream;
                                       doc/verification.rst) in 41 ``trc_*`` tests: all pass,
                                       npu-control 40 of 40, sensor-hub 37 of 37 (``make
                                       test`` of ``0ceae9d``); the reference model maps the
                                       trace registers and the RAM window; the packer is proved
                                       (``dv/formal/trace``), mutant rows m31 and m32 are
                                       killed by ``trc_*`` tests, and the unit is in the
                                       coverage figures; the RAM fills
                                       in stop-when-full mode only in sensor-hub
                                       (``trc_ram_stop``: 3,616 bytes of the 8 KB RAM in
                                       npu-control)
trace: hardware-loop back edges        design decision against the architecture text (which
                                       lists loop back edges among the branch map's bits): the
                                       LCTX packet carries the committed loop registers at every
                                       change other than a loop's own decrement, so back edges
                                       and fall-throughs follow from the program and cost no
                                       map bit; open to reversal (doc/trace.rst, BMAP)
layout                                 ``make pnr`` (sensor-hub, unit by unit) does not pass:
                                       of the 38 units of ``SYN_PNR_UNITS`` (``od_lsu`` and
                                       ``od_trace`` as their sub-modules), 32 are routed with
                                       no DRC and setup and hold met at WC and BC on their
                                       current RTL; six have no finished layout of their
                                       current RTL (every run shared the machine with other
                                       flows, syntheses and a CI run): ``od_icache`` (its
                                       earlier RTL failed by -63.0 ps; the mended RTL, +384.1
                                       ps after synthesis, was stopped in detailed routing in
                                       two runs), ``od_trace_ev`` (three runs: two killed by
                                       the out-of-memory handler, one stopped in detailed
                                       routing), ``od_core_wb`` (stopped in detailed routing),
                                       and ``od_agu``, ``od_core_ex`` and ``od_core_id``, whose
                                       port paths were mended in this tree (at least +116.5 ps
                                       after synthesis; one run each of the first two did not
                                       end, ``od_core_id`` was not run); the glue between the
                                       units is in no layout (doc/timing.rst, Layout)
=====================================  ========================================================

Failing tests
-------------

Listed in ``dv/tests/known_failures.list``; they run in every ``make test``, are reported as known
failures and do not fail CI.

====================  =======  ==================================================================
test                  config   reason
====================  =======  ==================================================================
ctrl_ipc_asm          npu      table-driven control code in assembly with threaded dispatch: IPC
                               1.07, target 1.1 (``make test``): 410 mispredicts in 14,168 cycles
                               and 2,342 interlock cycles (load, index, table load, jump chains).
                               The decoder's dispatch mispredicts most: its target follows from a
                               class-table load and no branch, so the path history tells only the
                               state, not the input class; 1.1 needs fewer interlock cycles as
                               well
ic_hit_pair           npu,     cached line pairs are not built (Features not built): a loop
                      sensor   body whose first instruction is a 32-bit instruction at the last
                               halfword of a cached fetch line is slower than from the ITCM:
                               cached - ITCM 1 (npu-control) and 2 (sensor-hub), the page's
                               figure 0 (doc/icache.rst, Summary); the later cached pass 0
====================  =======  ==================================================================

Instruction-cache unit bench
----------------------------

``dv/unit/icache`` (written from doc/icache.rst, independently of the RTL; its run
is about 3.5 minutes). Run of this tree (both configurations, ``bash dv/unit/icache/run.sh``):
82 passed, 0 failed (41 seeds each, the next-line prefetch seeds ``nlpf_busy``, ``nlpf_held`` and
``nlpf_free`` and the invalidation of a line held in a fill buffer, ``invl_lfb``, included), the
``timing`` figures met. The bench's quiesce waits for every request
to be answered as well as for an idle bus and ``FILLBUSY`` and ``PFBUSY`` at 0.

Open points of the unit:

* A second ``odicpf`` while a prefetch burst is already on ``fill_req_o`` cannot replace it
  without breaking "held until taken" (doc/icache.rst, Interfaces): the held burst goes first
  and the second address follows (two bursts), as the page says.
* ``dbg_rd_i`` drives the slot select and the RAM address in its own cycle: the page requires it
  to come from registers at its source; in ``od_dsp_top`` it does (``od_dbg_access``'s state and
  ``IC_SEL``). The debug write's grant (``dbg_wr_i``) is registered inside the unit.

Reading of the page that the bench applies (not design failures): a pair with one part from the
arrays and one from a fill buffer answers in its beat's cycle or the next (the NEW/LOOK rounds
of the lookup; the page's "looks up every cycle" cannot hold with the rounds); a kill in a
miss's L2 cycle is not driven (the page does not say whether the fill starts).

Instruction cache at the top level
----------------------------------

Run of ``847de9a`` (the cache wired into ``od_dsp_top``), both configurations built with
``DV_JOBS=2``; each program compared with the same program on the tree before the cache was
wired in (cycle counts of the ``SUMMARY`` line); not repeated on this tree, whose ``make test``
of ``a1ce784`` passes them against their own limits:
npu-control 26 tests (``rv32i_alu``, ``loop_fir``, ``irq_latency``, ``csr_basic``, ``umode``,
``axi_ldst``, ``ind_biu``, ``ind_biu_slow``, ``ind_biu_fast``, ``ind_biu_reset``,
``ind_biu_ifault``, ``ind_biu_reset_wr``, ``ind_hwloop``, ``ind_hwloop_axi_slow``, ``pmp_fetch``,
``pmp_irq``, ``cov_ifetch_region``, ``cov_counter_write``, ``dbg_err``, ``dbg_mem``, ``dbg_regs``,
``dbg_lb_inspect``, ``irq_regs``, ``ecc_axi``, ``exceptions``, ``fir_axi``) and sensor-hub 25 (the
same without ``loop_fir``, ``fir_axi_sensor`` for ``fir_axi``) pass with the same cycle counts:
with the cache disabled, uncached fetch has the first release's timing. The ``ic_*`` tests
enable the cache (Features not built, instruction cache: verification). The unit benches
``irq``, ``debug``, ``icache``, ``icache_smoke``, ``pmp``, ``trap``, ``biu`` and ``tcm`` pass;
the BIU read-side proofs ``rd_out1`` to ``rd_out8`` pass with the line-fill environment.

Targets not met or not measured
-------------------------------

=================================================  ===========================================
target (requirements)                              state
=================================================  ===========================================
64-tap Q15 FIR: two MACs and >= 1.9 IPC in the     met in ``loop_fir`` (``make test``,
inner loop, no ITCM reads after the first          npu-control): 2.0 IPC in the inner loop,
iteration                                          0 ITCM reads after the first pass
the whole 64-tap FIR over 256 samples at most      met in ``loop_fir`` (``make test``,
0.65 cycles per tap                                npu-control): 0.60 (result #3, 9,743
                                                   cycles, 38 per output)
interrupt entry <= 12 cycles, return <= 8          met in every measured entry (``make test``,
                                                   interrupt monitor, every entry held to 12,
                                                   those during another sequence included;
                                                   ``make dv-irq-latency``): entry 7 nominal;
                                                   the worst-case program ``irq_latency`` 7;
                                                   the sweeps ``irq_sweep_entry``,
                                                   ``irq_sweep_first``, ``irq_sweep_ret``,
                                                   ``irq_sweep_div`` pass at every request
                                                   phase; return worst 6, tail chain 8.
                                                   ``irq_sweep_chain`` passes at every phase in
                                                   both configurations (213 entries and 10 by a
                                                   tail chain, 4 of them late arrivals into the
                                                   chain, worst 8; tail chains 8, returns 6).
                                                   The +1/+2 cycle
                                                   variations the trap page lists (ITCM load
                                                   or store drains at the vector read) were
                                                   not observed in any run
table-driven control code IPC >= 1.1               met by ``ctrl_ipc`` (C, -O2; ``make
                                                   test``, npu-control): 1.10, 22,121
                                                   instructions in 20,087 cycles (the limit
                                                   allows 20,110), 421 mispredicts, 1,959
                                                   interlock cycles; missed by the assembly
                                                   version ``ctrl_ipc_asm``: 1.07 (failing
                                                   tests above)
predicted-taken branch <= 1 bubble; mispredict     met (``perf_taken_branch``,
3 cycles                                           ``perf_mispredict``,
                                                   ``perf_mispredict_align``, both
                                                   configurations): 0 bubbles, 3 cycles at
                                                   every target alignment, branch kind and
                                                   source (ITCM, loop buffer; line pairs,
                                                   doc/fetch.rst)
AXI slave during the FIR: >= 0.5 beats per cycle,  met (``fir_axi``, ``make test``,
core slowed <= 10 %                                npu-control): 0.530 to 0.553 beats per
                                                   cycle, the filter not slower (9,743
                                                   cycles in every window); streaming
                                                   full-strobe bursts only
the same FIR with its delay line as a modulo       met in ``loop_fir_circ`` and
buffer (halfword-aligned packed loads): two MACs,  ``fir_circ_axi`` (npu-control,
>= 1.9 IPC, no ITCM reads after the first          ``make test``): 2.0 IPC and 2.0 MACs per
iteration; AXI slave >= 0.5 beats per cycle,       cycle in the inner loop, 0 ITCM reads,
core slowed <= 10 %                                at least 0.5 beats per cycle in every
                                                   window, no slowdown (figures: README,
                                                   Measured results). A design that faults
                                                   halfword-aligned DTCM loads fails both
                                                   tests and ``dsp_ld32``
400 MHz at the ASAP7 slow corner                   not shown. After synthesis (ideal clocks,
                                                   no wires) ``make synth`` of ``0ceae9d``
                                                   (the RTL of this tree) meets it in both
                                                   configurations: sensor-hub +186.6 ps (the
                                                   hardware-loop state of fetch into the
                                                   cache's data-array macro address),
                                                   npu-control +318.3 ps (the E2
                                                   address-register write select of ``od_agu``
                                                   into the Y DTCM macro write data). After
                                                   layout (``make pnr``) 32 of the 38 units
                                                   meet it at WC and BC; six have no finished
                                                   layout of their current RTL
                                                   (doc/timing.rst, Whole design and Layout)
sensor-hub netlist passes one top-level test and   met (``make gls``, Icarus 13.0, netlist of
leaves reset from X with every control output      ``0ceae9d``, the current RTL):
known                                              ``rv32i_alu`` passes in 1,074 cycles, every
                                                   control output known from the reset release
                                                   on; zero-delay simulation, one test
starvation guarantee: at most one lost core        the slave is granted within limit + 1 in
cycle in limit + 1, the slave granted within the   every case, debug with a limit of at least
limit, partial writes included                     5 (within 6 cycles below: its request
                                                   enters the arbitration from a register a
                                                   cycle after its presentation; proved,
                                                   ``axi_starve``, ``dv/unit/tcm``), but a
                                                   stream of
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
CI with coverage, formal and mutants in half an    missed: the clean-clone ``.ci/run`` of
hour                                               ``a1ce784`` with an empty HOME took 35
                                                   minutes beside two layout flows and a
                                                   synthesis on 8 cores, and passed (README,
                                                   Measured results); no run on a machine
                                                   without other load
complex FIR inner loop: one complex MAC per        met in ``cfir`` (``make test``,
cycle at >= 1.9 IPC, no ITCM reads after the       npu-control): inner loop IPC 2.00, 1.00
first pass (next release)                          complex MAC per cycle, 0 ITCM reads for
                                                   outputs 5 to 128 (4,619 cycles in all)
BF16 dot product with four accumulators: two       met in ``bf16_dot`` (``make test``,
BF16 MACs per cycle in the inner loop (next        npu-control): 2.00 BF16 MACs per cycle,
release)                                           IPC 2.00 (138 cycles for 256 elements)
starvation guarantee, proved (``make formal``,     met: both tasks pass by k-induction of depth
``od_tcm_arb_dtcm_bound_sensor``,                  4 with the checker's lemmas (the arbiter's
``od_tcm_arb_itcm_bound_sensor``)                  wait counters equal the checker's waits
                                                   saturated at the limit; wait plus need within
                                                   the bound), with the scrub rule of doc/tcm.rst
                                                   and the RAM seen as a free read word
                                                   (``od_ram_1p_free.sv``); sensor-hub sizes only
                                                   (doc/verification.rst, Formal)
=================================================  ===========================================

Known weaknesses
----------------

* Retire record ``taken``: the reference model does not fill it and the scoreboard does not
  compare it; the trace checker checks it only through the decoded trace.
* Trace encoder: a late retire record (a committed CSR write, a tail-chaining MRET: they leave
  W's retire register one cycle later than their commit) that is preceded by a SYNC in its own
  cycle gets loop registers sampled after its commit: when such a record is the last instruction
  of an active loop body, the LCTX of that SYNC already shows its decrement and a decoder that
  starts there counts one iteration less. A decoder already synchronized is not affected (the
  LCTX after the CSR instruction corrects the state).
* Trace encoder: 48,288 cells in npu-control (``make synth-unit UNIT=od_trace CFG=npu``,
  +1410.9 ps): the two event queues are flops (16 x 245 bits plus 16 x 192 bits of loop
  context) with their read multiplexers, most of the unit (sensor-hub 47,992 cells, +1426 ps);
  ``make pnr`` lays it out as its sub-modules, of which ``od_trace_in`` and ``od_trace_ev``
  have not run (doc/timing.rst, Layout).
* Trace encoder: the cycle a trace RAM read by software takes the RAM port delays the sink by a
  cycle, and the RAM window data reach the LSU's register response straight from the RAM output
  (through the half-word select and ``od_irq_regs``' response multiplexer), a path timed after
  synthesis only (``make synth`` of ``07b5a5d``, within the register-to-register slack of each
  configuration), not after layout.
* Trace encoder, stall mode: the issue hold is ORed into ``od_core``'s ``dbg_issue_block_i``;
  while it holds no instruction issues, an interrupt handler's included, so the interrupt bound
  does not hold in stall mode (doc/trace.rst, Stall mode); how the hold meets a debug halt or
  single step has not been run.

* Line pairs (doc/fetch.rst): a control transfer whose last parcel is halfword 0 of the second
  line of a pair is not predicted when reached through the pair (there is one BTB read port); a
  taken one costs a mispredict. An armed loop end at that parcel prevents the pair, so a redirect
  or back edge to a 32-bit last instruction of a loop body at a line's last halfword still costs
  one cycle more. The second line's PMP check is the combinational F1 check of the next cycle
  feeding the fetch-queue write (``make synth CFG=sensor``, tree ``a085876``: the PMP entries
  into the align unit's registers +823.9 ps, the F1 PC through the fetch check +708.6 ps;
  doc/timing.rst). The second line is
  read again by the next fetch (one more bank read unless the loop buffer holds it). The unit
  benches of the align unit and the loop buffer tie the pair inputs off; pairs are exercised at
  the top level only. A data-side ITCM access that holds the bank also delays fetch (a pair as a
  single line).
* A 32-bit DTCM load whose modulo wrap puts its upper halfword in another word of the bank of
  its lower halfword (the last halfword of a buffer whose end and base agree in address bit 2,
  for example a word-aligned buffer of 12 bytes) costs one E2 cycle for the second read: a
  single-port bank cannot read two words in one cycle. Buffers whose length is a multiple of 8
  bytes (word-aligned base) never pay it (instruction-set page, 32-bit loads in the DTCMs).
* A halfword-aligned 32-bit load holds both banks of its DTCM, so the AXI slave gets no slot of
  that DTCM in that cycle outside forced slots; the 0.5 beats per cycle of ``fir_axi`` assume a
  FIR whose Y loads are word aligned (one bank per cycle). A FIR reading Y at halfword-aligned
  addresses every cycle leaves the slave only its forced slots (one in limit + 1).
* The TCM unit bench (``dv/unit/tcm``) drives the DTCM arbiter's per-bank core port with one
  bank per cycle: its reference model has one core request, so a core cycle holding both banks
  is checked only at the top level.
* The PMP page's timing figures (``make synth-unit UNIT=od_core CFG=npu``) were measured with
  two data check ports; with the four data check ports the unit was not timed alone again; the
  whole design is (``make synth`` of ``07b5a5d``, both configurations, doc/timing.rst).
* No cover point of ``od_coverage`` records a 32-bit load's halfword alignment, a wrap inside
  the access or a second read; ``dsp_ld32`` reaches each case by construction.
* Front-end timing tests (doc/testplan.rst, Front-end timing): ``od_coverage`` has no bins for
  the halfword of a redirect target, the handler alignment or the loop-setup distance (the
  figures stand for them); the mispredict figures follow the target with a dependency chain, so
  the pairing of the first bundles after a target is not measured; the loop-buffer blocks of
  ``perf_mispredict_align`` accept up to 15 ITCM reads over their 16 measured passes (the
  calls' code around the loop), not exactly zero; ``irq_entry_align`` measures the straddling
  entry against an aligned one (the absolute figure is the monitor's); the loop-setup costs
  are measured in dependency chains only (fetch as far ahead as the queue allows), not in
  paired code, under AXI traffic or for bodies fetched over AXI.
* The BTB is direct-mapped with one branch per fetch line; two taken branches in one line share
  an entry. FENCE.I does not flush the BTB (stale entries cost a mispredict or a refetch). A
  two-way set-associative BTB of the same entries was built and dropped (doc/fetch.rst, Branch
  target buffer): it gained a few mispredicts and made ``loop_lb_sensor`` fail by index aliasing.
* The indirect target table is untagged and has ``btb_entries`` entries (64, 8): jumps whose
  history and line fold to one index share a target, and a dispatch with more path contexts
  than entries keeps missing. In ``ctrl_ipc`` the sequencer's jump-table JALR still mispredicts
  on most of its dispatches (the state machine's on few); ``ctrl_ipc`` passes with 23 cycles
  (0.1 %) to spare, so a code-layout change can make it fail again.
* The indirect target table is storage beside the sizes the requirements give for the
  predictor (BTB, bimodal table, return stack): ``btb_entries`` 31-bit targets with valid bits
  (64 in npu-control, 8 in sensor-hub) and two 16-bit path histories (fetch side, resolved); the
  configuration struct has no field of its own for it.
* DIV and REM issue without a partner, by design (doc/core.rst gives the reason); the
  covergroup bin of a DIV in slot 1 can never be hit and is excluded from the cover-point check
  with that reason.
* LPSETUP/LPSETUPI cost their issue slot when the body's last parcel is five fetch lines or more
  after the setup, and three cycles more for a closer body or a count of zero (doc/hwloop.rst,
  *Loop setup*). Removing the close redirect would need the setup recognised in fetch before its
  body end is fetched. The FIR kernel of ``loop_fir`` keeps its inner body six lines long for
  this reason; a kernel with a shorter inner body pays the three cycles per output.
* A far loop body whose first lines hold a control transfer that fetch predicts taken forward
  (a jump, a call) may bring fetch to the body's end before the setup leaves E1; the first end
  then has no back edge and costs a W refetch. Likewise a loop left by a taken branch with
  iterations remaining, or an old loop that shares its end with a new setup of the same loop,
  can make fetch take a stale back edge before the setup leaves E1 (a W refetch). The unit
  bench counts these (1 to 6 per 40,000-cycle seed).
* Loop-buffer lock (doc/loop_buffer.rst): a line allocated on a wrong path while lock mode is on
  is lock-pending and holds its way until lock mode ends (it is then unlocked), so in a small
  buffer it can make a later line of the locking pass pass through unlocked, as a locked line
  would. The debug port shows ``L``, not the pending bit. A 32-bit instruction at a line's last
  halfword locks the line of its first parcel only. A line already in the buffer when lock mode
  starts is not locked (software writes invalidate all and lock mode together, doc/loop_buffer.rst,
  Lock mode).
* The overflow trap overwrites ``mepc``, ``mcause`` and ``mstatus.MPP/MPIE`` of the interrupted
  handler like any exception (doc/trap.rst); a handler that reads them after a nested return may
  read cause 24.
* The shadow stack's spilled-entry counter saturating at 255 is not tested; the reference model's
  in-service check assumes software fills in the order it spilled.
* The retire port shows an instruction two cycles after it leaves W (the FPU results are filled
  into a registered retire stage); a tail-chaining MRET's record leaves three cycles after the
  MRET left W, when the vector word is known (later after a late arrival into the chain: when
  the final vector word is known). The interrupt monitor takes an MRET's W cycle as its record's
  cycle less the two-cycle lag, so for a tail chain the ``W`` it prints is three or more cycles
  after the true one; the cycle serves only to label takes as ``began during another sequence``
  and to find the MRET's issue (searched backwards from it), and the chain's provisional time is
  taken from the probes' W cycle, so no bound depends on it.
* ``mstatus.FS`` becomes Dirty on every committed FPU instruction, even one that changes no
  state (allowed by the privileged architecture); FPRs are not reset (software initialises them).
* A reader stalls one extra cycle when a younger FLW in E2 and an older FPU instruction in W write
  the same FPR.
* PMP: the vector-table read is not checked (the table is in the ITCM and the read is implicit);
  the loop-buffer case of the PMP tests relies on lock mode to hold the line; the refetch after a
  PMP CSR write is not observed directly; FLW/FSW under PMP and speculative-path fetch denials
  are not tested at the top level.
* The core-local register-port load request is not registered in the LSU: the PMP data check
  and the E2 kill sit on that path into the interrupt controller (doc/lsu.rst); timed in
  sensor-hub (``make synth CFG=sensor``, tree ``a085876``): +859.3 ps into the controller's read
  data register, 39 cell levels; in ``make synth`` of ``07b5a5d`` it is within the
  register-to-register slack of each configuration (+244.3 ps sensor-hub, +90.3 ps npu-control).
* The hardware-loop unit testbench ties off the shadow-stack context and vector-rebuild ports;
  they are exercised by the top-level interrupt tests only.
* Starvation: the TCM reference model and bound checker of ``dv/unit/tcm`` were updated by the
  arbiter's designer; the condition by which ``od_axi_bank_probe`` counts a request as in the
  partial-write case (figure 7 of ``axi_starve``) was changed by the designer too, because the
  refusal it counted no longer happens. A core reset loses up to two merged words per bank
  (doc/tcm.rst). Forced cycles can come in bursts of up to four, which can add cycles to an
  interrupt entry under AXI or debug partial-write traffic into the ITCM (doc/irq.rst).
  ``dbg_mem_starve`` keeps the core on the bank in 85 % of the cycles only, so its debug reads
  never needed a forced cycle; ``dbg_mem_force`` (no AXI traffic, a hardware-loop hammer)
  requires one during every debug access.
* Paths with the least margin after synthesis (doc/timing.rst, Whole design and Paths to fix or
  watch): ``boot_addr_i`` into the fetch PC (and in npu-control into the cache's tag-array read
  register, -4.8 ps), the E1 LSU request into the DTCM macros (the SECDED encoder on that path).
* ``od_clk_gate`` maps to the platform's integrated clock-gate cell in synthesis only
  (``OD_ASAP7_CELLS``); the RTL benches simulate the latch-and-AND model, and the cell itself
  (the platform's cell model) only in the gate-level check (``make gls``, one test, zero delays);
  the ENA hold margin of the accumulator gate is +39 ps with ideal clocks (``make synth-unit
  UNIT=od_mac``).
* The gate-level check (``make gls``) runs one program with idle AXI, APB and interrupt inputs;
  it does not cover the AXI ports, debug or interrupts at gate level.
* ``make pnr`` unit by unit times each unit's ports against the 30 % block budget, not against
  the neighbouring units: a path that crosses units is timed only by ``make synth`` (ideal
  clocks, no wires).
* Without ``SYNTHESIS`` (assertions compiled), slang's extra warnings flag a redundant cast in
  an ``od_store_buffer`` assertion; CI lints with ``SYNTHESIS`` defined and does not see it.
* ``make elab`` (Yosys) crashed once with a segmentation fault in ``opt_clean`` after ``flatten``
  (npu-control, 2026-12-19, machine load about 20) and was clean when run again; the cause was
  not found (``lint/elab.sh`` raises the stack limit, a likely cause); a crash fails the check.
* The elaboration check flattens the design before the loop check; an earlier version did not
  and passed a cross-module combinational loop that existed briefly in the work tree.
* After the shared cells (``od_csa_tree``, ``od_iter_ctrl``, ``od_axi_slave_ax``,
  ``od_macro_pkg::od_macro_tiles``, ``od_fakeregfile_model``) the ``duplicates`` tool still
  pairs the simulation-access glue of ``od_ram_1p`` and ``od_ram_1r1w`` (the flop or macro
  dispatch of ``sim_write``/``sim_read``, about 60 lines each, the macro part one call of the
  package class), the ``od_axi_slave_ax`` instances with their field assignments in
  ``od_axi_slave_rd`` and ``od_axi_slave_wr``, and the pin lists of the three named fakeregfile
  models around their ``od_fakeregfile_model`` instance.
* ``duplicates --change`` over this change (base ``a085876``) names, not mended: the common
  block of ``od_axi_slave_rd_props`` and ``od_axi_slave_wr_props`` (about 50 lines: the
  reference queue of accepted bursts; folding it needs a shared model module, which the bench's
  bind list, pairing each ``_props.sv`` with its ``_bind.sv``, does not take yet, and the write
  path's proofs run again), the bank-hammer loop of ``dbg_mem_force.S`` beside ``dbg_mem_starve.S`` and ``axi_starve.S``,
  repeated sequences inside the trap unit bench, and the check blocks inside the generated
  complex-MAC programs (``dv/gen/od_gen_cmac.py`` writes them).
* The ``duplicates`` tool names, among the files added with the debug port, coverage and
  formal: the reset and first-cycle idiom of every ``dv/formal`` property module (about ten
  lines each), the bank-hammer code of ``dbg_mem_starve.S`` and ``axi_starve.S``, and the
  measured branch block of ``mut_btb_taken.S`` and ``perf_taken_branch.S`` (alike, not
  identical).
* Modules past about 600 lines without comments and blank lines: ``od_dsp_top`` (883, about 480
  lines of port connections), ``od_lsu`` (751, about 210 lines of port connections of its
  sub-units ``od_lsu_dtcm``, ``od_lsu_ext``, ``od_lsu_fault``, ``od_lsu_data``, ``od_agu`` and
  ``od_store_buffer``), ``od_core`` (732, about 390 lines of port connections of
  ``od_core_front``, ``od_core_exec`` and ``od_core_cs``, with the declarations of the signals
  between them; a further cut needs the sub-unit interfaces bundled into structs),
  ``od_dbg_access`` (636) and ``od_fetch`` (629, the predictor in ``od_bpred``). Counted with
  ``grep -v`` of comment and blank lines.
* Written twice and not folded, named by the ``duplicates`` tool (``duplicates --change --base
  334f1ce`` on this tree, and on an earlier one): the copy loops ``ic_copy`` and ``ic_copy_to`` of ``ic_common.inc``,
  the concurrent
  assertion scaffolding that the newer proof files (``dv/formal/icache``, ``dv/formal/trace``)
  repeat from the older ones, the port lists that ``od_dbg`` and ``od_dbg_core`` pass through to
  ``od_dbg_access``, the window sequence of
  ``fir_circ_axi.S`` and ``fir_axi.S`` (their test-bench commands come from one include,
  ``fir_axi_mbox.inc``), the measuring blocks of ``loop_setup_close.S``
  and ``loop_setup_far.S`` beside their shared ``loop_setup.inc``, and the port lists that
  ``od_core_front``, ``od_core_exec`` and ``od_core_cs`` repeat from the units they hold.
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
* The QEMU and Spike comparisons cover the 24 user-level base-ISA and F programs and streams of
  npu-control only (PCs, GPR and FPR writes, ``fcsr``; Spike also the instruction words); no
  memory contents or store data (the commit log has none), no machine-mode, PMP, trap,
  extension or sensor-hub program. Spike runs each program in supervisor mode under one Sv32
  megapage (its debug module and boot ROM occupy address 0, so its memory cannot sit where the
  TCMs are): the program's machine-mode ``mstatus.FS`` write is skipped there by the boot
  code's handler and is not compared, and the Spike image adds the boot code at 0x9000_0000
  (its program image is checked equal to the design's). Spike's ``fromhost`` is the double word
  after ``tohost`` and ``result`` (the start of ``.data``): a program that made a host call
  would have Spike write there; the compared programs make none, and a store to ``result``
  (the upper half of Spike's 64-bit ``tohost``) would be read by Spike as a host command (not
  tried; no compared program stores to ``result``).
* Spike comes from the PyPI package ``spike`` 0.0.5.dev20 (PySpike, a pre-release that
  bundles a Spike build of commit 591cff16; about 200 MB downloaded by ``.ci/run`` into
  ``build/tools/spike`` on a new machine), not from a Debian package; a registry that stopped
  serving it would fail ``make dv-spike``.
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
  BIU, hardware loops and AGU; the BIU's debug port is reached by ``dbg_mem`` and
  ``dbg_random`` only.
* Debug (doc/debug.rst): ``mcycle`` and the event counters count while the core is halted;
  fetch keeps filling its queue while halted (the resume redirect discards it); ``halted_o`` is
  delayed two cycles to agree with the retire port. A debug FPR write leaves ``mstatus.FS`` as
  it is (specified: the debugger sets Dirty itself where software relies on FS). The latency
  bounds of the 7.31 ns tests are derived from the page's description of the round trip; at
  exactly 400:100 the phase does not drift within a run. ``dbg_random`` writes random values
  only into the generator's data registers (the others with their own values), writes memory
  only while halted and only into words the program loads, and reads AXI space only where it
  wrote (the AXI agent's memory holds an address pattern elsewhere, which the model does not
  know); its loop-buffer reads are not predicted. The predictor accepts any of the causes that
  can start a halt and does not predict ``ERR_RESET`` (``dbg_reset_cmd`` checks the in-reset
  answers itself); the loop-buffer comparison of ``dbg_loop_step`` is set by set at four
  points; the entry latency after a resume is measured from the fall of ``halted_o`` (possibly
  one cycle optimistic). ``dbg_irq_chain`` steps an MRET with a lower-priority source pending
  (a tail chain that the step must not start), not with a request that arrives during the
  step. FPR access without an FPU is not testable (both configurations have one). ``make
  dv-ref-run`` cannot run the debug programs (they wait for the debugger).
* Coverage (``make coverage``): the unit benches' coverage is not merged into the figures
  (``dv/unit/debug`` built by hand: 99.0 % of its line points, 95.9 % of branches); three
  ``od_lsu`` branches need E2 held in the cycle AXI load data arrive and may be unreachable;
  Verilator never counts a block that ends in ``return`` (such lines are excluded as
  unmeasurable); regular-expression exclusions that stop matching warn without failing.
* Formal (``make formal``): the BIU write side's properties at 8 outstanding (both groups; PDR
  runs past the time limit there) are not proved; nor are the AXI slave's read path (no group
  decided within 15 minutes) and the order properties of its write path (W beats per burst,
  last beat, B ID; past 15 minutes): these run as bound assertions in every top-level test
  only. The bind files name BIU,
  interrupt-tree and AXI-slave internals, so renaming one breaks the bench build.
* Mutants (``make mutants``): the control/data label of a line follows a naming rule (a few are
  debatable); all four debug rows are killed by the debug unit bench's ``regs`` test; no row
  runs in npu-control (sensor-hub has every drawn line); one row is waived (m30, reason in the
  table), not proved equivalent; m29 is killed by ``dbg_lb_irq_lock``; m36 is proved equivalent
  by a SymbiYosys miter (``dv/mutants/equiv_rdc_handshake.sh``) through the ``eqy:`` path of
  ``run.sh``, not by eqy or mcy as the requirements name (eqy matches state by name and
  cannot compare two versions whose reset state differs); in the local ``.ci/run`` of
  ``0ceae9d`` (a loaded machine) the baseline run of ``ind_agu`` reached the runner's 600 s
  wall-clock limit, which fails ``make mutants``; run alone it passed in 309 s (308 s of CPU time
  at ``-O0``), half the limit, so a machine with more than about twice as many runnable jobs as
  cores fails the target;
  ``draw.sh`` needs openssl (it is not part of CI).
* Complex MAC and BF16 (doc/testplan.rst, Complex MAC and BF16): no program tests BFDOT with
  infinities of opposite signs and a quiet NaN among the other inputs (NV by the instruction-set
  page, and in the model). No covergroup samples the new instructions; interrupts reach them
  only through the random entries of ``irq_storm_cmac_bf16``, debug halts not at all; the MAC
  and FPU unit benches do not generate them (the FPU's BF16 datapath was checked by its
  designer against an exact model outside the repository). No configuration with
  ``Cfg.cmac_en`` or ``Cfg.bf16_en`` off is built.
* Interrupt late arrival and takes in ``FIRST`` (doc/trap.rst, The trap sequencer): an entered
  source is claimed only when its handler's first instruction is in E2 (a chained one when its
  vector word is read), so until then its morphing keeps running and a second edge of an
  edge-triggered source merges with the pending one. The new cases (late arrival in the push cycle,
  replacement in ``FIRST``, a take in ``FIRST`` with the handler's first instruction in E2, late
  arrival into a chain, a take before the chained handler's first instruction) are directed only by
  the trap unit bench (a designer's bench); at the top level they occur only in the random interrupt
  programs (counted once with a temporary probe, not in the tree, over nine interrupt programs in
  sensor-hub: 2 late arrivals in the push cycle, 6 replacements in ``FIRST``, 1 late arrival into a
  chain, 3 takes in ``FIRST`` after an entry, 12 takes before a chained handler's first instruction;
  none in ``ENTRY`` between the vector read and the push, all passing against the reference model;
  ``irq_sweep_chain`` makes 4 late arrivals into a chain in each configuration, measured by the
  monitor, worst 8 cycles), no test directs each row of the cycle lists, and the worst cases of
  those lists (9 cycles behind a popping MRET in E2, 12 with the variations) were not produced by a
  run. The interrupt monitor takes a kill between an MRET's issue and its record as the end of
  the return (a late arrival into a chain). A request while the shadow
  stack is full (the overflow trap) or masked by a debug halt stays outside the bound.
* TCM ECC (doc/tcm.rst, ECC): an uncorrectable interrupt-vector word is used as read (counted and
  recorded, no fault). A scrub is made only when the bank holds no other word and no write is
  presented in the response cycle; otherwise the word is corrected again at its next read.
* ECC verification (doc/testplan.rst, ECC verification): ``ecc_v_dtcm`` and ``ecc_v_itcm`` pass
  in sensor-hub (``make build/dv/run/sensor/<test>.result``); they needed three fixes of the
  bench's interrupt-controller checker (``dv/unit/irq/od_irq_model.svh``,
  ``od_irq_ctrl_checker``), which had no ECC inputs: ECC register reads now take
  ``od_tcm_ecc``'s read data and sources ``N+3``/``N+4`` follow the probed
  ``ECCSTAT.CEP``/``UEP``; both are in the external class of ``mip.MEIP``; an ``ECCSTAT`` write
  drops them from the candidate for its cycle (read as the drop of a ``BERRST`` write: forcing
  the sources low in that cycle made ``meip`` fall one cycle before the design's). The model
  cannot see scrubs, AXI-slave and debug writes: a test arms an injection with no store in
  flight and reads after FENCE; a TCM word that the AXI slave or debug rewrote after an
  injection is never loaded by the program (the model would still predict its old error).
* ECC through the AXI slave, debug, the loop buffer, ``ECCINIT``, the FIR and the counters
  (``ecc_axi``, ``ecc_dbg``, ``ecc_lb``, ``ecc_icmd``, ``ecc_fir``/``ecc_fir_sensor``,
  ``ecc_sat``, ``ecc_boot``): pass in both configurations (``ecc_boot`` after two design
  fixes: the AXI slave took handshakes before its synchronized reset ended, and AXI-slave
  writes into the ITCM did not invalidate the loop buffer; doc/axi_slave.rst, Reset;
  doc/loop_buffer.rst).
  Not reached: saturation of the corrected counters (65,535 injections, about 1,000,000 cycles;
  doc/testplan.rst). The read-path checker ``od_axi_slave_rd_props`` (``a_r_okay``) required
  an SLVERR beat to take no bank word, which doc/axi_slave.rst contradicts for an uncorrectable
  word (SLVERR, data as read): it now takes the lanes' ECC flag (``data_err``), and an SLVERR
  beat takes no word or one with an uncorrectable code word; the read path has no SymbiYosys
  task (the file was parsed and elaborated with Yosys, not proved).
* Specification gaps found by the ECC tests: doc/debug.rst gives PRDATA 0 for every refused
  access and "its data as read" for a read ending with ``ERR_ECC`` (the design returns the data
  as read); doc/tcm.rst does not say which half's base word counts for an AXI-slave or debug
  ITCM write (a partial line) that meets an uncorrectable half it does not write, nor whether a
  zero-strobe word of an AXI write burst is a request that meets its base word. Not tested.
* Debug unit, configuration write at a debug reset: the write-enable flop of a configuration
  write is a flop of the configuration's resets, so it changes only at core clock edges
  (``dbg_reset_cfg`` checks it and the configuration in both configurations), but its D input
  comes from the request state, which the debug reset clears asynchronously: a debug reset that
  asserts close to the edge that ends the decision cycle can leave the flop metastable, with one
  cycle to settle before the configuration samples it (as a synchronizer's first flop).
  Simulation models no metastability, and the sweep of ``dbg_reset_cfg`` never saw a write
  cancelled (every reset in the write cycle let it complete).
* Trace unit layout partition: the trace window's reset-domain handshake ``u_apb_hs`` and its
  combined reset ``u_rst_both`` (about 70 flops) sit in ``od_trace`` itself, between
  ``od_trace_apb`` and ``od_trace_regs``, so the unit-by-unit layout of the trace sub-modules
  (doc/timing.rst) has no unit that holds them yet; the debug unit's pair sits in ``od_dbg_core``.
* Specification gaps found by the reset-mix tests (``reset_mix_dbg``, ``reset_mix_trc``):
  doc/debug.rst gives no latency for a ``CMD`` write outside a core reset, and doc/biu.rst calls
  debug accesses of AXI space "not timed"; those transfers are held only to the APB checker's
  hang bound (2000 debug cycles).
* Trace, an OFF inside a hardware-loop body without conditional branches (doc/trace.rst,
  Decoder algorithm): the carried PC recurs in every pass and no later LCTX pair tells the pass;
  the checker's decoder takes the first pass, which can be wrong (no test stops the trace there).
* Trace page, predicated-off loop setup: LCTX follows every retired ``LPSETUP``/``LPSETUPI``,
  and the decoder resolves the PC as the loop's start when its count is not 0; a predicated-off
  setup writes nothing and continues at ``pc + 4``, but an already active loop of the same index
  sends the decoder to that loop's start. The page should exclude predicated-off setups or say
  how the decoder sees them (no test has one).
* Trace checker: for a store to ``TRCTRL``, ``TRSTART`` or ``TRSTOP`` the checker does not model
  the retire cycles of doc/trace.rst, Registers; it accepts either for the 32 retire groups on
  each side of such a store (doc/verification.rst, Instruction trace checker). The bench's own
  enable over the APB lands some tens of cycles after the release: the instructions before the
  first SYNC are not compared.
