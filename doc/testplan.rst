Test plan
=========

Features of the specification (doc/isa.rst, doc/registers.rst, doc/architecture.rst) mapped to
the top-level tests of ``dv/tests/tests.list`` and to the cover points of ``od_coverage``
(doc/verification.rst). Every test runs from random initial state with a fixed seed and is
checked instruction by instruction against the reference model; tests marked (Q) are also
compared with QEMU and Spike. Configurations: N = npu-control, S = sensor-hub. Cover point names are
``covergroup.coverpoint.bin``; ``*`` stands for every bin of the point.

The AXI slave port, the interrupts, PMP, the F extension and the debug port have their own
sections below.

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
     - csr_basic (hart ID 0x2a checked through result); csr_boot_pins (the same with
       ``boot_addr_i`` and ``hart_id_i`` inverted from two clock edges after the reset release
       on: the boot fetch and ``mhartid`` use the values sampled in reset); reset_boot_pins (the
       same over a reset under traffic and the rerun)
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
       word 0 allowed and word 1 denied (NA4); the core-local region: user-mode loads and
       stores without an entry denied (cause 5 / 7), machine mode reads a mapped register and
       takes the region fault of an unmapped offset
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
   * - interrupts taken in user mode with the handlers' code and data denied to user mode (only
       the user block has an entry): the handlers are fetched and run in machine mode (fetch
       privilege rule), the return is fetched as user mode, a user-mode fetch of a handler
       faults; the vector table under a locked entry without R (a machine-mode load of it
       faults) still gives every entry its handler (the vector read is not checked)
     - pmp_irq
     - N S
     - ``cg_trap.cp_cause.instr_access``, ``load_access``
   * - user mode reaches nothing until an entry is programmed: the existing user-mode programs
       program a whole-space entry first
     - umode, irq_basic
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
writes through PMP-protected regions), an interrupt entry that meets a PMP CSR write at W (the
refetch registers the vector again; not aimed at by any program), FLW/FSW (no FPU in the shipped configurations), and the timing of a denied AXI load (two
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

Halfword-aligned loads and the circular FIR
-------------------------------------------

32-bit loads at halfword-aligned DTCM addresses (doc/isa.rst, 32-bit loads in the DTCMs;
doc/lsu.rst, DTCM loads). The reference model's side is checked first by its unit tests
(doc/refmodel.rst, Tests: ``od_ref_test_ld32.cc``); the top-level tests below compare every
retired load with the model and check hand-assembled words with ``check_eq``.

.. list-table::
   :header-rows: 1
   :widths: 35 35 8 32

   * - feature
     - tests
     - cfg
     - cover points
   * - LW, C.LW, C.LWSP, FLW, C.FLW, C.FLWSP at halfword-aligned X and Y DTCM addresses, both
       word parities (the halfwords in bank 0 then 1 and in bank 1 then 0), load-use
     - dsp_ld32 (section 1)
     - N S
     - ``cg_class.cp_class_slot.load_*``
   * - address-register word load in POSTM, POSTI, PREM, PREI, IDXI, IDXR on a modulo buffer
       whose base (6, 4, 2 mod 8) and length (14, 12, 10 bytes) are not powers of two; the load
       at the last halfword wraps inside the access, its upper word in the other bank and in the
       same bank (second read), forward and backward; pointer update of the post-modify with
       the wrap; two passes one load per cycle
     - dsp_ld32 (section 2)
     - N S
     - ``cg_amode.cp_mode_dir.*_load``, ``cg_update.cp_update.wrap_fwd``, ``wrap_bwd``
   * - dual X/Y load with each half at each of the four halfword positions (16 combinations),
       back to back, both halves wrapping in one instruction (X other bank, Y same bank),
       35 more with a wrap in most of them
     - dsp_ld32 (section 3), loop_fir_circ, fir_circ_axi
     - N S
     - ``cg_amode.cp_mode_dir.dual_load``
   * - store-buffer forwarding into halfword-aligned loads: a store overlapping the upper word
       only, the lower word only, both, halfword and byte stores, the youngest of two stores,
       the wrapped upper halfword (same and other bank), both halves of a dual load; the
       circular FIR's last dual load of each output reads the sample stored by that output
     - dsp_ld32 (section 4), loop_fir_circ
     - N S
     - ``cg_hazard.x_kind_dist.load_*``
   * - misaligned faults that remain, mtval = the access address, no write, no pointer update:
       data-side ITCM, AXI space, core-local region, crossing the X DTCM end and the Y DTCM end
       (LW, FLW, AR word load, each dual-load half), odd addresses, LH/LHU odd, SW, FSW and SH,
       a modulo wrap to an odd address (buffer end odd), PREM onto an odd address, a dual-load
       half in the ITCM; a halfword-aligned X half in Y DTCM is an access fault
     - dsp_ld32 (section 5)
     - N S
     - ``cg_trap.cp_cause.load_misaligned``, ``store_misaligned``, ``load_access``
   * - predicated-off halfword-aligned and would-fault loads (dynamic and static predicates):
       no access, no fault, no pointer update
     - dsp_ld32 (section 6)
     - N S
     - ``cg_pred.x_kind_truth.*``
   * - PMP of the two halfwords in user mode (NA4 entries around denied words): LW and FLW with
       the lower or the upper halfword denied, the address-register word load whose modulo
       wrap puts the upper halfword in a denied word (the linear load at the same address
       allowed), the dual load with the X or the Y upper halfword denied and both halves
       denied (X reported); mtval the access address, nothing written, no pointer update; the
       same loads performed in machine mode
     - dsp_ld32_pmp
     - N S
     - ``cg_trap.cp_cause.load_access``

No cover point of ``od_coverage`` distinguishes a load's halfword alignment or a wrap inside
the access; the sections of ``dsp_ld32`` reach each case by construction (fixed addresses).

Circular FIR (``loop_fir_circ``, program ``dv/tests/cases/loop_fir_circ.S`` with
``dv/tests/cases/fir_circ_kernel.inc``): the requirements' 64-tap Q15 FIR over 256 outputs
with its delay line as a modulo buffer in X DTCM (base 2 mod 8, length 140 bytes), one new
sample per output stored through a modulo post-increment, the window start advancing one
halfword per output, so the packed dual loads alternate between word and halfword alignment
and wrap inside the access at the buffer end (its last halfword and its base are in different
banks: no extra cycle by the rule of the instruction-set page); coefficients in Y DTCM, outputs
to Y DTCM. Samples and coefficients come from a linear congruential generator in the program;
the 256 outputs are compared one by one, and by their checksum, with the same filter in plain
RV32IM in the same program (``circ_ref``: LH, MUL, ADD, SRAI and compares, no extension
instruction). Measured as ``loop_fir`` (three runs, the difference of the 64-tap and 16-tap
runs isolates the inner loop):

.. list-table::
   :header-rows: 1
   :widths: 44 20 18 18

   * - figure
     - test, index
     - limit
     - measured
   * - inner-loop instructions per cycle x 100
     - loop_fir_circ #0
     - >= 190
     - 200
   * - inner-loop MACs per cycle x 100 (three MACDs of two MACs per three cycles at one bundle
       per cycle; in this kernel the figure equals #0)
     - loop_fir_circ #1
     - >= 200
     - 200
   * - ITCM line reads after the first pass of the output loop
     - loop_fir_circ #2
     - = 0
     - 0
   * - whole-filter cycles per tap x 100, cycles of the filter, loop-buffer hits, ITCM reads with
       the loop exit, output checksum
     - loop_fir_circ #3 to #7
     - informative
     - 91, 14872, 11511, 5, -19014
   * - circular FIR slowed by writes / reads / both
     - fir_circ_axi #0, #1, #2
     - <= 1000
     - 0, 0, 0
   * - beats per cycle into Y DTCM during the circular FIR: writes / reads / both
     - fir_circ_axi #3, #4, #5
     - >= 500
     - 679, 679, 707
   * - core cycles of the circular FIR without traffic, with writes / reads / both
     - fir_circ_axi #6 to #9
     - informative
     - 14872 in all four
   * - sensor-hub: circular FIR slowdowns, beats per cycle, cycles (no limits)
     - fir_circ_axi_sensor #0 to #9
     - informative
     - 0, 2, 2; 665, 660, 706; 14872, 14872, 14876, 14876

FIR under slave bursts with the circular filter (``fir_circ_axi``, class ``fir_axi``, program
``dv/tests/cases/fir_circ_axi.S``): the program of ``fir_axi`` with the circular kernel; the
same five runs, windows, commands and figures, and the same limits in npu-control (slowdown <=
1000, beats per cycle >= 500 in each traffic window); the sensor-hub run
(``fir_circ_axi_sensor``) reports its figures without limits, as ``fir_axi_sensor``. The reference outputs are computed once by ``circ_ref``;
every run's outputs are checked against their checksum. The delay line's halfword-aligned dual
loads hold both X DTCM banks in half of the outputs; the traffic goes to the Y banks the
coefficient reads use.

Measured with ``make DV_BUILD=<build> <build>/run/<cfg>/<test>.result`` on the design with the
load-store unit's halfword-aligned loads built: ``dsp_ld32`` (N), ``dsp_ld32_pmp`` (N, S),
``loop_fir_circ``, ``fir_circ_axi`` and ``fir_circ_axi_sensor`` passed, with the figures above;
``dsp_ld32`` (S) passes since the load-store unit's assertions are disabled in reset (before,
they fired at the first clock edge under some seeds' random initial state). The model-only runs
of the four programs pass in both configurations. On a design without that change
``dsp_ld32``, ``dsp_ld32_pmp``, ``loop_fir_circ`` and ``fir_circ_axi`` fail (npu-control,
run) at their first
halfword-aligned 32-bit load, which such a design faults while the model performs it.

F extension
-----------

Directed programs ``f_*`` (``dv/tests/cases``) check every result and every flag against values
worked by hand from the F specification and IEEE 754-2019 (``ft*`` checks of ``od_test.h``), on
top of the scoreboard's comparison of every record with the model; the (Q) programs also ran
on QEMU, whose results agreed with every hand-worked value. Cover points are those of
``cg_fp``, ``cg_fp_hazard`` and the FP bins of ``cg_class`` and ``cg_pair``.

.. list-table::
   :header-rows: 1
   :widths: 35 35 8 32

   * - feature
     - tests
     - cfg
     - cover points
   * - FADD.S, FSUB.S: ties and near-ties in every static mode, signed zeros of exact sums,
       infinities, NaN operands (canonical result, NV only for signaling), overflow of max + max
       and at the threshold (half and a quarter ulp above max) in every mode, subnormal sums
     - f_arith_add (Q)
     - N S
     - ``cg_fp.cp_op.add``, ``sub``, ``cg_fp.cp_rm.*``, ``cg_fp.cp_of.raised``
   * - FMUL.S, FDIV.S, FSQRT.S: exact and inexact results in every mode, 0 x inf, 0/0, inf/inf,
       division by zero (DZ, both signs of zero), sqrt of -0, negative values and -inf,
       subnormal operands and results, 2^-150 ties, both sides of tininess after rounding
       ((2^24 - 1) x 2^-150 with UF, (2^25 - 1) x 2^-151 without UF in RNE, RUP, RMM)
     - f_arith_mul (Q)
     - N S
     - ``cg_fp.cp_op.mul``, ``div``, ``sqrt``, ``cg_fp.cp_uf.raised``, ``cp_dz.raised``,
       ``cg_fp.cp_rclass.*subnormal``
   * - FMADD.S, FMSUB.S, FNMSUB.S, FNMADD.S: one rounding ((1 + 2^-12)^2 - 1,
       (1 + 2^-23)^2 - (1 + 2^-22)), 2 x max - max, 0 x inf with a quiet NaN addend (NV),
       inf - inf, exact zero signs in RNE and RDN, tiny addends and products
     - f_arith_fma (Q)
     - N S
     - ``cg_fp.cp_op.fma``
   * - FMIN.S, FMAX.S (-0 < +0, one or two NaNs, signaling NaN NV), FSGNJ*.S (payloads kept),
       FEQ.S (quiet), FLT.S and FLE.S (signaling), FCLASS.S of all ten classes
     - f_arith_cmp (Q)
     - N S
     - ``cg_fp.cp_op.minmax``, ``sgnj``, ``cmp``, ``fclass``, ``cg_fp.cp_nv.raised``
   * - FCVT.W.S, FCVT.WU.S (every mode, ties, saturation at 2^31, -2^31, 2^32, negative values
       that round to 0, NaN and infinities), FCVT.S.W, FCVT.S.WU (ties at 2^24 + 1 and
       2^24 + 3 in every mode, the 32-bit limits), FMV.W.X and FMV.X.W of signaling NaNs
     - f_arith_cvt (Q)
     - N S
     - ``cg_fp.cp_op.cvt_w_s``, ``cvt_s_w``, ``mv_x_w``, ``mv_w_x``
   * - dynamic rounding (DYN under frm 0 to 4, a static mode under another frm), ``fflags``,
       ``frm``, ``fcsr`` write masks and every CSR form, flags accrued across instructions and
       never cleared by the FPU, fflags read right after its producers
     - f_round (Q), f_hazards (Q)
     - N S
     - ``cg_fp.cp_rm.dyn``, every ``cg_fp.cp_*.raised``
   * - compiler-generated F code (gcc -O2, ilp32f): float arguments and results in FPRs,
       callee-saved FPRs spilled with C.FSWSP/C.FLWSP, constants from .rodata, a float FIR with
       fused multiply-adds checked against the same FIR in integer arithmetic, a biquad,
       square roots, division, conversions, fminf/fmaxf/fabsf/copysignf
     - f_c_kernels (Q)
     - N S
     - ``cg_class.cp_class_slot.fp_*``, ``fpmem_*``
   * - reserved rounding modes (rm 5, 6; DYN with frm 5, 6, 7) on every rounding instruction,
       the non-rounding instructions legal under frm 7, reserved formats and encodings
       (fmt D/H/Q, RV64 conversions, nonzero rs2, FLD/FSD): illegal instruction, nothing written
     - f_illegal
     - N S
     - ``cg_trap.cp_cause.illegal``
   * - ``mstatus.FS``: reset Off, SD, misa.F; every F instruction (32-bit and compressed) and
       every FP CSR access illegal while Off; the four values written; Dirty set by every FPU
       instruction, FLW, C.FLW, C.FLWSP and FP CSR write, kept by FSW, C.FSW, C.FSWSP, CSR
       reads, trapping F instructions, a trap and MRET; in user mode: F and the FP CSRs legal
       with FS = Initial (Dirty set), illegal with FS = Off
     - f_fs, f_fs_user
     - N S
     - ``cg_trap.cp_cause.illegal``
   * - FLW/FSW to X DTCM, Y DTCM, ITCM (both banks, negative offsets) and AXI space, payloads
       kept, store-to-load forwarding between FSW, SW, SB, SH, LW, LB, LHU and FLW, C.FLW,
       C.FSW, C.FLWSP, C.FSWSP
     - f_ldst (Q), f_ldst_fault
     - N S
     - ``cg_class.cp_class_slot.fpmem_*``
   * - misaligned FLW/FSW (also in AXI space and compressed): address-misaligned, no FPR or
       memory written; FLW/FSW to the core-local region: access faults
     - f_ldst_fault
     - N S
     - ``cg_trap.cp_cause.load_misaligned``, ``store_misaligned``, ``load_access``,
       ``store_access``
   * - FP define-use at distance 1 to 5, dependent FMA chains back to back and interleaved, FLW
       load-use into arithmetic, FSW data, FMV.X.W, compares, FCVT; FP results into ALU,
       branch, load address and store data; GPR results into FMV.W.X and FCVT.S.W; two FPR
       writers in flight; F instructions paired with slot-0 instructions in both orders
     - f_hazards (Q), rand_fp_mix_1/2, rand_fp_user_1/2 (Q)
     - N S
     - ``cg_fp_hazard.x_kind_dist.*``, ``cg_pair.cp_pair.*_fp``, ``fp_*``,
       ``cg_class.cp_class_slot.fp_slot1``
   * - FDIV.S and FSQRT.S cancelled by the exception of an older load (misaligned, access
       fault, misaligned store) while iterating, and replayed; a handler that changes the
       operand; pipelined F instructions killed behind a trapping load write no FPR and accrue
       no flag; an older F instruction commits before the trap
     - f_cancel
     - N S
     - ``cg_trap.cp_cause.*``
   * - constrained-random F streams with int/FP moves, FLW/FSW and their compressed forms mixed
       with the integer, memory, SIMD, predication, address-register, dual-load and MAC streams,
       every rounding mode, frm rewritten, fflags read back and cleared
     - rand_fp_mix_1/2, rand_fp_user_1/2 (Q)
     - N S
     - every ``cg_fp`` point
   * - random F exceptions resumed by the skip handler: misaligned FLW/FSW, FLW/FSW access
       faults, reserved static rounding modes, DYN under a reserved frm, a trapping load right
       before FDIV/FSQRT (cancel and replay), mixed with F and integer streams
     - rand_fp_exc_1/2
     - N S
     - ``cg_trap.cp_cause.*``
   * - reset asserted while an F stream runs (FS back to Off, fflags and frm to 0, the FPU
       pipeline and a running divide dropped), program rerun from the boot address
     - reset_mid_fp
     - N S
     - (the test passes only when the program completes after the reset)

An interrupt cancelling FDIV/FSQRT is covered by irq_fdiv (Interrupts and the shadow stack,
below). Not tested: FP state across interrupt entry with a handler that uses the FPU (no
directed program has one; the storms' handlers are integer only); a debug halt during an F
instruction.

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
   * - table-driven control code: IPC 1.1 (section Control-code IPC below)
     - ctrl_ipc #0, ctrl_ipc_asm #0
     - >= 110
   * - independent FMADD.S at one per cycle (Floating-point unit page: throughput one per
       cycle; slot 1 takes one FP instruction per cycle)
     - f_perf_fma #0
     - >= 100
   * - F instructions paired with slot-0 instructions in both orders (FMADD;ADDI, ADDI;FMADD,
       FLW;FADD, FADD;FLW, FSW;FMUL, FMUL;FSW)
     - f_perf_fma #1 to #6
     - every figure >= 190
   * - dependent FMADD.S chain: latency ``FPU_LAT_FPR`` = 4 (hundredths of a cycle per
       instruction)
     - f_perf_fma #7
     - = 400
   * - FDIV.S and FSQRT.S: 30 cycles in E1 whatever the operands; independent ones 30 cycles
       apart, dependent ones 33 (the consumer enters E1 4 cycles after the last E1 cycle);
       hundredths of a cycle per instruction
     - f_perf_ds #0 (FDIV), #1 (dependent FDIV), #2 (FSQRT), #3 (dependent FSQRT), #4 (FDIV of
       subnormal, infinite and NaN operands)
     - #0, #2, #4 = 3000; #1, #3 = 3300
   * - FP interlock latencies (hundredths of a cycle per iteration): FLW into FADD (latency 2,
       the next FLW pairing with the FADD), FMADD into FSW data (4), FMV.W.X into FMV.X.W and
       back (4 + 2), FCVT.S.W into FCVT.W.S and back (4 + 2), FLT.S into ADD (2, the next FLT
       pairing with the ADD)
     - f_perf_lat #0 to #4
     - #0 = 200, #1 = 400, #2 = 600, #3 = 600, #4 = 200

Measured by ``make dv-test`` with the design in the tree (npu-control): ``f_perf_fma`` #0 100,
#1 to #6 200 each, #7 400; ``f_perf_ds`` 3000, 3300, 3000, 3300, 3000; ``f_perf_lat`` 200,
400, 600, 600, 200: every figure at the specification's value.

Front-end timing
----------------

Programs written from the specification of the front end (doc/fetch.rst, E1 mispredict, Line
pairs and Interrupt vector read; doc/align.rst; doc/loop_buffer.rst; doc/hwloop.rst, Loop
setup; doc/trap.rst, Entry and return latency, cycle by cycle). Each figure is measured with
``mcycle`` by the program and checked by the test bench against the specification's value
(``+result_min`` / ``+result_max`` in the test list); every retired instruction is compared with
the reference model, and the programs check their loop results.

.. list-table::
   :header-rows: 1
   :widths: 44 24 8 24

   * - cover point (specification)
     - test, figures
     - cfg
     - limit (hundredths of a cycle)
   * - mispredicted forward conditional branch, target at halfword 0, 1, 2, 3 of its line,
       32-bit target instruction (at halfword 3 it straddles two lines): three cycles
     - perf_mispredict_align #0..#3
     - N S
     - = 300 each
   * - the same with a 16-bit target instruction
     - perf_mispredict_align #4..#7
     - N S
     - = 300 each
   * - mispredicted backward branch (taken, BTB miss), 32-bit and 16-bit targets at halfwords 0
       to 3
     - perf_mispredict_align #8..#15
     - N S
     - = 300 each
   * - mispredicted JALR (BTB miss), 32-bit and 16-bit targets at halfwords 0 to 3
     - perf_mispredict_align #16..#23
     - N S
     - = 300 each
   * - mispredicted forward branch inside a hardware-loop body held by the loop buffer: the
       target line and its successor from the buffer (the 16 measured passes read fewer than 16
       ITCM lines, a program check), 32-bit and 16-bit targets at halfwords 0 to 3
     - perf_mispredict_align #24..#31
     - N S
     - = 300 each
   * - interrupt entry to a handler whose 32-bit first instruction is at halfword 1, 2 or 3 (3:
       straddling two lines), against the aligned handler: the same entry cycles
     - irq_entry_align #0..#2
     - N S
     - = 0 each (cycles); every entry also held to 12 by the interrupt monitor
   * - LPSETUP (loop 0, count in x[rs1]) with the body's last parcel 0 to 4 lines after the
       setup's line (close): three cycles beyond the issue slot
     - loop_setup_close #0..#4
     - N S
     - = 300 each
   * - the same with LPSETUPI (loop 1)
     - loop_setup_close #5..#9
     - N S
     - = 300 each
   * - the boundary of the distance rule on the close side (setup at halfword 2 with offset 36,
       halfword 1 with 38, halfword 0 with 40), LPSETUP and LPSETUPI
     - loop_setup_close #10..#15
     - N S
     - = 300 each
   * - count zero (LPSETUP with x[rs1] = 0, LPSETUPI 0), body close and far: three cycles
     - loop_setup_close #16..#19
     - N S
     - = 300 each
   * - inner setup (LPSETUP, LPSETUPI of loop 0) with a close body inside the body of an outer
       loop, per inner setup
     - loop_setup_close #20, #21
     - N S
     - = 300 each
   * - LPSETUP (loop 0) and LPSETUPI (loop 1) with the body's last parcel 5, 6, 7 lines away
       (far): no cost beyond the issue slot, first and later back edges free
     - loop_setup_far #0..#5
     - N S
     - = 0 each
   * - the boundary on the far side (halfword 3 with offset 36, 2 with 38, 1 with 40), LPSETUP
       and LPSETUPI
     - loop_setup_far #6..#11
     - N S
     - = 0 each
   * - inner setup with a far body inside an outer loop, LPSETUP and LPSETUPI
     - loop_setup_far #12, #13
     - N S
     - = 0 each
   * - the whole 64-tap Q15 FIR over 256 samples, per-output overhead included: at most 0.65
       cycles per tap
     - loop_fir #3
     - N
     - <= 65
   * - the loop-buffer state never changes a cycle count (the requirements: every loop takes a
       known number of cycles; doc/architecture.rst, Determinism; doc/loop_buffer.rst;
       doc/interfaces.rst, ITCM fetch port): subroutines of n x (access, ADDI, ADDI), n = 12, 8
       or 4, with SW, SH/SB into the ITCM, SW or SH/SB into X DTCM, SW into Y DTCM, SW and LW in
       the ITCM, SW into X and LW from Y DTCM, timed cold (after LBCTL invalidate-all), warm
       (after a call of the same code) and after straight-line blocks of 4 and 16 lines; each
       figure is a state's count minus the cold count
     - lb_store_timing #0..#50
     - N S
     - = 0 each

How the figures are isolated:

* ``perf_mispredict_align`` runs in static prediction (``odcfg[0]``), so every prediction
  follows from the code and the BTB, which a routine of 64 lines of jumps to their own
  fall-through overwrites before every measured pass (no measured backward branch or JALR
  hits). A block is four units ``[T: fill, fill, fill, branch]``; the three fills have the
  target's length and are a dependency chain, so the time after the target does not depend on
  how the target's line pairs instructions (the one-instruction bundle after a target at
  halfword 3 is a pairing rule of the fetch page, not mispredict cost); the reference is the same
  instructions in the same bundles, straight-line (branches not taken, a JALR to its own
  fall-through). Figure = 100 x (block - reference) / 4. The loop-buffer blocks compare 18 with
  2 passes of a hardware loop (16 mispredicts) against the same for a straight-line body; the
  body starts with a chain increment, which never pairs with the last fill of the previous
  pass, so the pairing across the back edge does not depend on the line of that fill (by the
  align page a younger instruction in the line after the two that hold the older one waits).
* ``irq_entry_align`` reads ``mcycle`` just before asking the interrupt agent for a pulse 16
  cycles after the command, then runs straight-line ALU pairs in which the request is taken; the
  handler's first instruction reads ``mcycle``. Three runs per handler must agree; the figures
  are the differences to the aligned handler.
* ``lb_store_timing`` reads ``mcycle`` after a FENCE (the store buffer is empty) around a call,
  either in a stub at a 64-byte boundary (12 subroutines) or at the call site itself (5 of them
  again), and times each in its four states right after a call of the same code, so that the
  predictor holds the same entries; between that call and the timed one the program runs only
  LBCTL, the straight-line blocks and transfers on even lines, while the two transfers inside a
  stub's window (its JAL and the subroutine's return) sit on odd lines (the BTB is direct mapped
  on the low line-address bits, doc/fetch.rst). In sensor-hub only the lines allocated last stay
  in the 8-line buffer, so the warm state holds part of a body.
* The loop-setup blocks are dependency chains (one instruction per cycle, fetch as far ahead as
  the queue allows, the case of the distance rule); the reference has a chain increment of zero
  in the setup's place (it issues alone, as a setup does) and the body written out count times.
  Figure = 100 x (block - reference) / setups, over eight calls after a warm-up call.

The covergroups of ``od_coverage`` have no bins for the halfword of a redirect target or for
the loop-setup distance: the figures above are these features' cover points (each case is one
figure with its limit). The tests also hit ``cg_branch.cp_branch.branch_taken_forward``,
``branch_taken_backward``, ``cg_class.cp_class_slot.jalr_slot0`` and
``cg_irq_entry.cp_class.ext_edge``.

Measured with the design in the tree, npu-control and sensor-hub alike (the result targets
``build/<dir>/run/<cfg>/<test>.result`` of these tests, which stop at the first figure out of
its limits, and ``dv/scripts/run_test.py`` without the limits to see every figure):
``perf_mispredict_align`` 300 in every case but a 32-bit target at halfword 3, 400 (#3, #11,
#19, #27); ``irq_entry_align`` 0, 0, 1 (the monitor: 7, 7, 7 and 8 cycles); ``loop_setup_close`` and ``loop_setup_far`` 800 in every case (900 for a
setup at halfword 1, whose successor then straddles two lines): LPSETUP serializes and
refetches; ``loop_fir`` #3 87. All four programs and ``loop_fir`` fail and are listed in
``dv/tests/known_failures.list``. ``lb_store_timing``: 0 in all 51 figures in both configurations.

Control-code IPC
----------------

Requirement (npu-control): a table-driven control-code test reaches an IPC of 1.1. Two
programs run the same work: ``ctrl_ipc`` (``dv/tests/cases/ctrl_ipc.c``, built by the C rule of
``dv/dv.mk``: gcc -O2, ``-march=rv32imfc_zicsr_zifencei``, compressed code) and ``ctrl_ipc_asm``
(``dv/tests/cases/ctrl_ipc_asm.S``, written by hand, compressed code allowed).

* Command sequencer: 64 descriptors of 4 bytes (opcode, destination, source, immediate) in
  DTCM over an 8-word register file in DTCM; opcodes MOV, ADD, SUB, XOR, SHL, SHR, ACC and a
  conditional skip. The C build dispatches through a dense ``switch`` that gcc turns into a jump
  table in ``.rodata`` (a bounds check, a load and one shared ``jr``); the assembly build keeps
  the table in DTCM and repeats the decode and the ``jr`` at the end of every handler (threaded
  dispatch: one BTB entry per handler).
* Table-driven state machine: a frame decoder (flag, escape, address byte, summed body) over a
  192-byte pseudo-random stream in DTCM; next state and action from tables in DTCM indexed by
  state and input class, the action dispatched by a ``switch`` (C) or a table of handler
  addresses (assembly). The C build classifies the byte by compares, the assembly build by a
  256-byte class table.
* Measurement: one warm-up pass of both (trains the BTB, the bimodal table and the return
  stack), then minstret and mcycle are read, four passes run, and mcycle and minstret are read
  again. The figure is retired instructions x 100 / cycles over that region (integer division),
  the CSR reads and the loop control of the bracket included (a few instructions out of more than
  ten thousand). Figure #0 is the sequencer and the state machine together (the requirement's
  figure), #1 the sequencer alone, #2 the state machine alone, each over four passes after the
  warm-up. Figures #3 to #8 explain #0 and have no limits: its retired instructions, its cycles,
  and the event counts of mhpmcounter6 (mispredicts), mhpmcounter5 (dual-issue groups),
  mhpmcounter9 (interlock cycles) and mhpmcounter7 (bank conflicts) over it (read just outside
  the minstret/mcycle bracket). Every pass must give the warm-up
  pass's checksums (else the program fails), and every retired instruction is checked by the
  scoreboard against the reference model.
* Limits (``dv/tests/tests.list``): ``ctrl_ipc`` and ``ctrl_ipc_asm`` on npu-control,
  figure #0 >= 110. ``ctrl_ipc_sensor`` and ``ctrl_ipc_asm_sensor`` run the same programs on
  sensor-hub (8 KB ITCM, 4 KB XDTCM; 8 BTB entries, 64 counters, 2 return-stack entries) and
  report the figures without a limit.

Measured with ``make dv-test`` (results of ``build/<dir>/run/<cfg>/ctrl_ipc*.result``; the
figures after #0 from the same images run without limits, since the test bench ends the test at
the first figure out of its limits):

.. list-table::
   :header-rows: 1
   :widths: 28 9 9 9 9 9 9 9 9

   * - test (configuration)
     - #0
     - #1
     - #2
     - instr.
     - cycles
     - mispr.
     - interl.
     - bank
   * - ctrl_ipc (npu-control)
     - 110
     - 105
     - 112
     - 22121
     - 20087
     - 421
     - 1959
     - 48
   * - ctrl_ipc_asm (npu-control)
     - 107
     - -
     - -
     - 15072
     - -
     - -
     - -
     - -
   * - ctrl_ipc_sensor (sensor-hub)
     - 105
     - 100
     - 107
     - 22121
     - 21030
     - 714
     - 1960
     - 60
   * - ctrl_ipc_asm_sensor (sensor-hub)
     - 104
     - 120
     - 98
     - 15072
     - 14445
     - 550
     - 2136
     - 192

``ctrl_ipc`` meets the 1.1 (23 cycles to spare); ``ctrl_ipc_asm`` misses it and fails (listed
in ``dv/tests/known_failures.list``); a failing program stops at its first figure below the
limit, so only its #0 is reported (the dashes). Figures of the tree with the line pairs and the
indirect target table (``make test``). Every retired instruction matched the reference model.
The figures are those of the predictor with the indirect target table (doc/fetch.rst); with the
BTB, the bimodal table and the return stack alone they were 105 (701 mispredicts in 21003
cycles) and 102 (545 in 14653), on sensor-hub 103 (838) and 101 (594). Where the cycles go in
region #0 of ``ctrl_ipc``: 421 mispredicts at three bubbles each are 1263 cycles (6 %), 1955
interlock cycles (10 %). The mispredicts left come from the sequencer's jump-table dispatch (one
shared JALR whose target, the next opcode, depends on more path contexts than the table has
entries), from the data-dependent compares of the input byte and, less, from the state
machine's dispatch; the interlocks from the dependent chain descriptor load, index, jump-table
load, JALR. The threaded dispatch of ``ctrl_ipc_asm`` gives the sequencer 1.32, but its decoder,
one dispatch JALR per input byte whose target follows from a class-table load (no branch tells
the path history the input class), runs at 0.98. On sensor-hub the 8-entry BTB and table and the
64-counter bimodal table add aliasing (714 and 550 mispredicts).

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
   * - throughput into Y DTCM during the 64-tap FIR of loop_fir, core slowdown
     - fir_axi, fir_axi_sensor
     - N S
     - figures below (limits in npu-control); R data against the shadow, the filter's
       checksum in every run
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
   * - 64-tap FIR slowed by writes / reads / both
     - fir_axi #0, #1, #2
     - <= 1000
     - 0, 0, 0
   * - beats per cycle into Y DTCM during the 64-tap FIR: writes / reads / both
     - fir_axi #3, #4, #5
     - >= 500
     - 530, 530, 553
   * - core cycles of the 64-tap FIR without traffic, with writes / reads / both
     - fir_axi #6 to #9
     - informative
     - 9743 in all four

FIR under slave bursts (``fir_axi``, class ``fir_axi``, program ``dv/tests/cases/fir_axi.S``):
the program runs the 64-tap Q15 filter of ``loop_fir`` over 256 outputs (its ``run_fir``, data and checksum, shared through ``dv/tests/cases/fir_kernel.inc``) five times: a warm-up and a run without traffic,
then one run under each traffic phase, each phase started 200 cycles before its run. The agent
streams 64-bit INCR bursts of 16 beats, full strobes, no idle cycle, B and R always ready:
writes into a 2 KB Y DTCM region the program reserves and never accesses (the case of a DMA
filling the next block), reads over the 128 bytes of coefficients (the words the filter's dual
loads read, so the slave competes for the same banks in the same cycles; read only, so the
filter's result is unchanged and every beat is checked against the image), and both together.
The slowdown is the program's ``mcycle`` count of the filter (``run_fir``) against the run
without traffic in the same simulation, so the comparison needs no second test; the beats are
the W and R handshakes into Y DTCM counted by the monitor between the program's BEGIN and END
commands (windows of the filter's run, the call included); the runs without traffic must
show none. The filter reads one Y word in about 0.58 of its cycles (8192 dual loads in 14099
cycles: per-output overhead between inner blocks), so the slave exceeds the 0.5 beats per cycle
of the alternating-bank case. The limits apply in npu-control (``fir_axi``); the sensor-hub run
(``fir_axi_sensor``) has none and its figures are informative. Measured with ``make dv-test``
restricted to ``fir_axi``, ``fir_axi_sensor`` and ``loop_fir`` (all passed).

Interrupts and the shadow stack
-------------------------------

Agent and checks in doc/verification.rst (Interrupt agent). Every test below is of class
``irq``: the controller is checked against its model in every cycle, every retired instruction
against the reference model, every entry against the bound of 12 cycles and every interrupt
return and tail chain against the bound of 8 (doc/trap.rst, Entry and return latency); the test
fails when the events it was written for did not happen (``+irq_min_*``). Programs in
``dv/tests/cases/irq_*.S`` use the macros of ``dv/sw/od_irq.h`` and the shipped handlers of
``sw/od_ss_handlers.S`` (``od_ss_trap_vector`` on ``mtvec``).

.. list-table::
   :header-rows: 1
   :widths: 35 25 8 32

   * - feature
     - tests
     - cfg
     - checks, cover points
   * - entry and return per source class: external level (held until the handler has it
       dropped), external edge, machine timer, software interrupt; mcause, odlevel, in-service
       bit, MPP and MPIE in the handler; an entry from user mode and the return to it
     - irq_basic
     - N S
     - ``cg_irq_entry.cp_class.*``, ``cg_irq_event.cp_kind.from_user``
   * - bus error: AXI write error (SLVERR from the slave agent) as the imprecise bus-error
       interrupt, BERRST and BERRADDR read and cleared by the handler, two errors (overflow bit,
       first address kept); AXI load error as a precise load access fault with mtval
     - irq_berr
     - N S
     - ``cg_irq_entry.cp_class.bus_error``
   * - masking: mstatus.MIE, mie.MEIE, mie.MTIE, odthresh, odlevel (no entry while masked, the
       entry when unmasked); WFI with MIE set (the handler runs before the next instruction) and
       clear (wake without entry, mip.MEIP, the entry when MIE is set)
     - irq_mask
     - N S
     - program checks; controller checker
   * - a mask (odthresh = 15, mstatus.MIE = 0, mie.MEIE = 0) written while a request arrives,
       32 phases each: no entry at an interrupt point after the committed mask write
     - irq_mask_race
     - N S
     - handler check of the return PC; the model's legality check of every entry
   * - preemption for every pair of levels 1 <= L < P <= 15, no preemption for P = L and
       P = L - 1 (then a tail chain at the return)
     - irq_preempt
     - N S
     - ``cg_irq_pair.cp_pair.*`` (105 bins), ``cg_irq_event.cp_kind.tail_chain``
   * - late arrival (two pin pulses 1 to 6 cycles apart), tail chain, no chain when the pending
       source is not above the threshold
     - irq_chain_late
     - N S
     - ``cg_irq_event.cp_kind.late_arrival``, ``tail_chain``
   * - nesting to depth + 1 and depth + 2: overflow traps, od_ss_spill, retake; underflow,
       od_ss_fill, pop; the static flags and odlevel of every level after its nested handler
       returned; both stacks empty at the end
     - irq_nest
     - N S
     - ``cg_irq_event.cp_kind.overflow``, ``underflow``
   * - priority morphing up (taken when the effective priority passes odlevel, 100 to 160 cycles)
       and down (CTRL[19:16] seen falling to the limit), base priority after the claim
     - irq_morph
     - N S
     - controller checker (effective priority every cycle)
   * - core-local registers: INFO, CTRL and MINT of every source, PEND, PCLR, INSERV, byte and
       halfword accesses, MSIP, MTIME, MTIMECMP (reset value), BERRST and BERRADDR at reset,
       TCMSTARVE (reset 10, written, restored), unmapped offsets as precise access faults
     - irq_regs
     - N S
     - program checks against the register map; every response against the model
   * - entry latency in the worst case (divide in flight, MAC in E2, loop end, four stores
       draining to the ITCM), 48 request phases; return latency
     - irq_latency
     - N S
     - bounds; ``cg_irq_ctx.cp_ctx.*``
   * - entries during FDIV.S and FSQRT.S in E1 (a chain of two of each and a dependent FADD,
       48 request phases two cycles apart): the take cancels the iteration, the instruction is
       replayed after the return, its result and flags as without the interrupt; every E1 cycle of
       an FDIV.S, an FSQRT.S and a DIV: irq_sweep_div (Interrupt sweeps)
     - irq_fdiv
     - N S
     - bounds; every record against the model; program checks of results and fflags
   * - random interrupt storms (edge and level pins, priorities 1 to 7, nesting past the depth)
       over the random streams dsp_mix_1, mem_alias_1, exc_mix_1, mac_mix_1, hwloop_mix_1
     - irq_storm_dsp_mix, irq_storm_mem_alias, irq_storm_exc_mix, irq_storm_mac_mix,
       irq_storm_hwloop
     - N S
     - every instruction against the model; bounds
   * - reset asserted under interrupt traffic, program rerun from the boot address
     - irq_reset
     - N S
     - controller checker through the reset; the program completes

Interrupt latency figures, measured by the interrupt monitor in every test of the list above
(``make dv-test``, then ``make dv-irq-latency`` prints each test's ``IRQWORST`` line). Entries
count from the synchronized request to the handler's first instruction in D (bound 12),
returns and tail chains from the MRET's issue to the target in D (bound 8). Measured with the
design in the tree, the same in both configurations unless noted:

.. list-table::
   :header-rows: 1
   :widths: 30 30 13 13 14

   * - test
     - entries measured (held to the bound), npu / sensor
     - worst entry
     - worst return
     - worst chain
   * - irq_basic, irq_mask, irq_berr, irq_morph
     - 5, 7, 2, 2 (all)
     - 7 (irq_morph 6)
     - 6
     - \-
   * - irq_mask_race
     - 96 (96)
     - 9
     - 6
     - \-
   * - irq_latency (48 phases: divide, MAC, loop end, ITCM store drain)
     - 48 (48)
     - 7
     - 6
     - \-
   * - irq_fdiv (48 phases over two FDIV.S and two FSQRT.S; every return goes to one of them)
     - 48 (48)
     - 7
     - 6
     - \-
   * - irq_preempt
     - 239 (239)
     - 7
     - 6
     - 8
   * - irq_chain_late
     - 9 (9; 6 began during another sequence)
     - 7
     - 6
     - 8
   * - irq_nest
     - 14 (14) / 10 (10)
     - 7
     - 6
     - \-
   * - irq_corner_loop, irq_corner_mac, irq_corner_ovf_morph
     - 64, 40, 6 (all) / 64, 40, 4 (all)
     - 7
     - 6
     - \-
   * - storms (dsp_mix, mem_alias, exc_mix, mac_mix, hwloop, cmac_bf16) and irq_reset
     - 33 to 272 per test and 0 to 10 by a tail chain (npu), 15 to 138 and 0 to 5 (sensor)
     - 9 (mac_mix 7; sensor cmac_bf16 8)
     - 6
     - 8
   * - irq_sweep_entry
     - 378 (378; 176 began during another sequence, 66 late arrivals)
     - 7
     - 6
     - 8
   * - irq_sweep_first
     - 87 (87; 40)
     - 7
     - 6
     - 8
   * - irq_sweep_ret
     - 222 and 2 by a tail chain (224; 4)
     - 8
     - 6
     - 8
   * - irq_sweep_chain
     - 213 and 10 by a tail chain, 4 of these late arrivals into the chain (223; 32)
     - 8
     - 6
     - 8
   * - irq_sweep_div
     - 168 (168)
     - 9
     - 6
     - \-

The monitor holds every entry to the bound, those that begin during another sequence and the
late arrivals into a tail chain included (doc/verification.rst, Latency monitor). Run on this
tree, 2026-12-19, with the monitor that measures a late arrival into a tail chain (reported on
the chaining MRET's record) as the entry of the source finally chained: the 33 tests of the
list with interrupts (the ``irq_*`` tests, ``pmp_irq``, ``dbg_irq``, ``dbg_irq_r``,
``dbg_irq_chain``, ``mut_irq_mispredict``, ``ecc_v_dtcm``) in both configurations (``make -k
-j2 build/dv/run/CFG/TEST.result``): 66 passed, 0 failed, no bound violation; the figures
above, the same in both configurations unless noted; irq_regs makes no entry.

The nominal figures of the specification's cycle table are 7 (entry), 6 (return) and 8 (tail
chain); the worst cases of 9 (storms, irq_mask_race) are entries whose take waited for a
serializing instruction (a CSR access) in E2 or W, which the take rule of doc/trap.rst requires
(one storm entry of this kind was traced instruction by instruction).

Interrupt sweeps
~~~~~~~~~~~~~~~~

The entry bound holds for every request that is the highest enabled pending one when it
arrives synchronized, including one that arrives during another entry, a return, a tail chain
or the first cycles of a handler (architecture, decisions of the second design review). The
monitor holds every entry to 12 cycles, those that begin during another sequence and the
entries made by a tail chain included (doc/verification.rst, Latency monitor); the sweep tests
place a second request at every cycle around each kind of sequence. Programs
``dv/tests/cases/irq_sweep_*.S``; the first four share ``irq_sweep.inc``. Request A is source 8
(priority 6), request B source 9 (below A: priority 3, 5 in ``irq_sweep_chain``) or source 10
(above A: priority 9); both pulses come from one PAIR command (with PBASE), so their distance is
exact. A interrupts the worst-case load of ``irq_latency`` (a hardware loop with a divide, two
MACs, four ITCM stores filling the store buffer, an ITCM load and the loop end); A's handler
starts with a divide, a MAC and two ITCM stores and ends with a two-iteration loop of the same
kind whose loop end is the instruction before its MRET. Each trial checks that the loop ran all
its iterations and that A, B (and C) were entered once. The phases are checked on the design by
``od_irq_sweep`` (``IRQSWEEP`` lines): an offset counts from the event of an undisturbed trial
(calibration trials without B), and every offset from -4 to +12 must be reached for both
levels. Limits: every entry 12 cycles, every interrupt return and tail chain 8 (the monitor);
every record against the reference model.

.. list-table::
   :header-rows: 1
   :widths: 35 25 8 32

   * - feature
     - tests
     - cfg
     - checks, cover points
   * - B from 4 cycles before to 12 after A's synchronized request (an entry in progress), at 11
       phases of A in the loaded loop body: late arrival or preemption (B above), waiting for A's
       return and a tail chain or a take (B below); 378 trials
     - irq_sweep_entry
     - N S
     - bounds; ``IRQSWEEP`` offsets -4..12 of ``rise`` for sources 9 and 10
   * - B at gaps 0 to 40 from A, covering 4 cycles before to 12 after A's first handler
       instruction in D (a divide): preemption of the handler's first instructions (above),
       a tail chain at A's return (below); 86 trials
     - irq_sweep_first
     - N S
     - bounds; ``IRQSWEEP`` offsets -4..12 of ``first``
   * - B at gaps 0 to 63 from A, covering 4 cycles before to 12 after the issue of A's MRET,
       which pops back to the loaded loop: preemption of the handler's loaded loop or of the
       return (above), a tail chain or a take right after the pop (below); 132 trials
     - irq_sweep_ret
     - N S
     - bounds; ``IRQSWEEP`` offsets -4..12 of ``mret``
   * - the same around an MRET that tail-chains to C (source 11, priority 4, pending from A's
       handler): B below A and above C is the newest best candidate of the chain (late arrival
       into the chain, or a preemption of C's first instructions); B above A preempts; 132
       trials
     - irq_sweep_chain
     - N S
     - bounds, the chained entry from its request when the source was takeable before the MRET;
       ``IRQSWEEP`` offsets -4..12 of ``mret``
   * - a take in every E1 cycle of an FDIV.S, an FSQRT.S and a DIV, 56 request delays each
       behind a 12-addition delay chain: before the issue, the start cycle (cycle 1, the first
       cancel point), every iteration cycle, the done cycle (30 and 34, the last cancel point)
       and after it; the replayed result and flags
     - irq_sweep_div
     - N S
     - bounds; every record (the replayed operation's) against the model; program checks of
       the results and fflags; ``IRQSWEEP`` phases 1..30, 1..30, 1..34 of ``ops``

Independent comparison
----------------------

``make dv-qemu`` compares the commit log of every (Q) test (design and model) with QEMU's
per-instruction state log: PCs, GPR writes, FPR writes and ``fcsr`` (doc/verification.rst lists what
is and is not compared). ``make dv-spike`` compares the same logs with Spike's
(``--isa=rv32imfc --log-commits``): PCs, instruction words, GPR and FPR writes and ``fcsr``
(doc/verification.rst, Spike comparison). ``make dv-ref-run`` runs every program on the model alone; the directed
programs also check their results against values worked out from the specification, so a model error
and a design error that agree are still caught.

Debug port
----------

Test class ``od_test_dbg`` (``+test=dbg``, sequences ``od_test_dbg_*``, programs
``dv/tests/cases/dbg_*.S``; doc/verification.rst, APB agent and debug tests), written from
doc/debug.rst, doc/integration.rst and doc/tcm.rst. Every test runs in both configurations at
400:100 with a random debug-clock phase; ``dbg_cdc``, ``dbg_random``, ``dbg_mem_starve`` and
``dbg_mem_force`` also at 7.31 ns (``_r731``). In every test the APB checker applies the APB4 rules and the
port's PREADY rule, the mailbox fails a record retired while the core is halted, every halt is
checked for its cause and DPC (the next PC of the last retired instruction) and every resume
for STATUS and the first retired PC; the scoreboard compares every retired instruction with the
model, and the debug predictor every debug read. Cover points are those of ``od_dbg_coverage``.

.. list-table::
   :header-rows: 1
   :widths: 35 20 8 37

   * - feature
     - tests
     - cfg
     - cover points
   * - ID fields from the configuration (breakpoints, watchpoints, loop-buffer lines and ways),
       reset value of every register, every writable bit, unlisted bits read 0, CLR_RESET
     - dbg_regs
     - N S
     - ``cg_dbg_window.x_win_dir`` (id, status, ctrl, cause, err, mem_*, bp, wp)
   * - GPR, FPR, CSR and DPC windows of a halted core: reads, writes read back, x0, writes
       that take effect on resume (the program checks them), DPC write moves the resume point;
       loop-buffer lines read
     - dbg_regs, dbg_cdc, dbg_random
     - N S
     - ``cg_dbg_window.x_win_dir`` (gpr, fpr, csr, dpc, lb)
   * - every PSLVERR case with its ERR code: NOT_HALTED (GPR, FPR, CSR, DPC, STEP while
       running), ILLEGAL (unimplemented and illegal CSRs, read-only CSR write, odd DPC, two run
       commands, MEM_CTRL size 3), ACCESS (core-local region, AXI error window), DECODE
       (undefined addresses, entries beyond the configuration, PADDR[1:0], partial PSTRB,
       wrong direction), ALIGN; PRDATA 0; nothing changed; ERR kept across a good access and
       cleared by a write
     - dbg_err (RESET: dbg_reset)
     - N S
     - ``cg_dbg_err.cp_code.*``, ``cg_dbg_window.cp_outcome.slverr``
   * - halt and resume at random points, no retirement while halted, STATUS, DPC, HALT/RESUME
       back to back, RESUME of a running core, HALT of a halted core, halt on reset (cause
       RESET, DPC the boot address), a WFI woken by a halt
     - dbg_halt, dbg_random
     - N S
     - ``cg_dbg_cmd.x_cmd_state``, ``cg_dbg_halt.cp_cause.halt``, ``reset``
   * - single step: one retirement per step, 32-bit and 16-bit instructions, a jump, taken and
       not-taken branches, a call, a trapping instruction (DPC the trap entry) and its handler,
       an EBREAK under EBREAK_HALT (cause EBREAK, nothing retired)
     - dbg_step, dbg_random
     - N S
     - ``cg_dbg_halt.cp_cause.step``, ``ebreak``
   * - breakpoints: every index, odd halfword, the younger position of a pair, disabled, two on
       one PC (lowest index), the wrong path of a taken branch, the skip after a resume and the
       next pass of a loop
     - dbg_bp, dbg_random
     - N S
     - ``cg_dbg_halt.cp_cause.breakpoint``
   * - watchpoints: every index, load and store enables, a byte inside a halfword access, the
       address mask, the Y address of the dual load, two on one access, disabled; DPC after the
       access
     - dbg_wp
     - N S
     - ``cg_dbg_halt.cp_cause.watchpoint``
   * - EBREAK and C.EBREAK with EBREAK_HALT (DPC at them, mepc and mcause unchanged) and without
       it (breakpoint exception)
     - dbg_ebreak, dbg_step
     - N S
     - ``cg_dbg_halt.cp_cause.ebreak``
   * - memory window: every size in ITCM, X and Y DTCM and AXI space, running and halted,
       auto-increment, AXI error window; an ITCM write followed by the execution of the new
       instruction (no valid loop-buffer line keeps the old one)
     - dbg_mem, dbg_err
     - N S
     - ``cg_dbg_mem.x_size_dir``
   * - debug reads of a bank the core reads in every cycle while the AXI slave streams into the
       same DTCM: within ``7 + ceil((20 + (L + 1)) Tc / Td)`` debug cycles (15 at 10 ns, 18 at
       7.31 ns)
     - dbg_mem_starve, dbg_mem_starve_r731
     - N S
     - \-
   * - resets: core reset alone under APB traffic (configuration kept, IN_RESET, CORE_RESET,
       ERR_RESET), debug reset alone of a halted core (it runs on; configuration at reset
       values; a transfer across the reset), both; the program ends at its last point
     - dbg_reset
     - N S
     - ``cg_dbg_cmd.x_cmd_state`` (in_reset), ``cg_dbg_err.cp_code.reset``
   * - round-trip latency of local, core-side, GPR and memory accesses against the page's bounds;
       600 back-to-back mixed accesses returning the last value written
     - dbg_cdc, dbg_cdc_r731
     - N S
     - \-
   * - mixed random sequence over a random stream (halts, steps, GPR writes of random values
       into the stream's data registers, FPR writes and reads, memory writes of every size into
       the words the program loads and reads of them, AXI-space writes and reads through the
       BIU, ITCM reads against the image, loop-buffer reads, breakpoints on retired PCs); the
       predictor runs with ``strict_reads``: every GPR, FPR, CSR and memory read is checked
       against the model
     - dbg_random, dbg_random_r731
     - N S
     - every debug point above
   * - ``CMD`` writes while the core is held in reset: HALT, RESUME, STEP, CLR_RESET alone and
       with CLR_RESET give ERR_RESET, two or three run commands ERR_ILLEGAL, ``CMD`` = 0 no
       error; each within the core-side debug register bound, nothing changed (STATUS);
       HALT_ON_RESET set during the reset halts the core at the release despite a refused
       RESUME; CLR_RESET after the release
     - dbg_reset_cmd
     - N S
     - ``cg_dbg_cmd.x_cmd_state`` (every command in_reset)
   * - a core reset alone (three core cycles, 0.7 or 1.9 ns after a clock edge) swept across a
       ``MEM_DATA`` word read, one reset per read: an AXI-space word (read latency 8; resets 0
       to 95 core cycles after the read is queued and 0 to 31 after its AR handshake) and an X
       DTCM word (0 to 63 after queueing); every phase gives the word with ERR 0, or PSLVERR
       with ERR_RESET and PRDATA 0; at least one reset inside an access and one ERR_RESET per
       sweep (doc/debug.rst, Resets, "Core reset, debug side running")
     - dbg_reset_read
     - N S
     - ``cg_dbg_err.cp_code.reset``
   * - trace-window reads (TRRAMSZ, ``0x3824``) across a core reset: a read issued 40 core
       cycles into a core reset held 400 more cycles completes (PSLVERR or
       ``Cfg.trace_ram_bytes``) by 2000 core cycles after the release and the window works
       afterwards (TRRAMSZ, a TRSYNC write read back); the reset swept 0 to 47 core cycles
       after the read is queued, every read answered (doc/trace.rst, Registers; doc/debug.rst,
       Resets)
     - dbg_reset_trace
     - N S
     - \-
   * - a debug reset alone, asserted away from the core clock edges, while the core runs: across
       an EBREAK under EBREAK_HALT (0 to 24 core cycles after a point twelve instructions before
       it; the EBREAK traps exactly once whether or not it halted first; the core runs on,
       CTRL and CAUSE 0), and with HALT_ON_RESET set (running core, core halted on reset,
       the reset swept over the halt-on-reset window: the core runs from its DPC or the boot
       address); in every test every debug output into the core (run control, configuration,
       issue block, interrupt mask, watchpoint hits, register ports, loop-buffer read and
       invalidation, TCM and BIU debug requests, run commands) changes only at core clock edges
       outside the core reset (``od_dbg_rdc_checker``)
     - dbg_reset_ebreak, dbg_reset_hor
     - N S
     - \-
   * - a debug reset alone (three debug cycles, 0.3 + 0.55 k ns after a core clock edge, the
       core running and never reset) swept over configuration writes: CTRL with EBREAK_HALT,
       without and with HALT_ON_RESET, BP_ADDR, WP_ADDR, WP_MASK and WP_CTRL (every index in
       turn), every other configuration register written before; per register 24 phases from
       three core cycles before the write-enable edge of ``od_dbg_exec`` to three after it (the
       edge measured on a reference write of the same register just before) and 4 after the
       transfer's end. The write enable and the configuration as ``od_dbg_run`` and ``od_core``
       take it change only at core clock edges (``od_dbg_rdc_checker``); the register changes
       at the edge after the write enable rises; at the reset the configuration holds its old
       values (the swept register old or new: the write cancelled or completed, whole) until
       one edge, the second or third after the assertion, at which all of it is 0; it reads its
       reset values after the reset, the swept register its data when its transfer had not
       completed at the reset (a new access after it); no PSLVERR, the core runs on, a new write
       reads back; the sweep must put the reset in the decision cycle and in the cycle of the
       write for every register (doc/debug.rst, Resets)
     - dbg_reset_cfg
     - N S
     - \-
   * - a debug reset alone (three debug cycles, 0.3 + 0.55 k ns after a core clock edge, the
       core running) swept over ``MEM_DATA`` byte and halfword writes into ITCM, X and Y DTCM
       (per TCM 16 phases from the queueing of the transfer, 32 from the operation start of
       ``od_dbg_exec``, 16 from the debug request at the arbiter) and over word reads of the AXI
       space (read latency 24; 48 phases from the AR handshake, 16 from the queueing, 16 from
       the BIU debug request at the BIU): a transfer complete before the reset is not
       repeated, one not complete is performed again after it at the reset values of
       ``MEM_ADDR`` (0) and ``MEM_CTRL`` (word), so the word at address 0 takes its data (a
       write) or a read returns that word, and both registers read their reset values after
       the reset; an operation accepted by the access port for certain (its request presented
       at the reset, an AR handshake taken, or started by ``od_dbg_exec`` three or more core
       cycles before the reset) runs to its end without a result: the target word holds the
       merge, the AXI read is made once on the master port; otherwise the target word holds
       its old value or the merge, never part of it, and the AXI read is made at most once;
       the access repeated after the reset gives the merge or the AXI word, and a read of a
       second AXI word after the reset returns that word (no response of the abandoned read);
       every transfer completes, the scoreboard stays in step, the program ends normally; the
       TCM sweep must meet a presented request and a certain acceptance before the transfer's
       end in every TCM, the AXI sweep a presented BIU request and a reset after the AR
       (doc/debug.rst, Resets, "Debug reset, core running"; Register map)
     - dbg_reset_tcm_wr, dbg_reset_axi_rd
     - N S
     - \-
   * - Synchronizer skew at the first operation after a reset: one bit of
       ``u_op_hs.u_sync_req`` (operation start and tag) reaches ``od_dbg_access`` one core cycle after the other, in
       both directions (bench hook ``dv/tb/od_tb_skew.svh``, ``+sync_skew``; off in every other
       test); after power-on, a core reset, a debug reset and both resets the first operation
       is performed exactly once with its own answer: a MEM_DATA word write without PSLVERR,
       one debug write granted at the X DTCM arbiter, the word read back; after a core reset
       with HALT_ON_RESET a STEP without PSLVERR, one step command at ``od_dbg_run``, one
       instruction retired (the boot instruction), CAUSE STEP and its next PC as DPC. The same
       for ``u_apb_hs.u_sync_req`` of the trace window (request and tag) and the first TRRDATA read:
       no PSLVERR, TRRADDR advanced by 4 once, the word read again from the same offset is the
       one returned. Each case fails when the hook did not take effect (doc/common.rst,
       od_sync; doc/debug.rst, Resets; doc/trace.rst, Registers)
     - dbg_skew_tag, dbg_skew_start, dbg_skew_trc_tag, dbg_skew_trc_valid
     - N S
     - \-
   * - resets of every kind under continuous debug traffic: the core reset alone, the debug
       reset alone, both at the same instant, one asserted while the other is low (both orders)
       and one released as the other asserts (both orders, -300 to 300 ps apart), the first
       assertion at phases in 250 ps steps over a core period and over a debug period, random
       durations (a third shorter than two cycles of the reset's clock); the traffic: word reads
       and byte, halfword and word writes of the program's X DTCM, Y DTCM and AXI-space blocks
       through ``MEM_DATA``, halts with GPR reads (x0 and the values the program set), GPR reads
       of a running core, STATUS, CTRL, BP_ADDR, CLR_RESET. Every transfer within its bound
       (doc/verification.rst: local 2, core-side debug register ``7 + ceil(8 Tc / Td)``, GPR
       ``7 + ceil(16 Tc / Td)``, TCM ``7 + ceil((20 + L + 1) Tc / Td)``; after a core reset
       assertion the core-side debug register bound from it; after a debug reset release the
       bound plus 3 debug cycles and ``ceil(12 Tc / Td)``; AXI space and CMD have no figure:
       the hang bound); every read its value, or PSLVERR with PRDATA 0 and ERR_RESET near a core
       reset, or the word at address 0 when a debug reset reset ``MEM_ADDR`` (the transfer is a
       new access after it); every write done whole or not at all (read back in quiet time;
       TCM words at their image after a core reset); STATUS IN_RESET and CORE_RESET as the
       resets give them; after every episode the debug port works (halt with CAUSE and DPC, x0,
       s3, resume at DPC, ERR 0) (doc/debug.rst, Resets, Register map)
     - reset_mix_dbg
     - N S
     - ``cg_dbg_err.cp_code.reset``
   * - the same resets under continuous APB traffic to the trace window (doc/trace.rst,
       Registers): TRRDATA reads (the RAM, which the stopped trace never writes, learned at the
       start), TRRADDR, TRSYNC and TRTSPRE written and read back, TRCTRL, TRSTAT, TRLOST, TRTS,
       TRWPTR and TRRAMSZ read, an unlisted offset (PSLVERR in every state), STATUS and CTRL,
       while the program writes and reads back TRSTART and TRSTOP and reads TRRAMSZ, TRSTAT and
       the RAM window in the core-local region. Every transfer answered; PSLVERR only near a
       core reset, with PRDATA 0 and ERR unchanged; the registers at their reset values after a
       core reset, unchanged by a debug reset; a TRRDATA read across a debug reset advances
       TRRADDR once or twice and returns the word of its last take; after every episode the
       window and the debug port work (TRRAMSZ, a TRSYNC write read back, an ITCM word through
       ``MEM_DATA``, halt, resume)
     - reset_mix_trc
     - N S
     - \-
   * - FP state with ``mstatus.FS`` Off: fflags, frm and fcsr reads and writes refused with
       ERR_ILLEGAL, mstatus unchanged; FPR writes and reads complete and leave FS Off; with FS
       Initial an fcsr write completes and sets FS Dirty (SD); the program reads back f5, frm
       and fflags after the resume
     - dbg_fs
     - N S
     - ``cg_dbg_err.cp_code.illegal``
   * - breakpoints and a watchpoint inside an interrupt handler (cause, index, DPC, odlevel,
       mcause); a single step of the handler's MRET with a lower-priority source pending: the
       MRET alone retires, DPC is mepc (no tail chain during the step), no entry; the source
       is taken once after the resume
     - dbg_irq_chain
     - N S
     - ``cg_dbg_halt.cp_cause.breakpoint``, ``watchpoint``, ``step``
   * - debug reads, word writes and partial writes of a Y DTCM bank the core reads in every
       cycle (hardware-loop hammer, no AXI traffic): each access within ``7 + ceil((20 + (L +
       1)) Tc / Td)`` debug cycles and with a forced cycle of the arbiter during it (it needed
       the forced slot); values against the program's sequence and the bytes written
     - dbg_mem_force, dbg_mem_force_r731
     - N S
     - \-
   * - interrupts during a locking pass (doc/hwloop.rst, Interrupts, exceptions, debug: disarm;
       doc/loop_buffer.rst, Lock mode): six attempts, each one pass of a while-loop in lock mode
       whose routine writes PEND of an edge source and loads from AXI space (answered after 40
       cycles) in the line that holds the handler's first instruction; the buffer read while
       halted after each attempt: no line with L set holds the vector word of the entered source
       or one of the handler's first four instructions (the entry line only when the load
       committed during the entry's drain), one entry per attempt, at least one locked line, at
       least one attempt with the load in the drain
     - dbg_lb_irq_lock
     - N S
     - \-
   * - lock mode and wrong paths (doc/loop_buffer.rst, Lock mode, unlock, invalidate): with lock
       mode on, mispredicted transfers (JAL and taken branch missing in the BTB, an always-taken
       forward branch in a software loop and in a hardware-loop body, the software loop's exit)
       whose wrong paths are six-line blocks that never execute; the buffer read while halted
       before lock mode goes off; every line with L set holds a committed instruction (a 32-bit
       one at a line's last halfword counts for both lines), at least one line is locked
     - dbg_lb_lock
     - N S
     - \-

Latency bounds: doc/verification.rst (APB agent and debug tests). Measured (``CDC`` and
``MEMSTARVE`` lines of the logs, access phase with its completing cycle, debug cycles): at
10 ns a local register 2, a core-side debug register 6, a GPR 8, an X DTCM read 8 (the page's
table: 2, 6 to 7, 8, 8; the ratio is exact, so the phase does not drift within a run); at
7.31 ns 2, 7, 8 to 9 and 9 (bounds 2, 10, 13, 14); the 600 back-to-back transfers each started
in the cycle after the previous one completed. Debug reads of the hammered bank: at most 10
debug cycles at 10 ns (bound 23) and 12 at 7.31 ns (bound 29), with the core on bank 0 in 85 %
of the cycles; the reads never waited long enough to reach a forced slot of the starvation
counter, so these runs show the bound held, not that the counter was exercised.
``dbg_mem_force`` exercises it (``MEMFORCE`` lines): 64 accesses per run, each with a forced
cycle during it, at most 11 debug cycles at 10 ns (bound 15) and 13 at 7.31 ns (bound 18) in
both configurations (the arbiter takes the debug request into its register one core cycle
before arbitrating it); over the measurement (about 5,700 core cycles at 10 ns, 4,600 at
7.31 ns) the core requested bank 0 in every cycle that was not forced (75 to 81 forced cycles,
no free cycle). ``dbg_reset_cmd``: every ``CMD`` write in reset answered within 6 debug cycles (bound
9). The random
sequence ran over 1100 operations with about 110 halts (60 at breakpoints) and 280 steps per
run.

Results, the ``dbg_*`` rows of this section run one by one (``dv/scripts/run_test.py``) on the
test benches built by ``make dv-build`` from the tree at 06:48 UTC (npu-control) and 06:41 UTC
(sensor-hub): 29 of the 30 runs pass. ``dbg_random`` fails in npu-control: the program ends
in the cycle in which the transfer of the sequence's last RESUME completes, and the debug
predictor's end-of-test check counts the instructions retired after the core left the halted
state (which the page lets happen before that transfer completes) as retired while halted; a
test-bench fault of the predictor, not of the design. The directed programs end with a short
delay (``dbg_tail``) after their last point for this reason. The directed tests also pass at
the debug-clock phases 0, 1250, 3333, 7777 and 9999 ps (npu-control) and 0, 4444 and 8888 ps
(sensor-hub, and the 7.31 ns tests in npu-control). Faults these tests found in the design,
both since fixed: PSLVERR left high in the wait state of the next
transfer after a refused access (the checker's APB4 rule), and the first instruction of the trap
handler retiring while halted after a step of a trapping instruction (``dbg_step``).

Debug coverage over these runs: every bin of ``cg_dbg_err``, ``cg_dbg_halt``, ``cg_dbg_mem``
and ``cg_dbg_window`` (the 34 window and direction pairs), and 11 of the 15 command and state
pairs of ``cg_dbg_cmd``. The four pairs left (RESUME, STEP, CLR_RESET and two run commands in
one write, each while the core is held in reset) are hit by ``dbg_reset_cmd`` (its
``COVERAGE dbg`` line, both configurations), so the four exclusions of
``dv/coverage/exclusions.tsv`` that rested on the open specification are gone.

Results of the later rows (``dbg_reset_cmd``, ``dbg_fs``, ``dbg_irq_chain``, ``dbg_mem_force``,
``dbg_mem_force_r731``, and ``dbg_random`` with memory, AXI-space and strict reads), run one
by one (``dv/scripts/run_test.py``) in both configurations together with every earlier
``dbg_*`` row: all 56 runs (28 rows, two configurations) pass. The earlier rows,
``dbg_reset_cmd`` and ``dbg_irq_chain`` ran on the benches built from this branch at 15:50 UTC
(npu-control) and 15:57 UTC (sensor-hub); ``dbg_fs``, ``dbg_mem_force`` and
``dbg_mem_force_r731`` on the benches of 16:29 and 16:26 UTC, after two corrections of their
sequences (a missing wait for the program's first point, a word write at a halfword offset);
``dbg_random`` and ``dbg_random_r731`` first on the benches of 15:50 and 16:26 UTC. The last
changes of ``dbg_random`` (more memory writes per halted operation, its progress lines) and of
the ``MEMFORCE`` log line of ``dbg_mem_force`` came after that: ``dbg_random``,
``dbg_random_r731``, ``dbg_mem_force`` and ``dbg_mem_force_r731`` ran again on the benches of
17:13 (npu-control) and 17:11 UTC (sensor-hub) built from the final tree, and pass (8 of 8),
with the figures above. In those runs ``dbg_random`` did about 400 to 1,100 debug operations
per run (it goes on until its program ends); its memory writes start only when the program has
retired its first loads, after the start-up code, and a run made 27 to 62 of them (``random:``
lines of the log); 27 to 83 AXI-space reads per run were checked against the model, and every
GPR, FPR, CSR and memory read of every run was predicted (``strict_reads``; the one transfer
per run counted as not predicted is one that the predictor leaves out as too close to the
reset release). With the earlier weights the runs made only 3 to 26 memory writes.
``dbg_irq_chain``: DPC after the stepped MRET equal to the mepc read at the breakpoint before
it in both configurations. The unit bench ``dv/unit/debug`` (20 of 20),
``make lint`` and ``make elab`` (both configurations clean) ran on this tree.

Reset sweeps (``dbg_reset_read``, ``dbg_reset_trace``, ``dbg_reset_ebreak``,
``dbg_reset_hor``), run one by one on the benches built at 11:12 (npu-control) and 11:29 UTC
(sensor-hub) from this tree: 8 of 8 pass. ``reset_read:`` lines: 384 reads across a core reset
per run, 288 and 291 with the word, 96 and 93 with ERR_RESET, 233 and 227 resets inside an
access (npu-control, sensor-hub). ``reset_trace:``: 97 trace reads across a core reset per run,
24 and 28 with PSLVERR, the others with TRRAMSZ, 71 and 67 resets inside a transfer.
``reset_ebreak:``: 50 passes, 24 with the EBREAK halted before the debug reset and 26 with the
reset first, in both configurations. The ``debug reset crossing`` line of every log counts the
changes of the two controls: none between clock edges. Before the design changes that these
tests came with, all four failed in both configurations: a ``MEM_DATA`` read of the AXI word
completed without PSLVERR with PRDATA 0 and ERR 0 (npu-control: reset 30 core cycles after the
read was queued, + 1.9 ns; sensor-hub: 41 cycles, + 0.7 ns); the TRRAMSZ read made during the
core reset had no PREADY 2000 core cycles after the release; and the halt request and
``EBREAK_HALT`` at ``od_core``'s ports fell 0.3 ns after a core clock edge at the first debug
reset of ``dbg_reset_ebreak`` and at the first debug reset of a core halted on reset in
``dbg_reset_hor`` (its 16 debug resets of a running core before it showed no change: with
``HALT_ON_RESET`` set and the core running, the pulse of the halt request that two flops
reset at once can give in silicon does not appear in zero-delay simulation). ``dbg_reset``
failed the same way at its debug reset of a halted core (sensor-hub, run once). With the
changes, ``dbg_reset``, ``dbg_reset_cmd``, ``dbg_ebreak``, ``dbg_halt``, ``dbg_step`` and
``reset_mid_stbuf`` pass in both configurations and ``trc_ram_apb`` in both (the other rows
were not run again on these benches). The four sweeps also pass in npu-control with a 7.31 ns
debug clock and at the debug-clock phases 0 and 5555 ps (eight runs, not in the suite).

Debug reset over memory accesses (``dbg_reset_tcm_wr``, ``dbg_reset_axi_rd``), run on benches
built from this tree: both pass in both configurations, with no WRONG line and no debug output
changing between core clock edges. The TCM sweep (192 phases) puts, in ITCM, X DTCM and Y DTCM,
11, 9 and 8 resets inside a presented request and 45, 43 and 44 after a certain acceptance
before the transfer's end in npu-control (sensor-hub: 9, 8, 8 and 44, 43, 42); 54, 53 and 54
writes took place before the repetition and 10, 11 and 10 did not (sensor-hub: 53, 53, 52 and
11, 11, 12), each of those in a phase where the page allows either. The AXI sweep (80 phases)
has 43 resets between the AR handshake and the transfer's end and 8 inside a presented BIU
request in both configurations. On a scratch copy with ``rtl/debug`` and ``rtl/trace`` of the
design before the access port took the debug reset at clock edges (npu-control, not kept), both
tests fail on the reset-crossing checker: the ITCM debug request changes 0.85 ns after a core
clock edge (15354600 ps) and the BIU debug request 1.95 ns after one (65880700 ps). With this
bench the debug tests ``dbg_*`` and ``trc_dbg_*`` (38 per configuration) pass in both
configurations; ``ecc_dbg`` was not run again.

Synchronizer skew (``dbg_skew_*``), run on benches built from this tree in both
configurations: ``dbg_skew_start`` and ``dbg_skew_trc_valid`` pass (every case; the start or
request late against its tag); ``dbg_skew_tag`` fails at its first case, the MEM_DATA write
after power-on granted twice at the X DTCM arbiter, and ``dbg_skew_trc_tag`` fails at the first
TRRDATA read after power-on on the register block's assertion ``a_regs_apb_done_tag`` (the access
changed while it was answered): the access port and the trace register block accept a start
whose tag has not yet arrived. Each of the two stops at that first case, so the later cases are
not reached on this design.

Reset mix (``reset_mix_dbg``, ``reset_mix_trc``), run with ``make
build/dv/run/CFG/NAME.result`` on the benches built from this tree: 4 of 4 pass (both tests,
both configurations), no WRONG line, the scoreboard in step over every rerun of the program,
and no debug output into the core changing between core clock edges. Each run makes 75
episodes (``+rst_mix_episodes=75``: each of the 50 phases once, 25 of them twice; each kind 10
or 11 times). Figures as sensor-hub / npu-control. ``reset_mix_dbg``: 2,340 / 2,268
transfers, 117 / 134 of them met by a reset, 59 / 48 ending with PSLVERR and ERR_RESET, 74 / 62
memory writes, 35 / 24 memory accesses sent to address 0 by a debug reset, 15 / 22 halts in the
traffic; ``reset_mix_trc``: 1,545 / 1,521 transfers, 115 / 109 met by a reset, 46 / 41
trace-window PSLVERRs (ERR unchanged after each), 126 / 109 TRRDATA reads. Longest transfers
(debug cycles from the setup phase, the time of a reset they met included; each within its
bound): local register 41 / 49, core-side debug register 14 / 48, GPR 63 / 18, TCM 54 / 25, AXI
space 53 / 52, CMD 51 / 57, trace window 71 / 71 (the pages give no figure for the last three).
CPU time per run 84 / 119 s (``reset_mix_dbg``) and 77 / 107 s (``reset_mix_trc``); with 100
episodes the npu-control run took 490 s of wall-clock time on the loaded machine, near the
runner's 600 s limit, hence 75. Two bench faults that these tests met, fixed with them: the AXI
agents did not see a core reset pulse shorter than a core cycle (the slave port's outputs
changed between their samples), and the debug predictor took a GPR read answered with its data
across a core reset for a halt without a request.

Not tested here: FPR accesses without an FPU (both configurations have one), a debug reset
during a register access, a loop-buffer read or a run command (the page: an accepted one takes
its usual cycles), a debug reset while a BIU write waits for its response, an interrupt request
that arrives during a step (``dbg_irq_chain`` has its source pending before
the step), metastability (the simulation samples exactly), and the single step across a loop
end and the debug tests of loops, the loop buffer and interrupts (their own rows).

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
* Interrupt on the last instruction of a loop body while the loop buffer refills after a
  mispredict inside it: ``irq_corner_loop`` (N S). A 20-iteration hardware loop whose body holds
  a branch that alternates every iteration; 64 runs with the request 16 + d cycles after a
  command; the handler counts the entries whose return PC is the loop start (the interrupt point
  right after the last instruction, back edge taken) and the program fails without one; every
  run must still do 20 iterations with the right sums. What is not observed: that the loop
  buffer was refilling at that moment (no probe of the loop buffer); the sweep makes it likely,
  it is not checked.
* MAC in E2 feeding a predicated instruction in the paired slot with an interrupt between:
  ``irq_corner_mac`` (N S). Pairs of MACs on one accumulator, the second predicated on that
  accumulator's flags (true and false forms), 40 request phases; the handler clears the
  accumulators, so a predicate after the return that read the cleared value instead of the
  restored one is caught by the model and by the program's final sums. ``cg_irq_ctx`` counts
  the entries with a MAC committing during the drain.
* Shadow-stack overflow while morphing raises a pending source: ``irq_corner_ovf_morph`` (N S).
  A source morphs up (every 200 cycles) while handlers nest to the full depth; it passes the
  deepest level with the stack full, takes the overflow trap, is spilled and taken again, runs
  above the deepest level, and everything unwinds through an underflow and a fill.
* Single step across a loop end needs the debug unit and the APB agent; not tested yet.

Independent unit tests at the top level
---------------------------------------

Top-level tests of the AXI4 slave port, the bus interface unit, the hardware loops and the
address generation, written from the specification pages only (doc/axi_slave.rst,
doc/biu.rst, doc/hwloop.rst, doc/lsu.rst, doc/isa.rst, doc/tcm.rst, doc/integration.rst),
without reading the RTL of these units and apart from their own testbenches. Expected values:
every retired instruction against the reference model (scoreboard), every AXI response and
read byte of the slave port against the AXI scoreboard, plus the programs' own checks of values
worked out from the specification (the AGU program carries its own implementation of
``upd(a, s)``). Programs ``dv/tests/cases/ind_*.S``; classes ``od_test_ind_biu`` and
``od_test_ind_axi_slave``.

.. list-table::
   :header-rows: 1
   :widths: 35 25 8 32

   * - feature
     - tests
     - cfg
     - checks
   * - AXI slave: INCR of 1, 2, 3, 8, 16 beats (aligned and unaligned), WRAP of 2, 4, 8, 16
       beats from the middle and the end of the wrap block, FIXED of 1, 4, 16 beats (aligned
       and unaligned), every size 1 to 8 bytes, in the X DTCM, Y DTCM and ITCM regions; narrow
       INCR writes with every single-byte strobe and random strobes
     - ind_axi_slave
     - N S
     - each write read back with the same burst; R data on the lanes against the shadow; final
       backdoor comparison
   * - AXI slave: bursts in flight per direction with R (B) ready held low, a different ID per
       burst; response order across IDs
     - ind_axi_slave
     - N S
     - exactly ``Cfg.axis_outstanding`` address handshakes (4 N, 2 S), no response while
       ready is low, R in AR order and B in AW order after ready returns
   * - AXI slave SLVERR, nothing written: hole after the ITCM, core-local region, AXI space,
       top of the address space, X DTCM end; WRAP of every length 1 to 16 other than 2, 4, 8,
       16 (64- and 32-bit), legal WRAP lengths with unaligned starts; INCR across 4 KB (Y and
       ITCM region ends, 8-, 4- and 1-byte beats); sizes 4 to 7 (INCR, WRAP, FIXED); FIXED of
       17 beats; burst type 3
     - ind_axi_slave
     - N S
     - SLVERR on B and every R beat; the bytes of each illegal write read back unchanged
   * - AXI slave: exclusive reads and writes of every size; random traffic with random AW, W
       and AR valid delays (W also ahead of AW), B and R ready at 40 %, random IDs, 10 %
       exclusives and 10 % illegal bursts; then two IDs at full rate
     - ind_axi_slave
     - N S
     - OKAY for exclusives; scoreboard, monitor and checker
   * - AXI slave: reset under traffic (at least two bursts in flight), the program's rerun
     - ind_axi_slave_reset
     - N S
     - no response of a dropped burst; every reserved byte read back after the rerun equals the
       image; random traffic after the reset
   * - BIU transaction table: fetch (ID 0, one aligned 64-bit INCR beat, AxCACHE 0010, AxPROT
       100), load (ID 1, access size, aligned), store (ID 2, 1/2/4 bytes, word in both halves,
       wstrb exactly the addressed bytes, wlast); lock and qos 0; r_ready and b_ready always
       set
     - ind_biu, ind_biu_slow, ind_biu_fast, ind_biu_reset, ind_biu_reset_wr, ind_biu_ifault,
       ind_hwloop_axi_slow
     - N S
     - the test class checks every AR, AW and W on the master port
   * - BIU reads and writes in flight: never above ``Cfg.axim_rd_outstanding`` /
       ``axim_wr_outstanding``; both limits reached (fetch over AXI, a run of posted stores)
     - ind_biu, ind_biu_slow (both limits required), the others (upper limit)
     - N S
     - counted at the port from the address handshake to the last R beat or B
   * - BIU data path: stores and loads of every size and extension, a load right after a store
       to the same bytes, FENCE after posted stores, loads from AXI space in a loop fetched from
       AXI space (fetch and load reads in flight together), slave latency 1 to 60 cycles, ready
       25 to 100 %, R gaps, fetch and load responses reordered by the slave
     - ind_biu, ind_biu_slow, ind_biu_fast
     - N S
     - reference model and the program's values
   * - BIU read errors: precise load access faults (lw, lh, lbu; SLVERR and DECERR): mcause 5,
       mtval the address, mepc the load, destination unchanged; fetch errors: a return just
       before an error line takes no fault, a 32-bit instruction whose second half is in an
       error line faults with mtval = pc + 2, a jump into an error line faults with mtval = pc
     - ind_biu (all but the jump), ind_biu_ifault (with the jump)
     - N S
     - the program's trap record and the reference model
   * - BIU write errors (imprecise): BERRST pending after one error, pending and overflow after
       two (SLVERR then DECERR), BERRADDR the first store's address, cleared by writing 1s;
       polled, no interrupt taken
     - ind_biu
     - N S
     - the program's values
   * - BIU reset under traffic (a read in flight, a write in flight), the program's rerun
     - ind_biu_reset, ind_biu_reset_wr
     - N S
     - reference model after the rerun; the port checker (valids low in reset)
   * - Hardware loops: nesting (loop 1 outer, loop 0 outer), a shared end with loop 0 outer,
       count 0 (x0, a zero register, LPSETUPI), count 1, counts 1023, 65537 and 0x80000000
       (left by a branch), bodies of one 32-bit, one 16-bit instruction and of one bundle, a
       branch out of the body and a jump back into the active body, a taken branch as the last
       instruction, ends on a 16-bit instruction at the last and at the first halfword of a
       line and on a 32-bit instruction at a line end, a one-parcel body at a line end, a
       predicated-off LPSETUPI, a nested loop and a 100-pass loop run from AXI space
     - ind_hwloop; ind_hwloop_axi_slow (the same with slave latency 20 to 50 cycles and 40 %
       ready)
     - N S
     - reference model; the program's values worked out from the loop semantics; counts read
       back through the loop CSRs
   * - AGU: POSTM, POSTI, PREM, PREI linear, modulo and bit-reversed, IDXR and IDXI, loads of
       every width and stores, on X and Y DTCM; modulo with odd and even bases, lengths that are
       not a multiple of the step, negative modifiers and immediates, ``|s| = l``; 160 random
       modulo buffers (length 1 to 255, step -l to l); bit-reversed walks of 2 to 256 elements
       (X) and 2 to 64 (Y) for bytes, halfwords and words; modulo walks in AXI space; dual
       loads (modulo X with bit-reversed Y, bit-reversed X with modulo Y, both linear)
     - ind_agu
     - N S
     - after every access the loaded value against an RV load of the address the program's
       own ``upd(a, s)`` gives, and the pointer (ARRD) against it; stores read back; reference
       model

Results (``make test``): every test above passes in both configurations. ``ind_biu_ifault``
checks the retire record of an instruction access fault on the first halfword of an AXI fetch:
``rvc`` = 1 and ``raw`` = 0 (the faulting parcel is cut as zeros, a 16-bit encoding,
doc/align.rst), cause 1, mtval the address; the reference model follows the same rule.

Measured in that run (the test class's ``BIU port`` line and the slave agent's summary):
reads and writes in flight on the master port reach 4 and 4 (N) and 2 and 2 (S) in
``ind_biu``, ``ind_biu_slow`` and ``ind_biu_reset``; with the slave at latency 1 and full ready
(``ind_biu_fast``) at most 3 and 3 (N). The slave agent reordered fetch and load responses in
``ind_biu`` (5 N, 2 S), ``ind_biu_slow`` (4 N, 1 S) and ``ind_biu_reset`` (3 N, 2 S). On the
slave port, with R (B) held low, ``ind_axi_slave`` saw exactly 4 (N) and 2 (S) address
handshakes of 6 (4) bursts of distinct IDs; ``ind_axi_slave_reset`` reset with two bursts in
flight.

Not covered by these tests: a write burst of the slave cut by a reset (the memories are
reloaded through the backdoor during the reset, so what it left in the bank is not observed);
EXOKAY (exclusives are specified as normal accesses); the slave's W channel held back while AW
is accepted; the bus-error interrupt itself (polled only; the interrupt tests take it); loads
waiting on a read credit held by fetch (observed only as the upper limit); hardware loops with
interrupts in the body or with the loop buffer locked; faulting AGU accesses (no pointer
update) and dual-load exceptions; bit-reversed PREI.

Code coverage
-------------

Tests written from the specification for logic the rest of the suite leaves unexercised, found
with ``make coverage`` (doc/verification.rst, Code coverage). Expected values: the reference
model (every retired instruction) and the programs' checks of values taken from the pages cited.

.. list-table::
   :header-rows: 1
   :widths: 35 25 8 32

   * - feature
     - tests
     - cfg
     - checks
   * - instruction fetch from X DTCM, Y DTCM (first and last word) and the core-local region,
       by JALR and C.JALR, 4- and 2-byte aligned targets (doc/isa.rst: fetch from the DTCMs or
       the core-local region raises instruction access fault)
     - cov_ifetch_region
     - N S
     - cause 1, mtval and mepc equal to the target, the link register written, execution goes on
       after the handler returns to it
   * - writes of the machine counters: minstret and minstreth (exact: the next instruction reads
       the written half, the carry into the high half), mcycle, mcycleh and mhpmcounter3, 5, 9
       with their high halves, counters held by mcountinhibit (doc/registers.rst)
     - cov_counter_write
     - N S
     - minstret against the model; mcycle and event counters within 64 of the written value,
       high halves equal to the written value, inhibited counters unchanged
   * - a BTB entry left stale by changed code: an always-taken branch trained into the BTB, then
       overwritten with an ADDI by a data store to the ITCM and FENCE.I (doc/fetch.rst,
       Prediction update: a predicted transfer that resolves as no control flow invalidates the
       entry), and written back
     - cov_btb_stale
     - N S
     - the function's sums before the patch (branch taken), twice after it (all three ADDIs
       run) and after the branch is restored; every instruction against the model

Complex MAC and BF16
--------------------

The next-release complex MAC and BF16 operations (doc/isa.rst, Complex MAC and BF16 operations;
doc/architecture.rst, next release). The reference model's side (``dv/ref``,
doc/refmodel.rst) is checked first by its self-tests (``dv/ref/test/run.sh``: the cases
``cmac_*`` and ``bf16_*`` of ``od_ref_test_cmac.cc`` and ``od_ref_test_bf16.cc``, hand-worked
corner values, and a randomized comparison of BFDOT with the host's IEEE 754 arithmetic). The
programs below compare their results with expected values computed apart from the model (hand
worked, or by ``dv/gen/od_gen_cmac.py`` and ``dv/gen/od_gen_kdata.py`` from the page's
formulas with exact arithmetic), on top of the scoreboard's comparison of every record with the
model. No cover point of ``od_coverage`` samples these instructions yet: the coverage of the
forms below comes from the programs' construction.

.. list-table::
   :header-rows: 1
   :widths: 40 25 8 27

   * - feature
     - tests
     - cfg
     - checks
   * - CMUL, CMULJ, CMAC, CMACJ, CMSU, CMSUJ in integer mode on a0/a1 and a2/a3, signed lanes
       and the lane extremes (-32768 x -32768 = 2^30, no V), sums into the guard bits
     - dsp_cmac_int
     - N S
     - 62 pair checks (ACCRL/ACCRH right behind each instruction, odflags V bits)
   * - the same forms in Q15 fractional mode; the -1 x -1 product (2^31 - 1) in each of the
       four product positions, V of the accumulator it feeds (real: P(lo1, lo2), P(hi1, hi2);
       imaginary: P(lo1, hi2), P(hi1, lo2))
     - dsp_cmac_frac
     - N S
     - 78 pair checks
   * - 40-bit saturation at both signs, of the real part, the imaginary part and both, from
       accumulators at and next to both bounds; accumulation on saturated values; CMUL
     - dsp_cmac_sat
     - N S
     - 50 pair checks
   * - EXTRP of both pairs: truncation, round half up, convergent rounding, shifts 0, 1, 15,
       16, 31, with and without 16-bit saturation (V of rd when either half saturates), and
       EXTRP right behind a complex MAC
     - dsp_cmac_extr
     - N S
     - 294 checks of rd and its V flag
   * - static and dynamic predicates (Z, S, P, V and their inversions) on re = acc[2p]; a
       predicated-off complex MAC writes nothing and keeps V; back-to-back complex MACs on one
       pair with readers right behind (EXTRP, ACCRL, MACD, MACL, ACCMV); complex MACs paired with
       dual X/Y loads in both orders; reserved op4 1110 and 1111 and reserved predicates
       illegal (also predicated off)
     - dsp_cmac_pred
     - N S
     - checks with failure codes 1 to 66 (the traps: count, mcause, mtval)
   * - BFDOT under every frm: ties, a tie decided by the second product only, exact
       cancellation beyond the single range, exact zero signs, NaN (quiet, signaling) in each of
       the five inputs, inf x 0 (also with a quiet NaN), infinities of equal and opposite signs,
       overflow to infinity or the largest finite value by mode, subnormal inputs and results,
       tininess after rounding; BFCVT.BF16.S of the same kinds in both halves, each result
       widened back; BFCVT.S.BF16 of both halves; accumulation chains, BFCVT.BF16.S feeding
       BFDOT, BF16 from a dual load
     - f_bf16
     - N S
     - 312 checks of the result bits and the raised fflags
   * - illegal: FS Off (also predicated off), frm 5 to 7 (all three forms), BFCVT.S.BF16
       selectors 2 to 31, dynamic predicates on BFDOT and BFCVT.S.BF16, reserved predicates;
       legal: frm 4, dynamic predicates on BFCVT.BF16.S (its rd, x0 included); predicated off
       writes nothing, raises no flag and leaves FS Clean; executed forms set FS Dirty
     - f_bf16_illegal
     - N S
     - checks with failure codes 1 to 90 (the traps: count, mcause, mtval)
   * - random streams: the complex MAC and BF16 forms with extreme, dual-loaded and pooled
       special operands, EXTRP and MACD behind them, BFDOT chains, every frm, the illegal forms
       (resumed by ``od_skip_handler``), mixed with MAC, SIMD, dual-load and F instructions
     - rand_cmac_bf16_1, rand_cmac_bf16_2 (profile ``cmac_bf16_mix``)
     - N S
     - every record against the model
   * - the first stream under an interrupt storm (eight sources, edge and level, nesting past
       the shadow-stack depth): entries between and during complex MACs and BFDOTs in flight
     - irq_storm_cmac_bf16
     - N S
     - every record and entry against the model, at least 8 entries
   * - complex FIR, 32 taps over 128 complex Q15 samples, hardware loops, one dual load and one
       CMAC.f per bundle: inner-loop IPC >= 1.9 (#0 >= 190), complex MACs per cycle >= 0.95
       (#1 >= 95: one per bundle at 1.9 IPC), no ITCM reads after the first output (#2 = 0);
       cycles, loop-buffer hits and ITCM reads of the filter (#3 to #5, informative)
     - cfir
     - N
     - the sum of the 128 outputs
   * - BF16 dot product of 256 elements with four accumulators, one dual load and one BFDOT
       per bundle: two BF16 MACs per cycle in the inner loop (#0 >= 200); IPC, cycles and ITCM
       reads (#1 to #3, informative)
     - bf16_dot
     - N
     - the four accumulators and their sum
   * - one radix-2 stage of a 128-point FFT (64 butterflies: CMUL.f, EXTRP, SRARI16, ADD16,
       SUB16, dual and address-register loads and stores; two butterflies per pass of a
       two-stage software pipeline, nine bundles): cycles per butterfly (#0), IPC (#1), cycles
       of the stage (#2), all informative (the specification gives no figure)
     - fft_bfly
     - N
     - the sum of the 128 points

Run so far: every program above on the reference model alone (``tb_ref_only``, the
``dv-ref-run`` flow, in each configuration of its test-list entry): all pass
(``irq_storm_cmac_bf16`` there without its interrupts). The design of this tree has neither
feature: ``dsp_cmac_int``, ``f_bf16`` and ``cfir`` were run on it (npu-control) and stop at
the first new instruction, which the design takes as illegal (the tests are listed as known
failures until the RTL lands). The figures of ``cfir``, ``bf16_dot`` and ``fft_bfly`` are
therefore not measured yet (the model-only bench reads 0 from the counters). Not
tested: a configuration with ``cmac_en`` or ``bf16_en`` off (both are on in the shipped
configurations; the model's configuration switches are checked by its self-tests only); an
interrupt at a chosen cycle of a complex MAC or BFDOT (only the storm's random entries) and debug
halts at them.

Cover-point status
------------------

The cover points of this plan are the bins of the covergroups of ``od_coverage`` and
``od_irq_coverage``; ``make coverage`` fails when one is never hit over the suite of both
configurations or when this page names a cover point that no covergroup samples. Every cover
point named above is sampled by a covergroup.

Status after one suite run of both configurations on this tree (``dv/scripts/cov_code.py``
with the arguments of ``make coverage``, 224 passing runs): every bin hit, 331 of 331, with one
bin excluded in ``dv/coverage/exclusions.tsv``: ``cg_class.cp_class_slot.div_slot1``, which no
legal program reaches (DIV and REM are ``no_pair``, doc/core.rst, Issue: a divide always issues
alone). Per covergroup: ``cg_class`` 42 of 43 bins (the excluded one), ``cg_pair`` 23,
``cg_hazard`` 23, ``cg_amode`` 13, ``cg_update`` 5, ``cg_pred`` 22, ``cg_branch`` 10,
``cg_trap`` 9, ``cg_fp`` 35, ``cg_fp_hazard`` 14, ``cg_irq_entry`` 20, ``cg_irq_pair`` 105,
``cg_irq_event`` 6, ``cg_irq_ctx`` 4, each counted over its coverpoints and crosses. Cover
points of the units without a top-level agent (debug: halt, step, breakpoints, watchpoints)
are not yet sampled by any covergroup; they are added with the APB agent.

The three code-coverage tests above pass in both configurations (``cov_btb_stale`` also
invalidated the BTB entry: the only run of the suite that reaches that branch of ``od_btb``).

ECC verification
----------------

SECDED ECC of the TCMs (doc/tcm.rst, ECC; doc/irq.rst, Register map): tests written from the
specification, errors injected only through ``ECCINJ``; loads, faults and data against the
reference model (doc/refmodel.rst, TCM ECC), the ECC registers checked by the program against
the values the specification gives.

* Code: ``od_ecc_dec`` proved against the specification's code (doc/verification.rst, Formal:
  every single-bit error corrected, every double-bit error detected, poison, check disabled);
  the model's independent code self-tested by ``dv/ref/test/run.sh`` (part of ``make
  unit-test``): ``ecc_columns``, ``ecc_single_double``, and the model's ECC rules by
  ``ecc_model_inject_load``.
* ``ecc_v_dtcm`` (N S; program ``dv/tests/cases/ecc_v_dtcm.S``): backdoor-written data (two
  256-byte tables, X and Y) and the program's fetches read with checking on: all counters 0, no
  record, no status bit (the backdoor's check bits against the specification's code). Per X and
  Y DTCM: single data-bit and check-bit errors in both banks (true data, corrected count, the
  record with TCM, bank, requester core load, syndrome, ``ECCRECOFF``, ``ECCSTAT.CEP``,
  ``ECCINJ.ARM`` cleared by use); the scrub (the word reads back right with the check
  disabled, no new count when checked again); a double error (load access fault with
  ``mtval`` and ``mepc``, uncorrectable count, the record replaced by it once, no ``UEP``); LBU
  and a halfword-aligned LW with its upper halfword in the word (``mtval`` the access address);
  a byte store into it (store drain: ``UEP`` set, the word stays uncorrectable, a full store
  cleans it); a halfword store into a corrected word (the merged word is right; the record
  shows requester drain with the merge bit); a disarmed injection. Dual load with the X and
  then the Y half in error (fault, ``mtval`` the half's address, no register written). The two
  interrupts: ``ECCCE`` (``N+3``) after a corrected load, ``ECCUE`` (``N+4``) after a byte store
  into an uncorrectable word, each handler checking ``mcause`` and clearing its status bit.

* ``ecc_v_itcm`` (N S; ``dv/tests/cases/ecc_v_itcm.S``): code written by the program into an
  ITCM buffer with an injected error, then run: a single error in half 0 of a bank-0 line (the
  instruction executes right, at least one corrected and no uncorrectable count, the record
  with requester fetch and syndrome 0x19); a double error in half 0 of a bank-1 line
  (instruction access fault, ``mtval`` and ``mepc`` its PC, the record replaced by it); a
  double error in half 1 of a line whose half 0 returns (fetched on a wrong path: no trap).
  Fetch counts depend on refetches and are checked as at least one.

Run: both tests pass in sensor-hub (2026-12-19); npu-control not run.

ECC through the other requesters (written from doc/tcm.rst ECC, doc/irq.rst 0x3100 to 0x3138,
doc/debug.rst ``ERR_ECC``, doc/axi_slave.rst, doc/loop_buffer.rst; common buffers
``dv/tests/cases/ecc_bufs.inc``: per DTCM a corrected word and an uncorrectable word in each
bank, per ITCM line one corrected or uncorrectable half; syndromes from the column table).
The AXI scoreboard (``od_axi_scoreboard::set_ue``) and the debug predictor
(``od_dbg_predictor::set_ue``) are told which words the test made uncorrectable and expect
SLVERR / ``ERR_ECC`` for exactly the accesses the pages name; every other beat and read is
checked against the shadow or the model (the corrected data).

* ``ecc_axi`` (N S; ``+test=ecc_axi``, ``od_test_ecc_axi``): single-beat reads of a corrected
  word (OKAY, true data) and of an uncorrectable one (SLVERR) in X, Y and the ITCM; partial
  writes (strobes) into a corrected word (OKAY, merged from the corrected word, read back) and
  into an uncorrectable one (SLVERR, the word unchanged and still uncorrectable, then cleaned
  by a full-strobe write); 4-beat reads with SLVERR on the one beat that reads an
  uncorrectable word. The program checks ``ECCCNT`` per TCM after each phase (reads
  0x00010001, writes 0x00020001), the record (requester AXI slave, the merge bit, the
  corrected record replaced once by the uncorrectable one), ``ECCRECOFF``, ``ECCSTAT``.
* ``ecc_dbg`` (N S; ``+test=dbg +dbg_seq=ecc``, ``od_test_dbg_ecc``): halted, debug reads of
  corrected words (true data against the model) and of uncorrectable ones (``ERR_ECC``), a
  halfword write into a corrected word (merged), a byte write into an uncorrectable one
  (``ERR_ECC``, nothing written, read again ``ERR_ECC``), a DTCM word write that cleans it; the
  same in the ITCM (sub-word writes). After the resume the program checks ``ECCCNT`` =
  0x00030002 per TCM, the record (requester debug) and the merged words.
* ``ecc_lb`` (N S): hardware-loop blocks copied into the ITCM with an injected error and run
  against an error-free run of the same code: a corrected word in the body (same registers,
  at least 248 loop-buffer hits, the record requester fetch, syndrome 0x43); an uncorrectable
  word skipped by a jump in every pass (no trap; at least 64 uncorrectable counts: the line
  is never allocated and is read from the ITCM in every pass); an executed uncorrectable word
  (instruction access fault, ``mepc`` = ``mtval``).
* ``ecc_icmd`` (N S; ``+test=ecc_axi``): ``ECCINIT`` of the Y DTCM while random AXI reads and
  writes (full and partial strobes) run in a reserved Y region: a Y load behind the command
  waits W cycles (result #0 = cycles - W, limits 1 to 40), reads 0; ``ECCINIT`` done; no R beat
  of the Y DTCM while the engine runs; the slave's reads after the engine against a shadow
  set to 0 at the command (reads that may have been served before it may return the old
  bytes, writes completed before the engine's end are not predicted); no counter, no record.
* ``ecc_boot`` (N S; ``+test=ecc_boot``, bench knob ``od_tb_if.ecc_init`` or ``+ecc_init``):
  ``ecc_init_i`` = 1 at the reset release, the core held by ``CTRL.HALT_ON_RESET``: one read
  per TCM issued at the release gets its first R beat in cycles W to W + 40; every byte of
  the three TCMs reads 0 with OKAY; the image is written through the slave and the program
  runs (``ECCINIT`` = 0x700, no counter, no record).
* ``ecc_fir`` (N), ``ecc_fir_sensor`` (S): the 64-tap FIR of ``loop_fir`` three times, the last
  after single-bit errors in 8 coefficient and 12 sample words: same checksum, result #0 =
  cycles with errors minus cycles without, limit 0 (doc/tcm.rst, Cost); #4 per tap, limit 65
  on npu-control.
* ``ecc_sat`` (N S; ``+test=ecc_axi``): the uncorrectable counters of the three TCMs driven to
  0xFFFF by 65,568 to 65,600 uncorrectable code words read with FIXED bursts (uncorrectable
  words are never scrubbed): the count never decreases, stays 0xFFFF after more reads, any
  write clears both halves. The corrected counters are not driven to saturation: a corrected
  word is scrubbed at its first read when its bank is free, so each corrected count needs its
  own ``ECCINJ`` injection by the program (about 15 cycles each, about 1,000,000 cycles for
  65,535, above the suite's longest limit of 900,000): they are checked to stay 0 here and to
  count one per injection in ``ecc_v_dtcm``.

Run (2026-12-19, ``make DV_JOBS=2 build/dv/run/<cfg>/<test>.result``): ``ecc_axi``, ``ecc_dbg``,
``ecc_lb``, ``ecc_icmd``, ``ecc_sat`` pass in both configurations, ``ecc_fir`` (npu-control)
and ``ecc_fir_sensor`` pass (result #0 = 0 cycles in both, #4 = 60 per tap x 100; 16 and 11
corrected counts: some words were corrected more than once, their scrub not made);
``ecc_icmd`` #0 = 12 in both; ``ecc_lb`` 257 (npu-control) and 255 (sensor-hub) loop-buffer
hits. ``ecc_boot`` failed in both on its first runs, on two design faults, and passes in both
since they were fixed (the slave's ready outputs are held low until its synchronized reset has
ended, doc/axi_slave.rst, Reset; an AXI-slave ITCM write invalidates the loop buffer as a debug
ITCM write does, doc/loop_buffer.rst). Before the fixes: the AXI slave did not
answer a read accepted in the first cycle after ``rst_ni`` rises. Issued five cycles later
(``+ecc_boot_delay=5``) the reads get their first R beat 517 to 523 cycles after the release in
sensor-hub (W = 512), 4,101 (ITCM), 8,196 and 8,197 (X, Y) in npu-control, every TCM byte
reads 0, the image is written, and after the resume the
core executes the word fetched at cycle W before the image was written (0x0000, an illegal
instruction at the boot address) instead of refetching it (doc/debug.rst, Resume: a redirect
to DPC); with a debug-port rewrite of ITCM word 0 before the resume as well
(``+ecc_boot_dbg_touch``: a debug ITCM write invalidates the loop buffer) the program passes
(``ECCINIT`` 0x700, no counter, no record, its data loaded through the slave), in both
configurations. Also run with the new bench code: ``ecc_v_dtcm``, ``ecc_v_itcm``, ``dbg_mem``,
``axi_slave_errors`` pass in both configurations, ``axi_slave_traffic``, ``dbg_err``,
``fir_axi_sensor`` in sensor-hub.

Not specified, so not tested: which half's base word counts for an ITCM partial write (AXI
slave or debug) that meets an uncorrectable half it does not write, whether a zero-strobe word
of a write burst meets its base word, and the PRDATA of a debug read ending with ``ERR_ECC``
(doc/debug.rst gives 0 for every refused access and "its data as read" for this one; the
sequence prints it). The coverage model (``od_coverage``) has no ECC cover point.

Instruction trace
-----------------

The trace encoder (doc/trace.rst) against the retire stream of the same run: the trace checker
(doc/verification.rst, Instruction trace checker) decodes the stream with the program image (a
decoder written from doc/trace.rst, self-tested by ``dv/ref/test/run.sh``) and compares every
traced instruction, trap, interrupt entry, return and tail chain, in order, with the records the
filters trace. ``+trc_en``: the bench writes ``TRCTRL`` (EN, PRIVM, PRIVU; port sink, or RAM
with ``+trc_sink=ram``) over the APB right after the release; ``+trc_sw``: the program
programs the encoder at ``0x3300 ..`` (constants of ``dv/sw/od_trace_test.h``, from the page).
Each log has a ``TRACE`` line: stream bytes, packets, records matched, overflow gaps,
``TRLOST`` and bytes per traced instruction.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - feature (doc/trace.rst)
     - tests (``dv/tests/tests.list``)
     - cfg
   * - every packet of a program's run through the port at full rate: BMAP (RV branches,
       RVC branches), ITGT, SYNC (periodic: ``+trc_sync=16``), OFF at the end
     - ``trc_rv32i_alu`` (at least 80 % of the records traced), ``trc_rv32i_jump_call``,
       ``trc_rvc_mixed`` (ready 50 %), ``trc_rand_branch_1`` (ready 70 %)
     - N S
   * - exceptions (EXC, cause), returns with privilege (RET P), user mode
     - ``trc_exceptions``, ``trc_rand_exc_1``, ``trc_umode``
     - N S
   * - predication: BRF outcome bits, predicated-off records
     - ``trc_dsp_cmp_pred``
     - N S
   * - hardware loops: LCTX after loop setups and CSR writes, back edges from the loop rule
     - ``trc_loop_basic``, ``trc_rand_hwloop_1``, ``trc_loop_fir``
     - N S
   * - a conditional branch as the last instruction of a hardware-loop body: the outcome bit
       of the branch itself (doc/trace.rst, BMAP, Decoder algorithm), taken (the count kept)
       and not taken with the back edge (doc/isa.rst, Loop semantics): BEQ to the loop end
       taken in one pass of six (LPSETUPI 6), BLT to the loop start, C.BNEZ (loop 1), BRF, a
       nested inner loop
     - ``trc_loop_brend``
     - N S
   * - interrupts: INT (source, overflow trap flag), nesting with shadow-stack overflow and
       underflow (EXC 24, 25), tail chains (CHAIN), late arrival, interrupts inside loops
     - ``trc_irq_nest``, ``trc_irq_preempt``, ``trc_irq_morph``, ``trc_irq_chain_late``,
       ``trc_irq_corner_loop``, ``trc_irq_storm_hwloop``
     - N S
   * - debug halt, resume, single step (HALT, RESUME)
     - ``trc_dbg_halt``, ``trc_dbg_step``, ``trc_dbg_loop_step``
     - N S
   * - overflow: the port blocked for 3000 or 5000 cycles; OVF, SYNC after the drop, TRLOST;
       the comparison resumes at the SYNC (a loss is required)
     - ``trc_ovf_block``, ``trc_ovf_block_irq``
     - N S / N
   * - trace RAM read back over the APB (``TRRADDR``/``TRRDATA``, ``TRWPTR``, ``TRRAMSZ``);
       circular RAM (``WRAP``: decoded from the first SYNC after ``TRWPTR``)
     - ``trc_ram_apb`` (no loss allowed), ``trc_ram_apb_wrap``, ``trc_loop_fir_ram``
     - N S
   * - stop-when-full RAM (``TRCTRL.RAMMODE``, ``TRCTRL`` = 0x3005): the RAM fills, ``FULL`` is
       set, later words are discarded; the whole RAM decoded from byte 0, its last packet may be
       cut (sensor-hub: 1 KB full, 4,117 records matched; in npu-control the 3,616-byte stream
       does not fill the 8 KB RAM, so only the mode without a fill is run there)
     - ``trc_ram_stop``
     - N S
   * - trace RAM read back by machine-mode software through the window ``0x8000 ..``; filters:
       address range (``FILT = 01``), trigger (``10``), privilege (PRIVU alone); no loss
     - ``trc_filter_range``, ``trc_filter_trig``, ``trc_filter_priv``
     - N S
   * - privilege filter with ``PRIVM`` alone (bench ``TRCTRL`` 0x1003, port) over a program
       in user and machine mode: the user-mode records are not traced
     - ``trc_filter_mach``
     - N S
   * - target: no lost packet at full rate into the trace RAM (Throughput and figures): two
       hardware-loop stretches of paired instructions, a conditional branch in every cycle's
       pair and an indirect jump every second cycle (static prediction, four BTB entries);
       sync period 256; no RAM read. The retire rate of each stretch is measured (figures #0
       and #1: 100 x instructions / cycles over the extra passes of a call with 32 passes
       against one with 8, both after a first call) and must be the page's two records per
       cycle (200). After its end the program waits in its trap handler (a loop it never
       leaves) for the bench's halt and read-back
     - ``trc_fullrate`` (``+trc_ovf=forbid``; the program checks ``TRLOST`` and
       ``TRSTAT.OVF``)
     - N S
   * - the APB window under core-local traffic (Core-local and APB accesses; doc/debug.rst,
       Accesses and latency): three stretches of about 8,000 cycles with a core-local access
       in flight in every cycle (a store in every cycle to ``TRSTART`` and byte 0 of
       ``TRSTOP``; loads of the RAM window, a RAM read in every second cycle; stores and loads
       in turn) while the bench reads and writes every register of the window back to back:
       every transfer's access phase at most 10 debug cycles; the values of the page (written
       values read back, ``TRRAMSZ``, ``TRSTAT``, ``TRLOST``, ``TRTS``, a ``TRRDATA`` read
       advancing ``TRRADDR`` by 4 with the wrap, two reads of one RAM word equal, PSLVERR at
       an unlisted offset; in ``TRSTART`` and ``TRSTOP`` the bytes of the core-local stores
       win over the APB word); the core's cost 0 cycles (figures #0 .. #2: a stretch with APB
       traffic against the same stretch without)
     - ``trc_apb_local`` (``od_test_dbg_trace_local``, program ``trace_apb_local``)
     - N S
   * - the first-release figures with trace on: the encoder never holds the core
     - ``trc_loop_fir``, ``trc_loop_fir_ram``, ``trc_ctrl_ipc`` with the limits of
       ``loop_fir`` and ``ctrl_ipc``; ``make dv-trace-figures`` compares the RESULT lines and the
       cycle at the end of the test of ``loop_fir``/``trc_loop_fir`` and
       ``ctrl_ipc``/``trc_ctrl_ipc`` (equal required)
     - N
   * - the stop (Sinks; Registers, ``TRSTAT.BUSY``): sixteen stops one cycle apart after a pump
       of ``la``; ``jalr`` pairs and a BNEZ, each followed by a loop on ``TRSTAT`` until
       ``BUSY`` is 0. RAM sink (``TRCTRL`` 0x3001, stop 0x3000): the program reads ``TRWPTR``
       and the window at once, and ``TRWPTR`` again after a wait (unchanged required); each of
       the sixteen streams must end with the OFF of the stop after every outcome bit
       (``+trc_last_off``). The same with ``TRCTRL.FLUSH`` written in every pass and debug reads
       of ``TRRDATA`` back to back (``+trc_apb_poll``). Port sink (0x3003, stop 0x3002) with
       ready in 50 % of the cycles: no word may leave ``trace_o`` after a ``TRSTAT`` read of
       ``BUSY`` = 0 (``+trc_idle_check``)
     - ``trc_busy_stop_ram``, ``trc_busy_stop_flush``, ``trc_busy_stop_port``
     - N S
   * - timestamps (``TRCTRL.TSEN``: SYNC with T, TS packets)
     - ``trc_timestamp``
     - N S
   * - stall mode (``TRCTRL.STALL``): the port blocked for 1000 cycles, no packet lost
     - ``trc_stall_block`` (``+trc_ovf=forbid``)
     - N S
   * - figure: trace bytes per retired instruction (no limit in the page)
     - ``TRACE`` line of ``trc_loop_fir`` and ``trc_ctrl_ipc`` (``trc_ctrl_ipc_sensor``)
     - N S

Cover points (``od_trace_coverage``, sampled by the trace checker at the end of each traced
test): every packet kind in a decoded stream, ``cg_trc_pkt.cp_kind.*`` (PAD, BMAP, ITGT, EXC,
INT, RET, CHAIN, SYNC, OVF, HALT, RESUME, OFF, LCTX, TS); for each ``TRCTRL`` value that enabled
the trace, the sink ``cg_trc_mode.cp_sink.*`` (``port``, ``ram_circular``, ``ram_stop``), the loss
case ``cg_trc_mode.cp_loss.*`` (``none``; ``lost_no_stall``: TRLOST or ``TRSTAT.OVF`` with
``STALL`` = 0; ``stall_blocked``: ``STALL`` = 1, the port blocked for a window of 500 cycles or
more, nothing lost), the address filter ``cg_trc_mode.cp_filt.*`` (``none``, ``range``,
``trigger``) and the privilege filter ``cg_trc_mode.cp_priv.*`` (``m_and_u``, ``m_only``,
``u_only``). Each log also has a ``COVERAGE trace:`` line with the same bins counted by name.

Not covered: the timestamp values (the decoder follows them, nothing
checks them against time) and ``TRTSPRE``, the APB window's error answers beyond what the debug
predictor checks in passing, reset with the trace on. ``TRCTRL.FLUSH`` while tracing and debug
reads of the RAM during tracing only in ``trc_busy_stop_flush``. Results: below (Instruction trace results).

Instruction trace results
~~~~~~~~~~~~~~~~~~~~~~~~~

Run 2026-12-19 on the merged tree (``trace`` branch at ``d5838bf``), each test with
``make DV_JOBS=2 build/dv/run/<cfg>/<test>.result``; some tests ran on a bench built before the
last checker fixes (the decoder's walk and the segment placement), the failures of the table
below on the final bench. Decoder self-test: 8 of 8 (``dv/ref/test/run.sh``).

* npu-control: 28 of 33 pass. Fail: ``trc_ovf_block``, ``trc_ovf_block_irq`` (no OVF and SYNC
  after a drop), ``trc_stall_block`` (the stall hold does not fall), ``trc_fullrate`` (40 bytes
  missing from the RAM stream, nothing counted), ``trc_irq_storm_hwloop`` (an interrupt in a
  loop body placed at the wrong pass); doc/known_issues.rst.
* sensor-hub: 26 of 30 pass; the same failures (``trc_ovf_block_irq`` is npu-control only).
* Figures (``TRACE`` lines; stream bytes over traced instructions, the stream includes the
  few instructions after the end of the test): ``trc_loop_fir`` 0.461 bytes per instruction
  (14,768 bytes for 32,066 instructions, npu-control, port); ``trc_ctrl_ipc`` 0.158 (9,368
  bytes, 59,289 instructions; the same in sensor-hub, ``trc_ctrl_ipc_sensor``);
  ``trc_ctrl_ipc_asm`` 0.194. ``python3 dv/scripts/trace_figures.py build/dv/run/npu
  loop_fir:trc_loop_fir ctrl_ipc:trc_ctrl_ipc`` (the script of ``make dv-trace-figures``, on the
  runs above): the figures of ``loop_fir`` (200, 9743, 0, 60, 9708, 26) and ``ctrl_ipc`` (IPC
  x 100 = 110, ...) are equal with and without the trace, and ``loop_fir`` ends at cycle 17,660
  in both runs.
* No loss at full rate into the RAM (the page's target): not met, ``trc_fullrate`` fails.

Run 2026-12-20 of the stop and loop-end tests (``trc_busy_stop_ram``, ``trc_busy_stop_flush``,
``trc_busy_stop_port``, ``trc_loop_brend``), each with ``make DV_JOBS=2
build/dv/run/<cfg>/<test>.result``:

* Before the encoder's fix (``TRSTAT.BUSY`` counting the event of the cycle, the outcome bit
  from the record's ``taken``), both configurations: ``trc_busy_stop_ram`` fails with code 141
  (phase 4: ``TRWPTR`` read 32 right after ``BUSY`` read 0 and 40 after the wait, npu-control),
  ``trc_busy_stop_flush`` with code 101 (phase 0), ``trc_busy_stop_port`` with a word leaving
  ``trace_o`` 6 (npu-control) and 7 (sensor-hub) cycles after the ``TRSTAT`` read of ``BUSY``
  = 0 at the first stop (the word of the last BMAP and the OFF), ``trc_loop_brend`` with the
  decoder at the loop end ``0x168`` where the core went to the loop start ``0x15e`` (record
  1114). npu-control: on the final bench with the design before the fix (the same four
  failures); sensor-hub: on a bench before the last checker changes, without ``+trc_last_off``
  (the program's and the port checks fail first).
* After the fix: the four pass in both configurations; each of the sixteen streams of
  ``trc_busy_stop_ram`` (40 or 48 bytes) and ``trc_busy_stop_flush`` (80 bytes, 124 APB reads of
  ``TRRDATA`` during the run) ends with the OFF of its stop, ``trc_busy_stop_port`` matches 824
  records in 656 bytes. A copy of ``trc_busy_stop_ram`` that reads the window without waiting for
  ``BUSY`` fails the ``+trc_last_off`` check (stream 1: 32 bytes, no OFF).
* With the ``+trc_block`` plusarg no longer set by ``+trc_block_at``: ``trc_ovf_block`` and
  ``trc_stall_block`` pass in both configurations and ``trc_ovf_block_irq`` in npu-control
  (TRLOST 95 and 97, one gap each; ``trc_stall_block`` loses nothing); ``trc_fullrate`` still
  fails (npu-control: a format error at byte 1652 of the RAM stream; sensor-hub: no SYNC from
  which the wrapped RAM decodes), and ``trc_irq_storm_hwloop`` in npu-control (an interrupt entry
  placed at ``0x642`` where record 2886 enters the handler at ``0x4500``). Decoder self-test:
  9 of 9.

Run 2026-12-20 after the read-back of ``+trc_sw`` tests moved behind a debug halt (the program
runs again from ``_start`` after its end) and the decoder's lookahead follows doc/trace.rst,
Decoder algorithm (the pair after a RET, an INT at the return target, the SYNC's own event): all
``trc_*`` runs of dv/tests/tests.list pass, npu-control 37 of 37 and sensor-hub 34 of 34, each
with ``make DV_JOBS=2 build/dv/run/<cfg>/<test>.result``; ``trc_fullrate`` decodes the whole
2,624-byte RAM stream in npu-control (6,379 records, TRLOST 0, no OVF) and the wrapped 1 KB from
its first SYNC in sensor-hub (759 records, TRLOST 0): the target of no loss at full rate into
the RAM is met. Decoder self-test: 11 of 11 (``dv/ref/test/run.sh``, 178 checks).

Run 2026-12-20 with the trace covergroup (``od_trace_coverage``), the packer's bound checker
(``dv/formal/trace``) and the two new tests ``trc_ram_stop`` and ``trc_filter_mach``, each with
``make DV_JOBS=2 build/dv/run/<cfg>/<test>.result``: npu-control 39 of 39 and sensor-hub 36 of
36 pass, no assertion message (34 of the sensor-hub runs on a bench before the last checker
change, which moved where the coverage notes the blocked port; ``trc_stall_block`` and
``trc_ovf_block`` ran again after it). ``dv/scripts/cov_report.py`` over the ``trc_*`` coverage
files of both configurations: ``cg_trc_pkt`` 14 of 14 bins, ``cg_trc_mode`` 15 of 15. The
whole suite and ``make coverage`` were not run.

Run 2026-12-20 of ``trc_fullrate`` (retire rate measured, the program parked after its end) and
the new ``trc_apb_local``, each with ``make DV_JOBS=2 build/dv/run/<cfg>/<test>.result``:

* ``trc_fullrate`` passes in both configurations: figures #0 and #1 are 200 (two records per
  cycle in both stretches), the whole 808-byte RAM stream decodes in both (4,068 records
  matched, TRLOST 0, no OVF), ``TRCTRL`` 0x3000 at the bench's halt.
* ``trc_apb_local`` on the register block that takes an APB access only in a cycle without a
  core-local request (main at ``2e30f68``) fails in both configurations: the first window
  transfer of the store stretch (a ``TRRAMSZ`` read) waits 2,055 debug cycles, until the
  program's stores end; the APB checker's hang bound (2,000 debug cycles) and the test's bound
  of 10 both report it. With the register block that serves both accesses in one cycle
  (``4b6724e``, merged on a scratch tree) it passes in both configurations: 648 window
  transfers, every access phase 8 debug cycles, 23 reads of registers the program writes
  checked, figures #0 .. #2 (the core's cost of each stretch) 0.

Instruction cache
-----------------

Top-level tests of the instruction cache (doc/icache.rst), written from that page and the pages
it names, not from the RTL. Code runs from AXI space: each program copies position-independent
routines from the ITCM into ``0x8010_0000 ..`` (stores, FENCE, FENCE.I) and calls them; the
macros are in ``dv/tests/cases/ic_common.inc``. The class ``od_test_ic`` (``+test=ic``) sets
the AXI slave agent to a known read latency ``L`` (``+ic_lat``: the first R beat exactly
``L`` cycles after its AR handshake, or right after the last beat of the read before it while
that one is still answering, the other beats back to back, responses in order: the page's ``L``
on an idle bus) and fails the test when a fetch read is answered otherwise or is neither one
64-bit INCR beat nor a 4-beat WRAP burst of 64-bit beats; ``+ic_beat_err=BASE:SIZE`` answers the
read beats of that range with SLVERR and the other beats of their burst OKAY (beat error regions
of ``od_axi_slv_mem``).

Timing figures are differences of two timed calls (``IC_RUN``: the third of three calls after the
same preparation, so that the predictors have learnt the sequence; every timed window starts after
the refetch of an ``odicctl`` write and 32 NOPs, which keep fetch from requesting the routine before
that refetch). The timed loop is one subroutine per preparation, 512-byte aligned with one layout
for all, and routines compared with each other sit at equal addresses modulo 4 KB (the ITCM template
and its AXI copy; ``ic_lock``'s reference lines 512 bytes above the lines of the set under test):
with the 8-entry BTB of sensor-hub, two compared runs otherwise met different table conflicts (a
return mispredicted in one of them, 3 cycles). Expected values from the page: a hit against the ITCM
or another hit 0 (Summary); a miss of a routine of one fetch line against an uncached read of the
same line with the cache disabled 2 (Miss sequence: a miss costs ``L + 3`` over a hit; Integration
in od_dsp_top: an uncached read keeps the first release's timing, request to line write ``L + 2``
cycles, ``L + 1`` over a hit); a miss of a longer routine is compared with another miss of it, since
uncached fetch has no fixed timing over several lines (doc/fetch.rst): a parity miss against a plain
miss 0 (Request queue and lookup, Head evaluation: a part that fails its parity check is the head's
miss in its L2 cycle, as a part that misses its tag). The absolute cost of an AXI wait is not a
figure: the serializing ``mcycle`` read after the call overlaps part of any wait with the drain of
the older instructions (on the design without the cache an uncached call exceeded the same call from
the ITCM by ``L - 2`` at ``L`` = 4 and 9, where the fetch wait is ``L + 1`` longer), and two calls
that both wait longer than that drain see the same overlap. Values that only the hardware knows
(``ICPERRCNT``, ``ICPREC``, ``ICPRECADDR``, ``ICINJ.ARM``, ``ECCSTAT.CEP``, ``PFBUSY``,
``FILLBUSY``, the event counters) are stored as figures and checked against the page's values by the
test list; the reference model takes them from the design (doc/refmodel.rst, Instruction cache).

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - feature (doc/icache.rst)
     - tests (``dv/tests/tests.list``) and figures
     - cfg
   * - CSRs 0x7C8 .. 0x7CD: reset 0x34, writable fields, write-only maintenance CSRs reading 0,
       window registers, 0x7CE and 0x7CF illegal, HPM10..13 in ``mcounteren`` and
       ``mcountinhibit``; ``ICINFO``, ``ICINJ`` fields, access faults in 0x3200 .. 0x32FF
     - ``ic_csr`` (figures: the three records and the busy bits after reset, 0)
     - N S
   * - hits after the first pass of a loop over three lines: the ITCM's timing
     - ``ic_hit`` (cached - ITCM 0, later pass 0, cold pass at least 4); ``ic_hit_pair``
       (a loop body starting with a 32-bit instruction at the last halfword of a fetch line:
       cached - ITCM 0)
     - N S
   * - miss cost ``L + 3``; odicinva, FENCE.I and odicinvl make the line miss again
     - ``ic_miss`` (``L`` = 10: against uncached 2, 2, 2, later hit 0), ``ic_miss_lat20``
       (``L`` = 20: the same)
     - N S
   * - non-cacheable window: uncached as with the cache disabled, never a hit; a line outside
       it stays cached
     - ``ic_nc`` (window - disabled 0; later pass 0; outside - hit 0; window - hit at least
       1)
     - N S
   * - way locking: a locked line survives odicinva and FENCE.I, it is not replaced while two
       other lines of its set take turns in the other way, odicinvl removes it; unlocked, the
       three lines share two ways; the candidates are ``ALLOC & ~LOCK``: LOCK = 10 leaves way
       0 (three lines take turns in it), LOCK = 11 none (nothing allocated)
     - ``ic_lock`` (0, 0, 0, odicinvl - uncached 2, unlocked - uncached 2, LOCK = 10 -
       uncached 2, LOCK = 11 - uncached 2)
     - N S
   * - allocation mask: one way (01, 10): two lines of a set replace each other; 00: nothing
       allocated
     - ``ic_alloc`` (01, 10 and 00 against uncached: 2, 2, 2; 11: 0)
     - N S
   * - odicpf (non-blocking, PFBUSY/FILLBUSY), next-line prefetch with PFEN
     - ``ic_prefetch`` (``L`` = 10: prefetched line 0, next line with PFEN 0, without PFEN
       against uncached 2, busy right after the write 1)
     - N S
   * - parity injection through ``ICINJ`` (data word 0 of fetch line 0; tag): a miss, counted,
       recorded, ``ECCSTAT.CEP``, ``ARM`` used, the program's values right, the line clean
       after the refetch
     - ``ic_parity`` (against a plain miss of the routine 0, count 3, record 17, CEP 1,
       ICINJ 0, against a plain miss 0, record 19, later hit 0)
     - N S
   * - a refill beat with SLVERR: its fetch line faults only when an instruction from it
       commits (mcause 1, mtval the halfword, mepc the instruction, also a 32-bit instruction
       straddling into it), the other fetch lines are answered, the line is not allocated
     - ``ic_refill_err`` (``+ic_beat_err=80100010:8``: next call - uncached 2, traps 2)
     - N S
   * - event counters 10 .. 13 and their inhibit bits
     - ``ic_events`` (hits at least 3, misses 3, miss cycles at least 3 x (``L`` + 2) = 36,
       prefetches 2, inhibited 0)
     - N S
   * - debug inspection (``IC_SEL``, ``IC_TAG``, ``IC_DLO``, ``IC_DHI``, ``IC_DPAR``,
       ``IC_INFO``) of a halted core without a state change: valid, line address, lock, LRU,
       tag and data parities, data equal to memory, every reading repeated equal; a hit after
       the inspection; a debug write to the line's memory invalidates it (Debug write)
     - ``ic_dbg`` (``+dbg_seq=ic_inspect``, ``od_test_dbg_ic_inspect``; inspected - plain halt
       0; after a debug write of the line's first word, halted, ``IC_TAG`` of way 0 not
       valid); the debug predictor checks ``IC_SEL`` as written and ``IC_INFO``
     - N S
   * - interrupt bound (entry 12, return 8) for a handler in a locked way, over the worst case
       of ``irq_latency`` in the ITCM
     - ``ic_irq`` (``+test=irq``: the monitor measures all 48 entries and returns)
     - N S
   * - interrupt bound (entry 12) for a handler in a locked way while the interrupted code runs
       uncached (Interrupt bound: "without further condition" for uncached interrupted code):
       a stream of NOPs in a 4 KB page of the non-cacheable window, the cache enabled, an edge
       source pulsed 96 times at 16 to 111 cycles after a command, the AXI slave agent at read
       latencies 4 to 16 with its random ready, so that requests meet uncached reads in flight
       that the handler redirect drops; returns into that page are uncached reads, for which
       the page gives no bound: measured and printed, not bounded
     - ``ic_irq_uncached`` (``+test=irq +irq_keep_going +irq_axi_rlat=4:16
       +irq_ret_unbounded=80200000:1000``: every entry held to 12, the worst return into the
       page a figure)
     - N S

Cover points (``od_ic_coverage``, sampled in every core cycle of every test from the cache
probes of ``od_tb_if``, the ports of ``od_icache``, its sub-modules and ``od_icache_port``):
per request ``cg_ic_req.cp_kind.*`` (``hit``: a cached request answered from the arrays;
``miss``: a demand burst; ``bypass_off``: an uncached read with the cache disabled;
``bypass_nc``: one in the non-cacheable window); prefetches ``cg_ic_pf.cp_kind.*``
(``next_line``, ``odicpf``: the probe found the line to load); errors ``cg_ic_err.cp_kind.*``
(``parity_data``, ``parity_tag``: parity events; ``refill_err``: a fill beat with a bus
error); for every burst the fill port issues, the allocation mask ``cg_ic_mask.cp_alloc.*`` and
the lock mask ``cg_ic_mask.cp_lock.*`` (``none``, ``way0``, ``way1``, ``both``); maintenance
``cg_ic_maint.cp_op.*`` (writes of ``ctl``, ``inva``, ``invl``, ``pf``, ``ncb``, ``ncm``, and
``fencei``); debug ``cg_ic_dbg.cp_kind.*`` (``inspect``: an inspection read; ``inval``: a debug
write's invalidation). Each log also has a ``COVERAGE icache:`` line with the same bins counted
by name. Not a bin: a cached line pair (not built at the top level, doc/known_issues.rst).

Run 2026-12-20 on the tree with the cache in ``od_dsp_top`` (both configurations built with
``DV_JOBS=3``, each test run as ``make build/dv/run/<cfg>/<test>.result``): the 14 ``ic_*``
entries of dv/tests/tests.list pass in both configurations except ``ic_hit_pair``, a listed
failure (cached line pairs are not built, doc/known_issues.rst): npu-control 13 of 14,
sensor-hub 13 of 14. Figures (npu-control / sensor-hub where they differ):

* ``ic_csr`` 0, 0, 0, 0; ``ic_hit`` 0, 0, cold pass 25 / 22 (limit at least 4);
  ``ic_hit_pair`` 1 / 2 (limit 0; the later pass 0);
* ``ic_miss`` and ``ic_miss_lat20`` 2, 2, 2, 0; ``ic_nc`` 0, 0, 0, 4 (limit at least 1);
  ``ic_lock`` 0, 0, 0, 2, 2; ``ic_alloc`` 2, 2, 2, 0; ``ic_prefetch`` 0, 0, 2, 1;
* ``ic_parity`` 0, 3, 17, 1, 0, 0, 19, 0; ``ic_refill_err`` 2, 2; ``ic_events`` hits 3 / 8
  (limit at least 3), 3, 36, 2, 0;
* ``ic_dbg`` 0 (97 APB transfers, the debug predictor's checks included); ``ic_irq`` 48 entries
  and 48 returns, every entry held to 12 (worst 7), returns worst 6.

``ic_irq_uncached`` (each configuration built with ``DV_JOBS=2``, run as
``make build/dv/run/<cfg>/ic_irq_uncached.result``) passes in both configurations: 96 entries
held to 12 in each, worst 7 cycles; returns into the non-cacheable page, not bounded
(doc/icache.rst, Interrupt bound): worst 33 cycles in each. On the RTL before fetch counted its
cached and uncached requests apart, it failed: entries above 12 in npu-control 11 (worst 19) and
sensor-hub 32 (worst 22).

The first release's tests that the cache's registers, window and port touch pass in both
configurations on the same builds: ``csr_basic``, ``dbg_err``, ``dbg_regs``, ``dbg_random``,
``umode``, ``irq_regs``, ``ind_biu``, ``ind_biu_ifault``, ``axi_ldst``, ``cov_counter_write``
and ``fir_axi`` (npu-control) / ``fir_axi_sensor`` (sensor-hub). The whole top-level suite on
that tree (``make -j4 DV_JOBS=3 dv-test``, both configurations, 472 runs: npu-control 243,
sensor-hub 229): 469 passed, 0 failed, 3 listed failures (``ctrl_ipc_asm`` npu-control,
``ic_hit_pair`` in both).

Run 2026-12-20 with the cache's covergroups (``od_ic_coverage``), the checkers of
``dv/formal/icache`` bound into the bench, and the new cases of ``ic_lock`` (#5, #6) and ``ic_dbg``
(the debug write), each test with ``make DV_JOBS=2 build/dv/run/<cfg>/<test>.result`` on benches
built from this tree: npu-control 13 of 14 and sensor-hub 13 of 14 pass, ``ic_hit_pair`` the listed
failure (figure 1 / 2, limit 0), no assertion message. ``ic_lock`` #5 and #6 2 and 2 in both;
``ic_dbg``: ``IC_TAG`` 0x80100002 after the debug write (not valid; 0x80100003 before it), 193
checks, 3 halts, in both. ``dv/scripts/cov_report.py`` over the ``ic_*`` coverage files: every bin
of ``cg_ic_req`` (4), ``cg_ic_pf`` (2), ``cg_ic_err`` (3), ``cg_ic_mask`` (8), ``cg_ic_maint`` (7)
and ``cg_ic_dbg`` (2) hit in each configuration alone, 26 of 26. The whole suite and ``make
coverage`` were not run.
