Unit testbenches
================

This page describes the testbenches of the units the architecture singles out as the hardest,
what each stimulates and checks, and what it does not. Each testbench lives in its own folder of
``dv/unit`` and has a ``run.sh`` that builds it with Verilator from the file lists of
``rtl/`` (``--binary --timing --assert``, random initial state through ``--x-initial unique``
and ``+verilator+rand+reset+2``), runs every test it lists and ends with the line
``N passed, N failed``; it exits nonzero on any failure, including a build that fails.
``make test`` runs every ``dv/unit/*/run.sh``. Build output goes to ``build/unittb/<unit>``
(``OD_UNIT_BUILD`` moves it).

Both testbenches are plain SystemVerilog classes (one class per file) around the design. The
expected values come from a reference model written from the unit's specification page, never
from the RTL. The stimulus comes from a project-owned pseudo-random generator (xorshift64*)
seeded from the seed's name, so a named seed gives the same run on every host. A run stops at
the first cycle with a mismatch and prints the seed name, the cycle and the expected and
observed values; run.sh prints the command that reruns that seed. Each
seed also counts the events it was written to produce, and fails if one of them did not occur,
so that a change of the stimulus cannot turn a test into one that checks nothing.

Align unit (``dv/unit/align``)
------------------------------

Device under test: ``od_align`` with its fetch queue and six ``od_rvc_expand`` instances
(npu-control configuration), and a separate ``od_rvc_expand``.

Reference:

* ``od_align_rvc_ref``: RVC expansion table written from the RISC-V unprivileged
  specification, chapter "C" Standard Extension for Compressed Instructions (RV32, F, no D), with
  the illegal cases of the align page. HINTs are expanded literally; illegal parcels give zero.
* ``od_align_model``: the cycle model of the align page (instruction stream, queue freeing,
  bundle rules with the ``X``/``Y`` restriction, field rules including which line gives
  ``pred_taken``/``pred_target``/``loop_end`` when both parcels of a 32-bit instruction end a
  line, ``fault``/``fault_upper``, flush and reset).
* ``od_align_gen``: the fetch side, which also records the instruction sequence it wrote. That
  sequence is a second expectation, independent of the cycle model: the instructions decode
  consumes must be exactly these, in order, since the last redirect.

Stimulated:

* random mixes of 16- and 32-bit instructions at every halfword alignment, 32-bit instructions
  straddling sequential lines, random RVC parcels and a pool of illegal encodings (reserved
  and D-only opcodes, zero immediates, RV64-only shifts and ALU forms, ``rd``/``rs1`` = 0
  cases);
* lines written when the queue has room, at a random rate, from starved (one line in four
  cycles) to one per cycle; lines written in a flush cycle;
* predicted-taken lines ending at a random instruction end, whose later halfwords are junk,
  targets at any halfword (a late-starting target line), loop-end marks;
* taken lines ending at a 32-bit first parcel, whose second parcel then comes from the target
  line, and truncated lines whose remainder is written again (the fetch unit's refetch after an
  inconsistent prediction);
* fault lines (zero data), including the second line of a straddling instruction;
* consume 0, 1 or 2 within the valid instructions, with stalls that fill the queue (back
  pressure), partial consumption, redirects at random cycles, reset pulses under traffic.

Checked, every cycle: ``fq_count_o``; both valid bits; every field of every valid instruction
against the model; the consumed instructions (PC, raw bits, length, fault, ``fault_upper``)
against the written sequence; in reset, an empty queue and no valid instruction. Port assertions
in the top restate the bundle rules (``inst[1]`` needs ``inst[0]``, a held bundle does not
change, no valid bundle in a flush cycle, count at most four). The design's own assertions are
on. ``rvc_all`` drives all 49,152 parcels of quadrants 00, 01 and 10 through
``od_rvc_expand`` and compares each with the reference table. ``thru32`` and ``thrumix``
redirect to each halfword alignment in turn and require two valid instructions in every cycle
from the third cycle after the redirect (the throughput the align page states).

Seeds: ``mix_a``, ``mix_b``, ``rvc_heavy``, ``wide_heavy``, ``taken_dense``, ``flush_dense``,
``fault_dense``, ``stall_dense``, ``line_starved``, ``inconsistent``, ``reset_traffic`` (20,000
cycles each, 10,000 to 24,000 instructions consumed), ``thru32``, ``thrumix`` (8,000 cycles).

Not covered: the loop buffer and its interfaces (not built yet); illegal writer behaviour (a
write into a full queue, ``fl_start_i > fl_end_i``, nonzero data on a fault line, consume beyond
the valid instructions), which the design's assertions cover and which the testbench never
drives; timing. The writer rules make two differences unobservable, so they are not checked:
the target of a line that is not taken is always zero, and no 32-bit instruction starts in a
fault line, whose data is zero.

TCM arbitration (``dv/unit/tcm``)
---------------------------------

Device under test: one ``od_tcm_arb`` and its two ``od_tcm_bank`` (each with its ``od_ram_1p``
``u_ram``), connected as ``od_dsp_top`` connects them, with ``force_i = starve_o`` OR a stand-in
for the other two arbiters' ``starve_o``. There are three builds: X DTCM and ITCM with the
fetch port (npu-control), and Y DTCM of sensor-hub (smaller banks, so the whole index range is
used).

Reference: ``od_tcm_ref`` implements the TCM page. It holds the per-bank priority list,
``core_gnt_o`` and the fetch grant, the debug register, ``wait_q``, ``dwait_q``, the contest
bits, the order, need, urgent, near and partial-write rules, ``force_q``, ``starve_o`` and the
limit register, and
the bank state (the merge and the two-word write-back buffer) with ``busy_o``. It also holds the
read responses one cycle after the grant and the reference memory. A write, full or partial,
is visible to every read granted after it; a partial write merges into the word as it is at its
grant. Reset keeps the RAM. A merged word that was not yet written when reset came may be lost,
so that word is accepted as old or new until a read or a full write settles it.
``od_tcm_bound`` separately checks the guarantees stated under "Starvation counters and forced
slot", for each slave port and for debug:

* every request, reads, full and partial writes, is granted within limit + 1 cycles: a slave
  request for a limit of at least 4 (within 5 below), a debug request for a limit of at least 5
  (within 6 below); a limit change during the wait excuses the request;
* a forced cycle follows a cycle with ``starve_o`` (or the stand-in's);
* core and fetch are refused in forced cycles, and ``core_gnt_o`` is low only in forced cycles
  and while a full store buffer drains.

Requesters (each a class):

* core: DTCM E1 loads presented only when ``core_gnt_o`` allows, at random or as a stream of
  consecutive words that alternate banks; the ITCM data-side load is held until granted;
* fetch: ITCM only; random or sequential lines, and a refused request may stay, change or go;
  about one request in three is a loop-buffer hit (``lb_hit``), which the reference takes as a
  read of the bank without a response;
* store buffer: four entries, drained in order on the drain port, with ``drain_first_i`` its
  registered "full". Byte, halfword and word stores go to the DTCM; ITCM stores sit in half a
  line, so they are always partial;
* AXI slave: each beat is split into per-bank word requests queued four deep per bank and held
  until granted. Reads and writes use full or random partial strobes, with narrow beats; ITCM
  bursts walk consecutive lines;
* debug: single reads and writes (partial or full), held until granted;
* limit writes (0, 1, 2, 10, 255 and others), pulses of the other arbiters' ``starve_o``, and
  reset pulses under traffic.

Addresses come mostly from a small set of hot words per bank (the lowest and highest indices
among them), so reads meet recent writes and partial writes meet reads of the word they hold.
The bits below the bank word are random.

Checked, every cycle: every grant output, ``starve_o``, ``force_o``, ``evt_stolen_o``,
``evt_conflict_o``, ``limit_o``, both ``busy_o``, and ``bank_req_o`` (valid, read or write, word
index, and for writes the byte enables and data). Every read response is checked: ``rvalid``
on the right port only, and the data against the reference memory (core, fetch, both slave
ports, debug), which covers the bypass of a held merged word. The ``od_tcm_bound``
guarantees are checked too. In reset: ``force_o`` low, ``limit_o`` at its reset value, banks
not busy, no ``rvalid``. At the end the held requests finish and every RAM word is compared
through the wrapper's backdoor (data against the reference; check bits zero). Port assertions
in the top: a granted core read returns ``rvalid``, a DTCM core request is never refused,
forced cycles are announced, and a partial write reaches a busy bank only in a forced cycle.

Free bank (``free_bank_wr``, ``free_bank_rd``, ``itcm_free_bank``): the core (ITCM: sequential
fetch) uses one bank every cycle, alternating, while the slave keeps both bank queues full with
full-strobe traffic. In every cycle the slave must get the bank the core leaves, with no forced
cycle and no lost core cycle. The measured rate is 1.0 slave word per cycle, that is 0.5 beats
per cycle on the DTCM.

Seeds per DTCM build: ``mixed``, ``core_heavy``, ``drain_full``, ``partial_rmw``, ``limits``,
``ext_force``, ``free_bank_wr``, ``free_bank_rd``, ``reset_traffic``, ``no_core``, and the
partial-write cases of the TCM page: ``pw_stream`` (the core reads bank 0 in every cycle, the
slave streams partial writes into it; at most 2 forced cycles in any limit + 1 cycles) and
``pw_contest`` (the same with debug partial writes at that bank; at most 4). ITCM build:
``itcm_mixed``, ``itcm_fetch_stream``, ``itcm_partial``, ``itcm_starve``, ``itcm_limits``,
``itcm_free_bank``, ``itcm_reset``. Most are 20,000 cycles; the free-bank seeds are 6,000.
The run prints, at the reset limit, the longest wait of each slave port and of debug, the
longest burst of forced cycles and the most forced cycles in any limit + 1 cycles (over
stretches without the stand-in's pulses), in each seed's log. Last run: 31 passed, 0 failed;
longest wait 11 everywhere a port waited, longest burst 4, most forced cycles in 11 cycles 4;
``pw_stream`` 0.182 and 0.171 forced cycles per cycle (X DTCM npu-control, Y DTCM sensor-hub),
``pw_contest`` 0.363 and 0.362.

Not covered: the AXI slave and debug units themselves (their requests are modelled, not the
units); three arbiters sharing ``force_i`` (one arbiter with a random stand-in for the other
two); out-of-region offsets, requests that change before their grant, and core writes, which
are illegal and are covered by the design's assertions; the timing of the grant paths.
Before the backdoor preload the testbench applies a reset edge. A reset that is low from time
zero without an edge acts only at the first clock edge, and in a two-state simulator that
edge acts on random bank state and can write a random RAM word. Top-level testbenches that
preload the TCMs need the same order.

Other unit testbenches
----------------------

=========================  =================================  =====================================
folder                     page                               written by
=========================  =================================  =====================================
``dv/unit/mac``            doc/unit_tb_mac.rst                an engineer other than the designer
``dv/unit/loop_buffer``    doc/unit_tb_loop_buffer.rst        an engineer other than the designer
``dv/unit/fpu``            doc/unit_tb_fpu.rst                an engineer other than the designer
``dv/unit/icache``         doc/unit_tb_icache.rst             an engineer other than the designer
``dv/unit/icache_smoke``   rtl/icache (its run.sh header)      the designer
``dv/unit/axi_slave``      doc/axi_slave.rst (verification)   the designer
``dv/unit/biu``            doc/biu.rst (verification)         the designer
``dv/unit/irq``            doc/irq.rst (verification)         the designer
``dv/unit/hwloop``         doc/hwloop.rst (verification)      the designer
``dv/unit/pmp``            doc/pmp.rst (verification)         the designer
``dv/unit/debug``          doc/debug.rst (verification)       the designer
``dv/unit/agu``            doc/lsu.rst (verification)         the designer
``dv/unit/exec``           doc/exec.rst (verification)        the designer
``dv/unit/common``         doc/common.rst (verification)      the designer
=========================  =================================  =====================================

The designer-written ones check against models written from the unit's page; an independent
testbench for each of them is still owed (doc/known_issues.rst).
