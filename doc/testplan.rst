Test plan
=========

Features of the specification (doc/isa.rst, doc/registers.rst, doc/architecture.rst) mapped to
the top-level tests of ``dv/tests/tests.list`` and to the cover points of ``od_coverage``
(doc/verification.rst). Every test runs from random initial state with a fixed seed and is
checked instruction by instruction against the reference model; tests marked (Q) are also
compared with QEMU. Configurations: N = npu-control, S = sensor-hub. Cover point names are
``covergroup.coverpoint.bin``; ``*`` stands for every bin of the point.

The units still to be built (interrupts and shadow stack, debug, PMP) have no top-level test
yet; their rows are added with their agents. The AXI slave port and the F extension have their
own sections below.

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

Not tested: an interrupt cancelling FDIV/FSQRT (the interrupt controller is not at the top level:
no test can raise an interrupt; the sweep over every cycle of the iteration comes with the
interrupt agent); FP state across interrupt entry; a debug halt during an F instruction.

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
per-instruction state log: PCs, GPR writes, FPR writes and ``fcsr`` (doc/verification.rst lists what
is and is not compared). ``make dv-ref-run`` runs every program on the model alone; the directed
programs also check their results against values worked out from the specification, so a model error
and a design error that agree are still caught.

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
