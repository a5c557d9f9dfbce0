Test plan
=========

Features of the specification (doc/isa.rst, doc/registers.rst, doc/architecture.rst) mapped to
the top-level tests of ``dv/tests/tests.list`` and to the cover points of ``od_coverage``
(doc/verification.rst). Every test runs from random initial state with a fixed seed and is
checked instruction by instruction against the reference model; tests marked (Q) are also
compared with QEMU. Configurations: N = npu-control, S = sensor-hub. Cover point names are
``covergroup.coverpoint.bin``; ``*`` stands for every bin of the point.

The units still to be built (MAC, hardware loops and loop buffer, FPU, interrupts and shadow
stack, AXI master port, debug) have no top-level test yet (PMP has its section below); the
generator profiles ``mac_mix``, ``hwloop_mix`` and ``fp_mix`` and the macros of ``od_dsp_asm.h``
already cover their instructions, and their rows are added with their agents. The AXI slave port
has its own section below.

Base ISA and pipeline
---------------------

.. list-table::
   :header-rows: 1
   :widths: 35 35 8 32

   * - feature
     - tests
     - cfg
     - cover points
   * - RV32I register and immediate ALU operations, LUI, AUIPC, x0
     - rv32i_alu (Q), rand_alu_dense_1/2 (Q)
     - N S
     - ``cg_class.cp_class_slot.alu_*``
   * - conditional branches in both directions, taken and not taken, counted and nested loops
     - rv32i_branch (Q), rand_branch_loops_1/2 (Q)
     - N S
     - ``cg_branch.cp_branch.branch_*``
   * - JAL/JALR, calls and returns through x1 and x5, call depth 6 (return stack overflow and
       underflow), return to an address never pushed, indirect jumps, odd JALR target
     - rv32i_jump_call (Q), rand_branch_loops_1/2 (Q)
     - N S
     - ``cg_branch.cp_branch.jal_*``, ``jalr_*``
   * - loads and stores of every width and extension to ITCM, X DTCM and Y DTCM, both banks,
       negative offsets, FENCE, FENCE.I
     - rv32i_ldst (Q), rand_mem_alias_1/2 (Q)
     - N S
     - ``cg_class.cp_class_slot.load_*``, ``store_*``, ``fence_alone``
   * - M extension, division by zero, signed overflow, divider occupancy, multiply and divide paired
       with ALU work
     - rv32m (Q)
     - N S
     - ``cg_class.cp_class_slot.mul_*``, ``div_*``
   * - compressed code mixed with 32-bit code, 32-bit instructions straddling fetch lines, targets
       at every halfword offset
     - rvc_mixed (Q), every random stream
     - N S
     - (all tests: the assembler compresses eligible instructions)
   * - forwarding at distance 1, 2 and 3, load-use, multiply-use, dependent pairs split from one
       bundle
     - hazards_fwd (Q), rand_alu_dense_1/2 (Q)
     - N S
     - ``cg_hazard.x_kind_dist.*``, ``cg_hazard.x_kind_adjacent.*``
   * - dual issue in both slot orders
     - perf_dual_issue, every random stream
     - N S
     - ``cg_pair.cp_pair.*``, ``cg_class.cp_class_slot.*_slot0``, ``*_slot1``

CSRs, modes and exceptions
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 35 8 32

   * - feature
     - tests
     - cfg
     - cover points
   * - CSR instructions, WARL fields, identification CSRs, hart ID sampled at reset, instret, cycle
       counters, event-counter rules, custom user and machine CSRs
     - csr_basic (hart ID 0x2a checked through result)
     - N S
     - ``cg_class.cp_class_slot.csr_alone``
   * - illegal instruction: reserved encodings, unimplemented and read-only CSRs, reserved extension
       fields and predicates
     - exceptions, rand_exc_mix_1/2
     - N S
     - ``cg_trap.cp_cause.illegal``
   * - ECALL from M, EBREAK, C.EBREAK
     - exceptions, rand_exc_mix_1/2
     - N S
     - ``cg_trap.cp_cause.ecall_m``, ``breakpoint``
   * - misaligned loads and stores (RV, AR, dual), no register or pointer written
     - exceptions, dsp_dual_load, rand_exc_mix_1/2
     - N S
     - ``cg_trap.cp_cause.load_misaligned``, ``store_misaligned``
   * - access faults: core-local region, dual load outside X/Y
     - exceptions, dsp_dual_load, rand_exc_mix_1/2
     - N S
     - ``cg_trap.cp_cause.load_access``, ``store_access``
   * - MRET to user mode, user execution, ECALL from U, machine CSRs and disabled counters from U,
       MRET in U
     - umode
     - N S
     - ``cg_trap.cp_cause.ecall_u``
   * - reset asserted under traffic, program rerun from the boot address
     - reset_mid_branch, reset_mid_stbuf
     - N S
     - (the test passes only when the program completes after the reset)

PMP
---

Programs ``dv/tests/cases/pmp_*.S`` and the random streams ``rand_pmp_mix_1/2/3`` (profile
``pmp_mix``), doc/pmp.rst; how they check is in doc/verification.rst (PMP tests). All run in both
configurations; the programs use entries 0 to 3 so that they run unchanged on sensor-hub (4
entries), and ``pmp_lock`` probes the entry count for its npu-control-only part (entries 4 and 7).

.. list-table::
   :header-rows: 1
   :widths: 45 25 8 22

   * - feature
     - tests
     - cfg
     - cover points
   * - reset value of every number 0x3A0..0x3EF; entry count found by probing (8 / 4, result
       #0); WARL read-back of every pmpcfg0..15 and pmpaddr0..63, implemented or not (reserved
       bits, R = 0 / W = 1 stored with W = 0, all pmpaddr bits in every mode, unimplemented
       bytes and registers read 0 and ignore writes); every CSR instruction form; PMP CSR in
       user mode is illegal with ``mtval`` = the instruction bits
     - pmp_csr, pmp_csr_sensor
     - N S
     - ``cg_trap.cp_cause.illegal``
   * - TOR with base 0 (entry 0), chained TOR (OFF entry as the bound), empty and inverted TOR,
       NA4, NAPOT of every size from 8 bytes to 2^31, 2^32 and the whole space: first and last
       byte inside, the bytes just outside; lowest entry decides; R, W, X one at a time (W
       alone stored as none); no match denies user loads, stores and fetches; machine mode
       allowed by an unlocked entry without the permission and by no match
     - pmp_match, rand_pmp_mix_1/2/3
     - N S
     - ``cg_trap.cp_cause.load_access``, ``store_access``, ``instr_access``
   * - every access size at a region boundary: LB, LBU, LH, LHU, LW, SB, SH, SW, address-register
       loads and stores (post- and pre-modify, indexed; the access address is checked, no
       pointer update on a denial); misaligned accesses trap as misaligned before the PMP
     - pmp_match, rand_pmp_mix_1/2/3
     - N S
     - ``cg_trap.cp_cause.load_misaligned``, ``store_misaligned``
   * - denied store: no memory write and no store-buffer entry (read back right after it,
       with allowed stores to the neighbouring words in the buffer, after a PMP change that
       does not drain the buffer); SB, SH, SW
     - pmp_data
     - N S
     - ``cg_trap.cp_cause.store_access``
   * - dual X/Y load: Y half denied, X half denied, both (X first), X denied before Y
       misaligned, X allowed and Y misaligned, X misaligned first; no register or pointer
       written
     - pmp_data, rand_pmp_mix_1/2/3
     - N S
     - ``cg_trap.cp_cause.load_access``
   * - AXI space: loads and stores inside a region allowed, below and above it denied (the
       denied store absent when read back), fetch without X denied, fetch allowed, a line with
       word 0 allowed and word 1 denied (NA4); the core-local region (cause 5 / 7 in both
       modes)
     - pmp_data, pmp_fetch, rand_pmp_mix_1/2/3
     - N S
     - ``cg_trap.cp_cause.instr_access``
   * - fetch: 32-bit instruction at halfword 1 with word 1 denied and at halfword 3 with the next
       line's word 0 denied (``mtval`` = pc + 2, ``raw`` = first parcel), a denied 16-bit
       parcel (``mtval`` = pc), fetch fault before illegal instruction; a hardware-loop body
       run from the loop buffer (lock mode) whose X is then removed: the next body fetch faults,
       and runs again with X back
     - pmp_fetch
     - N S
     - ``cg_trap.cp_cause.instr_access``
   * - lock: locked OFF entry (own pmpaddr frozen, the one below not, still a TOR bound), locked
       TOR entry freezing pmpaddr of the entry below, other bytes of a pmpcfg write applied, L
       not clearable, a write that sets L applies in full; locked entries apply R, W, X to
       machine mode at the region's first and last bytes and the bytes around it; npu-control:
       locked X-only entry and locked TOR entry 7 freezing pmpaddr6
     - pmp_lock, rand_pmp_mix_1/2/3 (last episode)
     - N S
     - ``cg_trap.cp_cause.store_access``, ``instr_access``
   * - refetch after a PMP CSR write: the instruction right after a pmpcfg0 write that locks
       its own word without X faults (cause 1, ``mtval`` and ``mepc`` that word)
     - pmp_lock
     - N S
     - ``cg_trap.cp_cause.instr_access``
   * - user mode reaches nothing until an entry is programmed: the existing user-mode program
       programs a whole-space entry first
     - umode
     - N S
     - ``cg_trap.cp_cause.ecall_u``

AXI traffic of the denied accesses, read from the AXI slave agent's summary line of the logs
(not checked by the test bench): ``pmp_data`` issues exactly the 4 reads and 4 writes of its
allowed AXI loads and stores (worked by hand; the 2 denied loads, the 2 denied stores and the
fetch without X issue none), and ``pmp_fetch`` the 3 reads of its allowed AXI code lines (the
fetch without X and the denied lines after the code issue none), in both configurations.

Not tested at the top level: a locked TOR entry 0 (nothing below it to protect: reference-model
unit test only), entries 8 to 15 (no shipped configuration implements them), a fetch denied on a
speculative path only (no trap expected; the random streams do not aim at it), PMP checks of
debug accesses and of the AXI slave port (specified as unchecked; no debug or slave-port test
writes through PMP-protected regions), the interrupt vector-table read (no interrupt tests
yet), FLW/FSW (no FPU in the shipped configurations), and the timing of a denied AXI load (two
cycles in E2) and of the refetch (not measured). The loop-buffer case checks that the fetch
faults and that the program runs again; it does not read the buffer state, so that the body's
lines were hits at the faulting fetch rests on lock mode, not on a measurement.

DSP extension
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 35 8 32

   * - feature
     - tests
     - cfg
     - cover points
   * - SIMD ALU operations, saturation and V flags, rounding shifts, bit fields, unary operations,
       clip and quantize
     - dsp_simd, rand_dsp_mix_1/2
     - N S
     - ``cg_class.cp_class_slot.simd_*``
   * - compares, flag logic, odflags
     - dsp_cmp_pred, rand_dsp_mix_1/2
     - N S
     - ``cg_class.cp_class_slot.cmp_*``, ``flog_*``
   * - static predication, true and false
     - dsp_cmp_pred, dsp_ar_stores, rand_dsp_mix_1/2
     - N S
     - ``cg_pred.x_kind_truth.*``
   * - dynamic predication on Z, S, V, P, plain and inverted, true and false; a predicated-off
       instruction writes nothing
     - dsp_cmp_pred, dsp_dual_load, rand_dsp_mix_1/2
     - N S
     - ``cg_pred.x_cond_truth.*``, ``cg_pred.cp_inv.*``
   * - BRF taken and not taken, static and dynamic, forward and backward, always
     - dsp_cmp_pred, rand_dsp_mix_1/2
     - N S
     - ``cg_branch.cp_branch.brf_*``
   * - AR loads and stores in every mode and width, back-to-back post-modify on one pointer
     - dsp_ar_loads, dsp_ar_stores, rand_dsp_mem_1/2
     - N S
     - ``cg_amode.cp_mode_dir.*``
   * - modulo addressing with unaligned bases and odd lengths, wrapping forward and backward, a step
       beyond the end, ARADDI
     - dsp_ar_loads, dsp_ar_stores, rand_dsp_mem_1/2
     - N S
     - ``cg_update.cp_update.modulo``, ``wrap_fwd``, ``wrap_bwd``
   * - bit-reversed (FFT order) walks over words and halfwords
     - dsp_ar_loads, rand_dsp_mem_1/2
     - N S
     - ``cg_update.cp_update.bitrev``
   * - dual X/Y load back to back, with modulo, after stores to the same words, predicated, faulting
       and illegal forms
     - dsp_dual_load, rand_dsp_mem_1/2
     - N S
     - ``cg_amode.cp_mode_dir.dual_load``
   * - sub-word stores then loads (bank read-modify-write), store-to-load forwarding with partial
       overlap, youngest store wins, full store buffer, stores then AR and dual loads
     - dsp_stbuf, rand_mem_alias_1/2 (Q)
     - N S
     - ``cg_hazard.x_kind_dist.load_*``, ``cg_class.cp_class_slot.store_*``

Performance (npu-control)
-------------------------

Measured by the programs with mcycle and checked by the test bench against the specification's
figure (``+resultK_min`` / ``+resultK_max`` in the test list); results in hundredths of a cycle
or of an instruction per cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - figure (specification)
     - test
     - limit
   * - predicted-taken branch and jump: at most one bubble
     - perf_taken_branch
     - both figures <= 100
   * - mispredicted branch: exactly three cycles
     - perf_mispredict
     - figure 0 = 300; figure 1 (mhpmcounter6 events over 16 mispredicts) = 16
   * - dual issue of independent pairs in both slot orders (ALU;ALU, load;ALU, ALU;load, MUL;ALU,
       ALU;MUL, store;ALU, ALU;branch)
     - perf_dual_issue
     - every figure >= 190

AXI4 slave port
---------------

Agents and checks in doc/verification.rst (AXI agents). Every test reads back through the slave
and compares, at its end, every TCM byte the program never stored to with the scoreboard's
shadow through the backdoor.

.. list-table::
   :header-rows: 1
   :widths: 35 35 8 32

   * - feature (doc/axi_slave.rst)
     - tests
     - cfg
     - checks
   * - INCR (1 to 256 beats), WRAP (2, 4, 8, 16), FIXED (1 to 16) bursts, sizes 1 to 8 bytes,
       unaligned starts, every strobe pattern including none and strobes outside the lanes,
       random, one and two IDs, exclusives, W before AW, random valid delays and B/R
       back-pressure, reads of program code and data while the program runs
     - axi_slave_traffic (warm-up phase), axi_slave_errors (random phase), axi_wrap_corner
     - N S
     - R data on every beat's byte lanes against the shadow; OKAY (exclusives too); the final
       backdoor comparison
   * - SLVERR on every beat, nothing written, all W beats taken: out of range (after the ITCM,
       AXI space, top of the address space), core-local region, X DTCM end into Y DTCM, WRAP of
       1, 3, 6 beats and unaligned, INCR across 4 KB (64-bit, narrow, unaligned), FIXED of 17
       and 256 beats, sizes 4 and 7, burst type 3; each as a write and a read, with the legal
       neighbours (INCR ending at 4 KB, 256-beat INCR, 16-beat WRAP and FIXED, exclusive, no
       strobes)
     - axi_slave_errors (directed, then 400 random bursts of which 30 % illegal)
     - N S
     - BRESP and every RRESP; the bytes of every illegal write read back unchanged; final
       backdoor comparison
   * - responses in request order per direction (per ID and across IDs), WLAST/RLAST, B after
       the last W beat, at most ``Cfg.axis_outstanding`` bursts per direction, handshake rules
       of both sides, ready and valid of the slave from registers
     - every AXI test
     - N S
     - monitor, checker and agent (fail at the first violation)
   * - throughput into Y DTCM during dual-load kernels, core slowdown
     - axi_slave_traffic
     - N S
     - figures below
   * - starvation bound at the reset limit, the partial-write case, core loss
     - axi_starve
     - N S
     - figures below; the bank waits are also checked by the test class itself
   * - master port: the agent connected, the port idle until the BIU exists
     - every test
     - N S
     - the checker (valids low in reset, no handshake rule broken); the agent's summary line
       reports the transfers (none today)

Figures (``RESULT`` lines; slowdowns and losses in hundredths of a percent, beats per cycle in
thousandths; limits in the test list). Measured with the design in the tree, both
configurations alike unless noted (the random traffic depends on the design's timing, so other
design versions give slightly different figures):

.. list-table::
   :header-rows: 1
   :widths: 44 20 18 18

   * - figure
     - test, index
     - limit
     - measured
   * - stream kernel (one Y read per cycle, alternating banks) slowed by writes / reads / both
     - axi_slave_traffic #0, #1, #2
     - <= 1000
     - 0, 0, 0
   * - beats per cycle into Y DTCM during the stream kernel: writes / reads / both
     - axi_slave_traffic #3, #4, #5
     - >= 500
     - npu 535, 535, 536; sensor 530, 530, 535
   * - dot-product kernel slowed by writes and reads together; their beats per cycle
     - axi_slave_traffic #6, #7
     - <= 1000; >= 500
     - 0; 920 (sensor 919)
   * - core cycles lost, probes / streams / streams with partial strobes, while the core reads
       one bank every cycle
     - axi_starve #0, #1, #2
     - <= 909 (one in 11)
     - 413, 805, 797
   * - longest wait of a slave request at the bank (full strobes / with partial writes)
     - axi_starve #3, #4
     - <= 11; <= 22
     - 11; 22
   * - extra AXI latency of a single-beat probe over its latency with free banks
     - axi_starve #5
     - <= 10
     - 10
   * - beats per cycle with the bank taken every cycle (forced slots), full strobes
     - axi_starve #6
     - >= 90
     - 143
   * - slave requests in the partial-write case (the case is reached)
     - axi_starve #7
     - >= 1
     - 91

Independent comparison
----------------------

``make dv-qemu`` compares the commit log of every (Q) test (design and model) with QEMU's
per-instruction state log: PCs and GPR writes (doc/verification.rst lists what is and is not
compared). ``make dv-ref-run`` runs every program on the model alone; the directed programs also
check their results against values worked out from the specification, so a model error and a
design error that agree are still caught.

Corner cases of the requirements
--------------------------------

The five corner cases named by the requirements: interrupt on the last instruction of a loop
body during a loop-buffer refill, dual load and AXI burst on one bank at a modulo wrap, MAC in E2
feeding a predicated instruction with an interrupt between, shadow-stack overflow while
morphing raises a pending source, single step across a loop end.

* Dual load and AXI burst on one bank at a modulo wrap: ``axi_wrap_corner`` (N S). Four modulo
  walks of the Y pointer (forward over an even and an odd number of words, one bank with a step
  of two words, backward), eleven runs each with the agent's bursts shifted by one cycle per
  run; the Y arbiter probe counts the wrap cycles in which the slave requests the same bank, and
  the forced cycles that held a wrapping dual load. Measured: every walk collided in all eleven
  runs (of 440, 530, 660 and 451 wrap cycles, npu: 384, 511, 658, 387 with the slave on the same
  bank; sensor: 373, 490, 652, 375), and the one-bank walk had a forced cycle right before the
  wrapping dual load 23 (npu) and 24 (sensor) times. Data: every dual load against the model,
  the program's sums, every AXI read against the scoreboard.
* The other four need the loop, interrupt and debug units and their agents; they are not tested
  yet.
