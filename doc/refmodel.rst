Reference model
===============

The block has one transaction-level reference model, a C++17 instruction-set model of one
Omaha-DSP hart. It is written from the specification only (``doc/isa.rst``,
``doc/registers.rst``, the interrupt sections of ``doc/trap.rst``, the register map of
``doc/irq.rst``, the configuration, memory map and retire record of ``rtl/pkg/od_pkg.sv``, the
constants of ``rtl/pkg/od_isa_pkg.sv``, and the RISC-V unprivileged and privileged architecture
documents), never from the RTL. The top-level scoreboard steps it over DPI-C once for every
instruction the design retires and compares the returned retire record field by field.

Scope
-----

* RV32IMC with Zicsr and Zifencei, machine and user modes, precise exceptions (``mepc``,
  ``mcause``, ``mtval``, ``mstatus`` MIE/MPIE/MPP), ``mtvec`` direct mode, ECALL, EBREAK, MRET,
  WFI, FENCE, FENCE.I.
* Every RVC form of RV32C. C.FLW, C.FSW, C.FLWSP and C.FSWSP decode as F loads and stores.
* F is a constructor option (``Config::has_fpu``, default off; the test bench turns it on, as
  both shipped configurations have the FPU). With it off, ``misa.F`` and ``mstatus.FS`` read 0,
  ``fflags``/``frm``/``fcsr`` and all F encodings (including the RVC forms) are illegal. With it
  on, every RV32F instruction is modelled: FLW/FSW and their RVC forms, OP-FP and the fused
  multiply-add opcodes, with a bit-exact software implementation of the arithmetic (see
  `F extension`_), and ``mstatus.FS``/``SD`` as ``doc/registers.rst`` specifies them (see
  `mstatus.FS`_).
* The whole Omaha-DSP extension: predicates, static and dynamic flags, SIMD ALU operations,
  compares, flag logic, BRF, dual X/Y load, address registers with every mode and update rule,
  address-register control, LBCTL, MAC operations, accumulator extraction and moves, hardware
  loops, and every CSR of ``doc/registers.rst``.
* The next-release complex MAC and BF16 operations (see `Complex MAC and BF16`_), behind the
  configuration switches ``Config::has_cmac`` and ``Config::has_bf16`` (``cmac_en`` and
  ``bf16_en`` of ``od_pkg``; default on, as in both shipped configurations; the DPI-C
  constructors leave them at the default). Without them the encodings are illegal; the BF16
  operations also need the FPU.
* Interrupt entry and return as ``doc/trap.rst`` (Interrupt entry and return) specifies them:
  the entry with the push of the whole shadow-stack entry, the shadow-stack overflow trap, the
  exception return, the interrupt return with pop, the tail chain, the underflow trap, the
  standard MRET; the shadow stack of ``Config::shadow_depth`` entries with the staging entry,
  SPILL and FILL; the CSRs ``odlevel``, ``odthresh``, ``odssctl``, ``odvtab``, ``odssidx``,
  ``odssdata``; ``mcause`` with the interrupt bit and a 7-bit code. See `Interrupts`_.
* The core-local region: loads and stores of 1, 2 and 4 bytes to the registers of the map of
  ``doc/irq.rst`` (decoded by the model for ``Config::irq_sources``), a precise access fault for
  every other offset. See `Memory`_.
* The registers, CSRs and event counters of the instruction cache (doc/icache.rst), behind
  ``Config::icache_bytes``. See `Instruction cache`_.
* Physical memory protection (doc/pmp.rst): ``Config::pmp_regions`` entries (1 to 16), the
  pmpcfg0..15 and pmpaddr0..63 CSRs with their WARL and lock rules, and the checks of every
  fetch parcel, load and store, core-local accesses included (see `PMP`_). Fetches are checked
  at the privilege the instruction executes in: an interrupt entry switches to machine mode
  before the handler's first fetch, and the vector word is read without a check (doc/pmp.rst,
  Privilege).
* Not modelled: the interrupt controller itself (which source is taken and when, priority
  morphing, the timer, pending bits): those are the design's decisions, which the model takes
  from the retire record and checks for legality. WFI retires as a no-op.
* No timing: cycle counts, the loop buffer, the store buffer and branch prediction are not
  architectural and are not modelled.
* Debug (doc/debug.rst): the model has no debug mode. The state the APB debug port reads and
  writes is the model's architectural state between two steps, reached through the debug hooks
  of `Debug`_; the test bench's debug predictor checks every debug read against it and applies
  every debug write to it.

Files
-----

All in ``dv/ref/``:

=====================  ========================================================================
file                   content
=====================  ========================================================================
od_ref.h               public C++ API: ``Config``, ``Retire``, ``Memory``, ``Model``
od_ref_defs.h          internal field extractors, opcodes, exception codes, CSR numbers
od_ref.cc              reset, ``step()``, trap entry, commit, hardware-loop end rule,
                       register-write and retire helpers, predicate evaluation
od_ref_mem.cc          sparse memory, region decode, access rules
od_ref_pmp.h/.cc       PMP: CSR rules, access decision (class ``Pmp``), the model's hooks
od_ref_rvc.cc          RVC expansion
od_ref_base.cc         RV32IM, loads, stores, branches, FENCE, ECALL/EBREAK/MRET/WFI
od_ref_fp.cc           F extension: single-precision arithmetic (``od_ref::fp``), F loads and
                       stores, OP-FP, fused multiply-add, rounding-mode field
od_ref_csr.cc          CSR file and Zicsr instructions
od_ref_simd.cc         custom-0 SIMD ALU operations (f3 = 101 with f2 != 00 goes to the BF16
                       operations of od_ref_fp.cc)
od_ref_agu.cc          pointer update rule, dual load, AR loads and stores, AR control
od_ref_ctrl.cc         custom-3 dispatch, compare, flag logic, BRF, loop setup
od_ref_irq.cc          interrupt entry, the MRET kinds, shadow stack, SPILL/FILL, event checks
od_ref_mac.cc          MAC operations, complex MAC and accumulator operations
od_ref_dbg.cc          debug hooks: GPR write with its flags, debug CSR legality and
                       predictability (see `Debug`_)
od_ref_dpi.cc          DPI-C functions (C linkage, scalar arguments)
od_ref_pkg.sv          ``import "DPI-C"`` declarations; includes od_ref_model.svh
od_ref_model.svh       SystemVerilog class ``od_ref_model``
test/                  unit tests (``run.sh``), see `Tests`_
=====================  ========================================================================

Execution model
---------------

``Model::step(in)`` executes exactly one instruction in program order. ``in`` (``StepIn``)
carries what the design's record of the same instruction says that the model cannot predict
(see `Interrupts`_ and `Counters`_); ``step(dut_csr_rdata)`` is the same without events.

0. Interrupt entry: when ``in.intr_before`` is set, the entry (or the overflow trap) is checked
   and performed first, between the previous instruction and this one; the instruction is then
   fetched from the handler address (or ``mtvec``).
1. Fetch at ``pc``: the first halfword, and for a 32-bit instruction the second. A halfword
   outside the ITCM (or outside ITCM and AXI space when ``Config::axi_fetch`` is set), or one
   the PMP denies (X, checked per 2-byte parcel), raises instruction access fault with
   ``mtval`` = the address of that halfword and ``mepc`` = ``pc``; ``raw`` then holds the
   halfwords fetched so far (0 when the first one faulted, with ``rvc`` = 1: a faulting word is
   delivered as zero parcels, a 16-bit encoding, doc/align.rst).
2. Decode. Every reserved encoding, reserved field value, nonzero "0" field, reserved predicate
   and dynamic predicate on an instruction without a predicate register raises illegal
   instruction with ``mtval`` = the instruction bits (16-bit instructions zero-extended). RVC
   instructions are expanded to their 32-bit form and execute through the same code; links and
   fall-through use length 2.
3. Predicate (extension instructions only). A false predicate retires the instruction
   predicated off: nothing written, no memory access, no exception, ``next_pc`` = ``pc + 4``.
   BRF uses its predicate as the branch condition and is never predicated off.
4. Access checks (misaligned, then region and PMP), then all state writes. An instruction that traps
   writes no state at all.
5. Commit: ``minstret`` advances (see `Counters`_), then the hardware-loop end rule is applied
   and ``pc`` becomes ``next_pc``.

A trap sets ``mepc`` = ``pc``, ``mcause``, ``mtval``, ``MPIE`` = ``MIE``, ``MIE`` = 0, ``MPP`` =
the privilege of the trapping instruction, ``odssctl.EXC`` = 1, switches to machine mode and
continues at ``mtvec & ~3``. ``mtval`` is the faulting address for address-misaligned and access faults,
the instruction bits for illegal instruction, ``pc`` for EBREAK and 0 for ECALL.

Hardware loops follow ``doc/isa.rst``: a loop ``i`` is active while its count is nonzero; when
an instruction that is not a taken control transfer and did not trap commits and its address plus
length equals the end of an active loop, the loop takes its back edge (count decremented,
``next_pc`` = start) or, at count 1, falls through; loop 0 is checked first and a fall-through
of loop 0 lets loop 1 be checked in the same commit. Predicated-off instructions count. Taken
transfers are taken branches, JAL, JALR, taken BRF, MRET and an LPSETUP/LPSETUPI whose count is
zero (it skips to the end). The rule is evaluated on the state after the instruction's own
writes (a CSR write of a loop register by the last instruction of a body is seen by the check).

Memory
------

A sparse byte memory covers the 32-bit space: flat arrays for the ITCM and the X and Y DTCM,
4 KiB pages elsewhere; unwritten bytes read 0. The core-local region holds device registers and
no memory: the model drops writes to it (also ``write_byte``) and reads 0 from it. The test bench
loads programs and data with ``write_byte``. Regions decode as ``od_pkg::addr_region()``. Data
accesses:

* ITCM, X DTCM, Y DTCM: allowed (loads and stores, RV and address-register forms);
* core-local region (``periph_base``, ``periph_bytes``): an access whose word offset is a
  register of the map of ``doc/irq.rst`` (Register map) is allowed, any other raises a precise
  load or store access fault with ``mtval`` = the address (after the misalignment check). The
  model decodes the map itself (``Model::periph_mapped``, written from the table, not from the
  package function): ``CTRL`` and ``MINT`` of every ID below ``NSRC = N + 3``; ``PEND``,
  ``PCLR`` and ``INSERV`` of every word below ``ceil(NSRC / 32)``; ``INFO``, ``CAND``,
  ``BERRST``, ``BERRADDR``, ``MSIP``, both halves of ``MTIMECMP`` and ``MTIME``, and
  ``TCMSTARVE``. A mapped load returns the design's value (``StepIn::load_rdata``, the load data
  of the design's record): the model takes the low bytes of the access size and applies its own
  sign or zero extension, so an extension error of the design still shows. Two registers are
  predicted instead: ``INFO`` (the constant ``NSRC | N << 8 | 16 << 16 | 2 << 24``) and ``MSIP``
  (bit 0 as the last store to the byte at its offset wrote it; 0 after reset). A mapped store is
  recorded and compared as a memory access and changes nothing in the model. RV, F and
  address-register loads and stores take this path; the dual load does not reach the region
  (X DTCM and Y DTCM only);
* AXI space (everything else): access fault unless ``Config::axi_data`` is set (the BIU is
  built), in which case the sparse memory serves it. A read error of the AXI slave is a precise
  load access fault (``doc/biu.rst``) that only the design sees: when the design's record of a
  load traps with cause 5 and ``mtval`` equal to the model's access address in AXI space
  (``StepIn::dut_trap``, ``dut_cause``, ``dut_tval``), the model takes the same fault. A fetch
  from AXI space (``Config::axi_fetch``) takes an instruction access fault the same way when the
  design's ``mtval`` is the halfword the model fetches. Write errors are imprecise (the bus-error
  interrupt): a store never takes the design's trap, and the model keeps the stored bytes;
* the dual load: X pointer in X DTCM and Y pointer in Y DTCM only, else load access fault.

Misaligned loads and stores raise address-misaligned (checked before the region), except for
the 32-bit loads of ``doc/isa.rst`` (32-bit loads in the DTCMs): LW, C.LW, C.LWSP, FLW, C.FLW,
C.FLWSP, the address-register word load and each half of the dual load
(``Model::ld32_fault``, ``Model::ld32``, ``od_ref_mem.cc``). Each has an access address ``A``
and an upper-halfword address ``A2``: ``A + 2`` for the RV forms, IDXR, IDXI and bit-reversed
registers; ``upd(a, 2)`` for POSTM, POSTI and the dual-load halves; ``upd(a, s + 2)`` for PREM
(``s = m``) and PREI (``s = off * 4``), with the sign of ``s + 2`` deciding the correction; so
a modulo buffer wraps inside the access. With ``A`` in the X or Y DTCM the load reads
``{mem16[A2], mem16[A]}`` and is misaligned when ``A`` or ``A2`` is odd or ``A2`` lies in
another region than ``A``; the PMP checks the halfword at ``A``, then the halfword at ``A2``. With
``A`` anywhere else the word rule applies (``A`` word aligned, the region rules above, PMP of
the word). ``mtval`` is ``A`` for every cause, also when it lies in the upper halfword. The
record's ``mem`` entry is the access at ``A`` with size 2 (4 bytes) and the assembled word.
Stores and sub-word loads keep natural alignment and never wrap. The model's
fetch always sees the current memory contents (FENCE.I has no effect in the model).

PMP
---

``od_ref::Pmp`` (``od_ref_pmp.h``) is written from doc/pmp.rst and the privileged
architecture's PMP section, without reference to the design. State: ``Config::pmp_regions``
entries of a cfg byte and a 32-bit pmpaddr, all zero at reset.

* CSRs: every number 0x3A0..0x3AF and 0x3B0..0x3EF exists (machine read/write, so illegal in
  user mode by the number's privilege bits). ``pmpcfgK`` byte ``j`` is entry ``4K + j``; bytes
  and pmpaddr registers of unimplemented entries read 0 and ignore writes. A cfg byte is stored
  with bits [6:5] cleared and, when R = 0, with W cleared. The lock state before a write decides:
  the byte of a locked entry is not written, nor its pmpaddr, nor pmpaddr ``i - 1`` of a locked
  TOR entry ``i``. ``csr_wdata`` of the writing instruction is the value read back.
* Decision: each entry is a byte range ``[lo, hi)`` of the 34-bit space (TOR from the two
  pmpaddr values, empty when ``lo >= hi``; NA4 four bytes; NAPOT from the count of trailing
  ones, all ones being the whole space). The lowest-numbered entry holding any byte of the
  access decides; it must hold every byte; machine mode is allowed by an unlocked entry,
  otherwise R, W or X decides; no match allows machine mode only. The privilege is that of the
  instruction (no MPRV).
* Checked: each fetch parcel (2 bytes, X), every load and store (R, W) after the misaligned
  check and together with the region rule (same cause and ``mtval``), the X then the Y address
  of the dual load in the order of doc/pmp.rst's fault table, the access address of
  address-register loads and stores. A denied access writes nothing.
* A PMP CSR write takes effect for the next instruction; the design's refetch of the successor
  is not architectural and is not modelled.

The configuration comes with the memory map: ``Config::pmp_regions`` in C++; the SystemVerilog
class passes ``cfg.pmp_regions`` of its ``od_cfg_t`` through ``od_ref_set_pmp_regions`` right
after construction, so both shipped configurations get their 8 or 4 entries.

Retire record
-------------

``Retire`` mirrors ``od_pkg::od_retire_t`` and is filled as follows.

* ``valid`` = 1, ``pc``, ``raw`` (16-bit instructions in [15:0]), ``rvc``.
* ``pred_off``: predicated off (never for BRF).
* ``trap``, ``trap_cause`` (``mcause`` code), ``trap_tval``: for a trapping instruction, which has
  no write fields and no memory accesses set, ``csr_we`` = 0 (the trap's CSR updates are
  implicit) and ``next_pc`` = ``mtvec`` base. ECALL and EBREAK are traps.
* ``gpr_we/gpr_waddr/gpr_wdata``: the GPR write; not set for ``rd`` = x0. ``gpr2_*``: the Y half
  of the dual load (``gpr_*`` is always the X half).
* ``fpr_*``: F instructions with an FPR destination (FLW and its RVC forms, arithmetic, fused
  multiply-add, sign injection, FMIN/FMAX, FCVT.S.W[U], FMV.W.X). F instructions with an
  integer destination (FEQ/FLT/FLE, FCLASS, FCVT.W[U].S, FMV.X.W) use ``gpr_*`` (not set for
  ``rd`` = x0) and clear the V flag of that register like every other GPR write.
* ``fflags_we``/``fflags_wdata``: every FPU instruction that executes (OP-FP and the fused
  multiply-add opcodes, whatever its destination and whether or not it raises a flag, FMV.X.W
  and FMV.W.X included) sets ``fflags_we`` and reports the whole ``fflags`` after its flags were
  or'ed in. FLW, FSW, CSR instructions and trapping instructions leave them 0; CSR instructions
  on ``fflags``, ``frm`` and ``fcsr`` report ``csr_*`` as below. F instructions never set
  ``csr_*``.
* ``acc_we`` mask and ``acc_wdata``: ``acc_wdata[0]`` is the lower written index, ``[1]`` the upper
  (dual MAC operations; the complex MAC: both bits of its pair, ``[0]`` the real part); 40-bit
  values.
* BF16 operations: BFDOT and BFCVT.S.BF16 set ``fpr_*``, BFCVT.BF16.S ``gpr_*`` (not for
  ``rd`` = x0; V of the register cleared); all three set ``fflags_we``/``fflags_wdata`` like the
  other FPU instructions. A predicated-off one sets none of them.
* ``ar_we/ar_idx/ar_wdata``: pointer updates by AR loads and stores (update modes, also when
  the value does not change), ARADDI, ARWR of ``a``, and the dual load (``[0]`` X, ``[1]`` Y).
* ``xs_we/xs_idx/xs_wdata``: extension-state writes without a field of their own, register named
  by its CSR number, value after the write, filled from entry 0 up: LPSETUP/LPSETUPI of loop i
  (also with count zero) writes [0] ``lp{i}start`` (``pc + 4``), [1] ``lp{i}end``, [2]
  ``lp{i}count``; ARWR of ``m``, ``b`` or ``l`` writes [0] ``m{ar}``, ``b{ar}`` or ``l{ar}``;
  LBCTL writes [0] ``odlbctl`` as the equivalent CSR write: bit 0 the lock mode after it, bit 1
  set for unlock all lines, bit 2 set for invalidate all lines. Predicated-off and trapping
  instructions write none.
* ``sflag_we/sflag_wdata``: compares and flag logic; the whole flag set after the write.
* ``csr_we/csr_addr/csr_wdata``: every CSR instruction that writes (CSRRW/CSRRWI always,
  CSRRS/CSRRC with ``rs1`` != x0, CSRRSI/CSRRCI with a nonzero immediate), also when the write
  is ignored; ``csr_wdata`` is the value read back after the write. CSR instructions report only
  ``csr_*`` and ``gpr_*``, also when the CSR holds flags, pointers or accumulators.
* ``mem[0]``: the load or store (``size`` = log2 bytes, ``wdata`` aligned to bit 0, ``rdata`` after
  extension); ``mem[1]``: the Y half of the dual load.
* ``next_pc``: the next instruction in program order, including hardware-loop back edges; for a
  tail-chaining MRET the chained handler's address, for an interrupt return the popped return PC.
* ``intr_before``, ``intr_ovf``, ``intr_id``, ``intr_prio``: the interrupt entry performed before
  the instruction (the design's values, after the model checked them); ``tail_chain`` with
  ``intr_id`` and ``intr_prio``: the chain the MRET performed.

The count decrement of a hardware-loop end has no record field; it shows in ``next_pc`` and in
later reads of ``lp{i}count``.

Counters
--------

Reads of ``cycle``, ``cycleh``, ``mcycle``, ``mcycleh`` and of the event counters 3 to 9, and
10 to 13 with the instruction cache (either half, machine or user number), return
``StepIn::csr_rdata`` (the ``dut_csr_rdata`` argument of
``step()``): they are not predictable and the scoreboard passes the value the design read. So
do reads of ``mip``, whose pending bits come from the interrupt controller; the model keeps
MSIP, MTIP and MEIP of that value and reads every other bit as 0, and a write of ``mip``
(ignored) reads back the same value. The other event counters (10 to 31, 14 to 31 with the
cache) read 0 (hard-wired, so not taken from the design); ``mcounteren`` and ``mcountinhibit``
keep CY, IR and the implemented counters' bits (0x3FD, 0x3FFD with the cache). Writes are kept as the model's own value and
reported in ``csr_wdata``.

``minstret`` is exact: it counts every instruction that retires, committed or predicated off;
trapping instructions (including ECALL and EBREAK) do not count. Following the privileged
architecture ("any CSR write takes effect after the writing instruction has otherwise
completed"), an instruction that writes ``mcountinhibit`` is counted according to the old value,
and a write of ``minstret`` or ``minstreth`` replaces the half it writes after the writing
instruction's own count, so the next instruction reads the written value.

Interrupts
----------

The model implements the core's side of ``doc/trap.rst`` (Interrupt entry and return, Shadow
stack). Which source is taken and when depends on the controller's timing, so the design's
retire record drives the asynchronous events (``StepIn``), and the model checks each against its
own committed state. A broken rule is reported by ``Model::event_error()`` (one text per rule,
empty when the step was legal); the model then still follows the design, so that a run with
``+max_errors`` above 1 goes on.

Entry (``intr_before`` without ``intr_ovf``, source ``ID``, priority ``P``). Checked: ``ID`` below
``N + 3``; ``mstatus.MIE`` = 1; the ``mie`` bit of the class (MEIE for IDs 0 to ``N``, the bus
error included, MTIE for ``N + 1``, MSIE for ``N + 2``); ``P > odlevel`` and ``P > odthresh``;
the source not in service (no hardware entry and no spilled entry holds its ID); the hardware
stack not full. Performed: push of the entry (return PC = the model's next PC, ``mepc``,
``mcause``, the status word with ID, ``odlevel``, privilege, ``MPIE``, ``MPP``, ``EXC``, lock mode,
accumulator V flags and static flags, both loops, the V, Z and S flags of x1..x31, the four
accumulators); then ``mepc`` <- return PC, ``mcause`` <- ``0x8000_0000 | (16 + ID)``, ``MPP`` <-
privilege, ``MPIE`` <- 1, ``MIE`` unchanged, privilege <- M, ``EXC`` <- 0, ``odlevel`` <- ``P``,
both loop counts and the lock mode <- 0, and the PC <- the word at ``{odvtab[31:9], ID, 00}`` of
the model's own memory (bit 0 cleared). The instruction of the record is then executed and
compared as usual, so its PC must be that handler address.

Overflow trap (``intr_before`` with ``intr_ovf``). Checked: the same legality rules and a full
hardware stack. Performed: the exception entry with cause 24, ``mepc`` <- return PC, ``mtval`` <-
``ID``, ``EXC`` <- 1; the record's instruction is the first of the ``mtvec`` handler.

MRET in machine mode, decided by the model from its own state:

* ``EXC`` = 1: exception return (``PC`` <- ``mepc``, privilege <- ``MPP``, ``MIE`` <- ``MPIE``,
  ``MPIE`` <- 1, ``MPP`` <- U) and ``EXC`` <- 0;
* ``EXC`` = 0 and a hardware entry, the record without ``tail_chain``: pop; ``mepc``, ``mcause``,
  ``odlevel``, privilege, ``MPIE``, ``MPP``, ``EXC``, the DSP context and the Z, S and V flags of
  the GPRs <- the saved values, ``MIE`` <- 1, ``PC`` <- the return PC;
* the same with ``tail_chain`` (``ID2``, ``Q``): the chain. Checked: ``ID2`` below ``N + 3``, its
  class enabled in ``mie``, ``Q`` above the top entry's saved level and above ``odthresh``,
  ``ID2`` not in service. Performed: the top entry's ID <- ``ID2``, ``mcause`` <- ``16 + ID2``
  with bit 31, ``odlevel`` <- ``Q``, both loop counts and the lock mode <- 0, ``PC`` <- the
  vector word of ``ID2``; nothing else changes (``MIE`` included);
* ``EXC`` = 0, no hardware entry, a spilled entry: underflow exception, cause 25, ``mepc`` <- the
  MRET's PC, ``mtval`` <- 0;
* otherwise the standard MRET.

A ``tail_chain`` on a record that the model does not execute as an interrupt return (not an
MRET, an exception return, no hardware entry, a trapping MRET) is an error, and so is a record
with both ``intr_before`` and ``tail_chain`` (one ID field; ``doc/trap.rst``, Sequencer
implementation: an MRET that is the first instruction after an entry does not chain).

Shadow-stack CSRs (machine mode): ``odlevel``, ``odthresh`` [3:0]; ``odssctl`` reads the count,
``Config::shadow_depth``, the spilled count (saturating at 255) and ``EXC``; a write sets ``EXC``
from bit 16, SPILL (bit 24) removes the oldest entry and adds one to the spilled count, FILL
(bit 25) inserts the staging entry as the oldest and subtracts one; each is ignored entirely when
it cannot act, and a write with both bits does neither. ``odvtab`` keeps the ITCM offset bits
above bit 8 and reads the ITCM base above the ITCM size (reset: the ITCM base). ``odssidx``
[4:0]; ``odssdata`` reads word ``odssidx`` of the oldest entry (0 without one or above 20) and
writes word ``odssidx`` of the staging entry; its CSR record reports the value read back (the
oldest entry's word). Entries keep only the bits of the registers they save: return PC, ``mepc``
and the loop addresses without bit 0, ``mcause`` as bit 31 and the 7-bit code, the status fields,
the GPR flag vectors without bit 0, accumulator high words [7:0].

Every exception entry, causes 24 and 25 included, sets ``EXC``.

Scoreboard interface (``dv/env``): ``od_ref_adapter::step_dut(rec)`` passes the design's record
(``csr_rdata`` the GPR write of a CSR read, or ``csr_wdata`` when ``rd`` = x0; ``load_rdata`` =
``mem[0].rdata``; the event fields; ``trap``, ``trap_cause`` and ``trap_tval`` for AXI bus
errors), ``od_ref_adapter::event_error()`` the model's verdict. ``od_ref_adapter::step(v)``, used
by the model-only bench, has no design record: no events, core-local loads read 0.
``od_scoreboard`` adds the checks of where the marks may appear: ``intr_ovf`` only with
``intr_before``; ``intr_before`` never on the younger record of a pair and never for the ID a
tail chain on the previous record entered (the chain is reported on the MRET only);
``tail_chain`` only on a committed MRET that retires alone. It compares ``intr_before``,
``intr_ovf`` and ``tail_chain`` of every record, and ``intr_id`` and ``intr_prio`` under them, and
counts entries, overflow traps and chains (``entries``, ``ovf_traps``, ``chains``).

Debug
-----

The debug port of doc/debug.rst reads and writes the architectural state of a halted core. A
halt is precise (every older instruction left W, none younger executed), so the model's state
after the last retired record is the halted core's state, and its next PC is the debug PC. The
model is never stepped while the core is halted, and a debug write is applied between two steps.

Hooks (``od_ref.h``, ``od_ref_dbg.cc``; DPI-C functions of the same names with ``od_ref_``, and
methods of ``od_ref_model``):

* ``dbg_write_gpr(i, v)``: the design's debug write port of the GPR file also writes the
  dynamic flags of the register (doc/debug.rst, Integration, step 4): Z and S of the value and
  V = 0; x0 ignores the write. (``set_gpr`` keeps V, for initial state.)
* ``set_pc(v)``: the next PC (a DPC write); the next step fetches there.
* ``dbg_csr_access(addr, write)``: 0 legal, 1 illegal, 2 either. With machine privilege and
  without the counter-enable check, illegal is a number the registers page does not define and a
  write of a read-only number (bits [11:10] = 3). doc/debug.rst does not say whether
  ``mstatus.FS`` = Off makes ``fflags``, ``frm`` and ``fcsr`` illegal for the debugger as it does
  for instructions; both outcomes are accepted there (2).
* ``dbg_csr_predicted(addr)``: false for the CSRs whose values the scoreboard takes from the
  design (``mip``, ``cycle``, ``mcycle``, the event counters 3 to 9, and 10 to 13 with the
  instruction cache, their high halves and user numbers); true for every other CSR,
  ``minstret`` (exact in the model), the hard-wired event counters and ``odicctl`` included
  (its PFBUSY and FILLBUSY are predicted 0 for a halted core: no fill is in flight by the
  time the debugger sees the halt).
* ``dbg_mem_read(addr, size)``, ``dbg_mem_write(addr, size, v)``: 1, 2 or 4 naturally aligned
  bytes of the sparse memory, without access rules (writes to the core-local region are dropped,
  as for ``write_byte``). ``ss_count`` is also readable over DPI (``od_ref_get_ss_count``).

The debug predictor (``dv/env/od_dbg_predictor.svh``, with ``od_dbg_predictor_apb.svh``, its APB
listener) is an APB listener and a retire listener in every test; it drives nothing. What it
checks and how:

===================  =========================================================================
access               prediction
===================  =========================================================================
GPR, FPR read        the model's register (x0 reads 0)
CSR read             the model's ``csr()`` value, for every number ``dbg_csr_predicted`` accepts;
                     skipped: ``mip``, ``cycle``, ``mcycle``, ``mhpmcounter3..9`` and, with the
                     cache, ``mhpmcounter10..13`` (and ``h`` and
                     user numbers): their values are the design's, and the scoreboard takes them
                     from the design's records too
DPC read             the model's next PC; a different value is accepted only when the next
                     retired record is an interrupt entry (``intr_before``) at that PC, the case
                     of an entry that the design completes before halting (doc/debug.rst,
                     Integration, step 2) and that the model learns from that record
MEM_DATA read        TCM bytes against the model's memory: while the core is known to be halted
                     every byte; while it runs only bytes that no retired program store has
                     written since reset. Bytes inside a region the program reserved for the AXI
                     agent (its AXI-mailbox REGION and SIZE commands) are never predicted (the
                     agent's writes bypass the model), nor are AXI-space reads (the slave agent's
                     memory holds a pattern where nothing was written; the debug memory tests
                     check those against the agent's memory)
LB window read       not modelled (the loop buffer is not architectural); the loop-buffer tests
                     compare readings with each other and the line data with the model's ITCM
IC window read       ``IC_SEL`` as last written (way, fetch line and the set bits below log2
                     of the set count; not predicted before a write since the last core or
                     debug reset), ``IC_INFO`` = ``ICINFO`` of the configuration; ``IC_TAG``
                     to ``IC_DPAR`` not modelled (cache contents); ``ic_dbg`` checks them
                     against the program's code in memory
ID                   from the configuration (``lb_ways``, ``lb_lines``, watchpoints,
                     breakpoints)
CTRL, BP, WP,        the value last written (reset values after a debug reset); ``MEM_ADDR``
MEM_ADDR, MEM_CTRL   advanced by ``2^SIZE`` after every successful ``MEM_DATA`` access with
                     AUTOINC
GPR, FPR, CSR, DPC,  a successful write is applied: ``dbg_write_gpr``, ``set_fpr``, ``set_csr``
MEM_DATA write       (the CSR's write semantics), ``set_pc``, ``dbg_mem_write`` (TCM and AXI
                     space)
===================  =========================================================================

Registers the design does not reset (doc/verification.rst, Program flow: the GPRs and FPRs,
``fflags``, ``frm``, ``fcsr``, ``odflags``, ``odgprsat``, ``odarmode``, the address registers
and the accumulators) hold unknown values until the program or the debugger writes them; the
model starts them at 0. A debug read of such a register is predicted only once it has been
written since the last core reset: by a retired record (GPR, FPR or CSR write, an accumulator
write of a MAC operation) or by a debug write. crt0 clears every GPR, ``OD_DSP_INIT``,
``OD_MAC_INIT`` and ``OD_FP_INIT`` the rest.

Errors. Every transfer's outcome is checked against the set the page allows in the state the
predictor knows: ``ERR_DECODE`` for an address not in the map (breakpoint, watchpoint and
loop-buffer indices beyond the configuration, the unused fourth word of a watchpoint or
loop-buffer line), a misaligned ``PADDR``, a partial ``PSTRB``, a write of a read-only register and
a read of ``CMD``; ``ERR_NOT_HALTED`` for a GPR, FPR, CSR or DPC access or a STEP while the core
is known to run (resumed, with no breakpoint, watchpoint or ``EBREAK_HALT`` that could halt it
and no HALT command since); ``ERR_ILLEGAL`` for an illegal CSR access, an odd DPC, more than one
of HALT, RESUME and STEP in one write and ``MEM_CTRL`` size 3; ``ERR_ALIGN`` and ``ERR_ACCESS``
(core-local region) for ``MEM_DATA``; an AXI-space access may succeed or end with
``ERR_ACCESS`` (bus error). Where two codes can both apply (a running core and an illegal CSR)
either is accepted. The ``ERR`` read after a refused access must hold one of that access's
codes (0 after a write of ``ERR``); a refused access must read 0. A transfer that overlaps a
core or debug reset, or starts within 100 ns of a release, is not predicted (doc/debug.rst,
Resets: its outcome depends on where the reset falls); a successful write in that window is
still applied.

Run control. The predictor converts the start of a transfer from debug to core cycles with
the debug clock period of the run (``+dbg_period_ps``) and the core cycle at its end
(``core_cycle_end`` of the APB transaction).

* Halted: a ``STATUS`` read with HALTED set, or a successful access that needs a halted core, is
  an observation at the core cycle the transfer completed. From four core cycles after it (the
  retire port's register and the monitor's falling-edge sample) up to the start of the next
  RESUME or STEP transfer no retire record may appear; the check is made when that command
  completes (the first records after a RESUME often arrive before the RESUME transfer completes,
  since it completes only after the core left the halted state), at the next halted observation
  and at the end of the test.
* Step: between the start of a STEP and the next halted observation exactly one record retires
  (it commits or traps), or none when the instruction at the model's next PC is an EBREAK and
  ``CTRL.EBREAK_HALT`` is set. DPC after it is checked like every DPC read, which makes it the
  record's ``next_pc``: the loop start after a back edge, the trap entry after a trap.
* Cause: at each new halt the predictor forms the set of causes that can have started it: HALT
  after a completed HALT command since the last run command, STEP after a STEP, BP when an
  enabled breakpoint matches the model's next PC (bits [31:1]), WP when the last retired record
  has a committed access that matches an enabled watchpoint by the page's formula (kind, mask and
  the size bits, both addresses of the dual load), RESET after a core reset with
  ``HALT_ON_RESET`` and nothing retired, EBREAK with ``EBREAK_HALT`` and an EBREAK or C.EBREAK at
  the model's next PC. An empty set fails the test; a ``CAUSE`` read while the core is halted must
  be in the set, BP with the index of the lowest matching breakpoint (so the DPC is that
  breakpoint's address and its instruction has not retired: the model has not executed it) and
  WP with the lowest watchpoint that matches the last retired access (so the watched access has
  retired). When several requests can have started one halt, every cause among them is
  accepted: the page fixes the priority for requests that start the same halt, not for a
  request that arrives while a halt is already requested.

Not predicted: STATUS fields other than HALTED, the loop-buffer window, AXI-space memory, the
latency of transfers (the debug tests check the page's bounds), and debug reads during a reset.
The cycle-level rule that no record leaves W while ``halted_o`` is set is checked by the debug
mailbox (``od_dbg_mbox``) on the pin.

What was run. The predictor is built in every test (``od_env``); with no debug transfer it only
follows the retire stream. All 22 debug tests of ``dv/tests/tests.list`` (``+test=dbg``:
``dbg_regs`` to ``dbg_random_r731``, with the loop, loop-buffer and interrupt tests
``dbg_loop_step``, ``dbg_loop_step_r``, ``dbg_loop_halt``, ``dbg_loop_halt_r``,
``dbg_lb_inspect``, ``dbg_irq``, ``dbg_irq_r``) were run with it against the design in the tree
in both configurations, each with the command its ``make dv-test`` rule runs, on one build per
configuration; every run passed with no predictor error. A few non-debug tests (``rv32i_alu``,
``loop_lb``, ``irq_basic``, ``irq_latency``, ``irq_nest``, ``axi_slave_traffic``, npu-control)
were rerun with the predictor and the interrupt monitor's debug rule in and pass; the whole suite
was not rerun. As a check of the loop and interrupt debug tests, one-line faults were planted in
a copy of the RTL (in the build folder, each behind its own plusarg, one enabled per run;
sensor-hub): interrupts not masked during a step (caught by
``dbg_irq``: an entry during a step), a loop-buffer debug read that clears the line's V bit
(caught by ``dbg_lb_inspect``: the buffer after the inspected pass differs), no rebuild of the
fetch-side loop state on the debug redirect (caught by ``dbg_loop_step``: the loop buffer's E
bits and the step count differ from the free run), a debug CSR read with bit 0 inverted
(caught by the predictor in ``dbg_loop_step``: a loop CSR read differs from the model) and the
younger bundle position issuing during a step (caught by the predictor in ``dbg_loop_step`` and
``dbg_loop_halt``: a STEP retired two instructions); the unchanged copy passes these tests.

Reset state
-----------

As ``doc/registers.rst`` specifies: ``pc`` = ``boot_pc``, machine mode, ``mstatus`` MPP = 11 (M)
with MIE = MPIE = 0 and FS = 00 (Off), ``mhartid`` = ``hart_id``, ``misa`` as configured, every
other CSR 0 (including the DSP state: loops inactive, address registers, accumulators, flags),
except ``odvtab`` = the ITCM base; the shadow stack, staging entry and spilled count are empty.
GPRs and FPRs, which have no specified reset value, start at 0 in the model; test programs
initialise the registers they use, or the test bench sets them with ``set_gpr``.

C++ API
-------

``od_ref::Model`` (``dv/ref/od_ref.h``):

* ``Model(const Config&)``; ``Config`` holds the memory map (``itcm_base``,
  ``itcm_bytes``, ``xdtcm_base``, ``xdtcm_bytes``, ``ydtcm_base``, ``ydtcm_bytes``,
  ``periph_base``, ``periph_bytes``), ``boot_pc``, ``hart_id``, ``irq_sources`` (``N``),
  ``shadow_depth`` and ``pmp_regions`` (default 8), and the options ``has_fpu``, ``axi_data``,
  ``axi_fetch``; defaults are npu-control. ``config_ok(cfg)`` checks it against the rules of
  ``od_cfg_check()`` the model relies on (1 to 16 PMP entries included).
* ``set_pmp_regions(n)`` (1 to 16, resets the PMP state; false otherwise) and ``pmp()`` (the
  ``Pmp`` object, for tests).
* ``const Retire& step(const StepIn& in)`` (``csr_rdata``, ``load_rdata``, ``intr_before``,
  ``intr_ovf``, ``tail_chain``, ``intr_id``, ``intr_prio``); ``step(uint32_t dut_csr_rdata = 0)``
  without events; ``last()`` returns the last record; ``event_error()`` the broken event rules
  of the last step.
* ``ss_count()``, ``ss_spilled()``, ``ss_word(k, w)`` (word ``w`` of the entry ``k`` below the
  top), ``periph_mapped(addr)``.
* ``write_byte``, ``read_byte``; ``pc()``, ``priv()``, ``gpr(i)``, ``fpr(i)``, ``acc(i)`` (40 bits),
  ``csr(addr)`` (machine-mode read without side effects; counters give the model's value; 0 for
  unimplemented numbers).
* ``set_gpr(i, v)``, ``set_fpr(i, v)``, ``set_csr(addr, v)`` (write semantics of the CSR, no access
  check, false for unimplemented numbers): initial state for tests; nothing is retired.
* ``dbg_write_gpr``, ``set_pc``, ``dbg_csr_access``, ``dbg_csr_predicted``, ``dbg_mem_read``,
  ``dbg_mem_write``: the debug hooks (see `Debug`_).
* ``od_ref::fp::compute(op, a, b, c, rm)``: one single-precision operation without a model
  (``fp::Op``: add, sub, mul, div, sqrt, the four fused forms, sign injection, min/max,
  compares, classify, the four integer conversions; ``rm`` 0..4), returning the result bits and
  the flags it raises (``fp::FLAG_*``, ``fflags`` bit order). The F instructions use it; unit
  testbenches may too.

DPI-C functions
---------------

C linkage, scalar arguments only: ``chandle`` is ``void*``, ``int unsigned`` is ``unsigned int``.
Index arguments ``i`` select ``mem[i]``, ``acc_wdata[i]``, ``ar_idx[i]``/``ar_wdata[i]`` (0 or 1)
and ``xs_idx[i]``/``xs_wdata[i]`` (0 to 2).

.. code-block:: systemverilog

  // construction and memory
  function chandle od_ref_new(int unsigned itcm_base, int unsigned itcm_bytes,
      int unsigned xdtcm_base, int unsigned xdtcm_bytes, int unsigned ydtcm_base,
      int unsigned ydtcm_bytes, int unsigned periph_base, int unsigned periph_bytes,
      int unsigned boot_pc, int unsigned hart_id);          // null if the map is invalid
  function chandle od_ref_new_opt(<same ten arguments>, int unsigned has_fpu,
      int unsigned axi_data, int unsigned axi_fetch);
  function chandle od_ref_new_cfg(<same thirteen arguments>, int unsigned irq_sources,
      int unsigned shadow_depth);
  function int unsigned od_ref_set_pmp_regions(chandle h, int unsigned regions);  // 0: bad
  function void od_ref_free(chandle h);
  function void od_ref_write_byte(chandle h, int unsigned addr, int unsigned data);
  function int unsigned od_ref_read_byte(chandle h, int unsigned addr);
  // one instruction; then read its record
  function void od_ref_step(chandle h, int unsigned dut_csr_rdata);
  // with the design's view: events bit 0 intr_before, 1 intr_ovf, 2 tail_chain
  function void od_ref_step_ev(chandle h, int unsigned dut_csr_rdata, int unsigned load_rdata,
      int unsigned events, int unsigned intr_id, int unsigned intr_prio);
  function string od_ref_get_event_error(chandle h);    // "" when the events were legal
  function int unsigned od_ref_get_pc(chandle h);        // also: raw, rvc, pred_off, trap,
  function int unsigned od_ref_get_trap_cause(chandle h); // trap_tval, intr_before, intr_ovf,
  // tail_chain, intr_id, intr_prio, gpr_we, gpr_waddr,
  // gpr_wdata, gpr2_we, gpr2_waddr, gpr2_wdata, fpr_we, fpr_waddr, fpr_wdata, fflags_we,
  // fflags_wdata, acc_we,
  // ar_we, sflag_we, sflag_wdata, csr_we, csr_addr, csr_wdata, next_pc: od_ref_get_<field>(h)
  function int unsigned od_ref_get_acc_wdata_lo(chandle h, int unsigned i);  // bits [31:0]
  function int unsigned od_ref_get_acc_wdata_hi(chandle h, int unsigned i);  // bits [39:32]
  function int unsigned od_ref_get_ar_idx(chandle h, int unsigned i);
  function int unsigned od_ref_get_ar_wdata(chandle h, int unsigned i);
  function int unsigned od_ref_get_xs_we(chandle h);                  // bit i: entry i valid
  function int unsigned od_ref_get_xs_idx(chandle h, int unsigned i);   // CSR number
  function int unsigned od_ref_get_xs_wdata(chandle h, int unsigned i);
  function int unsigned od_ref_get_mem_kind(chandle h, int unsigned i);  // also mem_addr,
  // mem_size, mem_wdata, mem_rdata: od_ref_get_mem_<field>(h, i)
  // architectural state
  function int unsigned od_ref_get_gpr(chandle h, int unsigned i);
  function int unsigned od_ref_get_fpr(chandle h, int unsigned i);
  function int unsigned od_ref_get_acc_lo(chandle h, int unsigned i);
  function int unsigned od_ref_get_acc_hi(chandle h, int unsigned i);
  function int unsigned od_ref_get_csr(chandle h, int unsigned addr);
  function int unsigned od_ref_get_cur_pc(chandle h);
  function int unsigned od_ref_get_priv(chandle h);      // 3 machine, 0 user
  function void od_ref_set_gpr(chandle h, int unsigned i, int unsigned v);
  function void od_ref_set_fpr(chandle h, int unsigned i, int unsigned v);
  function int unsigned od_ref_set_csr(chandle h, int unsigned addr, int unsigned v);
  // debug hooks (see Debug): bytes 1, 2 or 4; csr_access 0 legal, 1 illegal, 2 either
  function void od_ref_dbg_write_gpr(chandle h, int unsigned i, int unsigned v);
  function void od_ref_set_pc(chandle h, int unsigned v);
  function int unsigned od_ref_dbg_csr_access(chandle h, int unsigned addr, int unsigned write);
  function int unsigned od_ref_dbg_csr_predicted(chandle h, int unsigned addr);
  function int unsigned od_ref_dbg_mem_read(chandle h, int unsigned addr, int unsigned bytes);
  function void od_ref_dbg_mem_write(chandle h, int unsigned addr, int unsigned bytes,
      int unsigned v);
  function int unsigned od_ref_get_ss_count(chandle h);
  // single-precision arithmetic without a handle: op is od_ref_pkg::od_ref_fp_op_e (the
  // numbering of od_ref::fp::Op), rm 0..4; another op or rm gives 0 and 32'hFFFF_FFFF
  function int unsigned od_ref_fp_result(int unsigned op, int unsigned a, int unsigned b,
      int unsigned c, int unsigned rm);
  function int unsigned od_ref_fp_flags(int unsigned op, int unsigned a, int unsigned b,
      int unsigned c, int unsigned rm);

SystemVerilog class
-------------------

``od_ref_pkg::od_ref_model`` wraps a handle:

.. code-block:: systemverilog

  class od_ref_model;
    function new(od_pkg::od_cfg_t cfg, logic [31:0] boot_pc, logic [31:0] hart_id,
                 bit has_fpu = 1'b0, bit axi_data = 1'b0, bit axi_fetch = 1'b0);
    function void free();
    function void write_byte(logic [31:0] addr, logic [7:0] data);
    function logic [7:0] read_byte(logic [31:0] addr);
    function void write_word(logic [31:0] addr, logic [31:0] data);  // little-endian
    function od_pkg::od_retire_t step(input int unsigned dut_csr_rdata);
    function od_pkg::od_retire_t step_ev(input int unsigned dut_csr_rdata,
        input int unsigned load_rdata, input bit intr_before, input bit intr_ovf,
        input bit tail_chain, input logic [6:0] intr_id, input logic [3:0] intr_prio);
    function string event_error();
    function logic [31:0] get_gpr(int unsigned i);
    function logic [31:0] get_fpr(int unsigned i);
    function od_pkg::acc_t get_acc(int unsigned i);
    function logic [31:0] get_csr(logic [11:0] addr);
    function logic [31:0] get_pc();     // next instruction the model executes
    function logic [1:0] get_priv();
    function void set_gpr(int unsigned i, logic [31:0] v);
    function void set_fpr(int unsigned i, logic [31:0] v);
    function bit set_csr(logic [11:0] addr, logic [31:0] v);
    // debug hooks (see Debug)
    function void dbg_write_gpr(int unsigned i, logic [31:0] v);
    function void set_pc(logic [31:0] v);
    function int unsigned dbg_csr_access(logic [11:0] addr, bit write);
    function bit dbg_csr_predicted(logic [11:0] addr);
    function logic [31:0] dbg_mem_read(logic [31:0] addr, logic [1:0] size);
    function void dbg_mem_write(logic [31:0] addr, logic [1:0] size, logic [31:0] v);
    function int unsigned get_ss_count();
  endclass

Compile ``rtl/pkg/od_pkg.sv`` before ``dv/ref/od_ref_pkg.sv``, add ``dv/ref`` to the include path
(the package includes ``od_ref_model.svh``) and pass the ``dv/ref/*.cc`` files to Verilator,
for example::

  verilator --binary -Idv/ref -CFLAGS -std=c++17 rtl/pkg/od_pkg.sv dv/ref/od_ref_pkg.sv \
      <testbench files> dv/ref/*.cc

F extension
-----------

The arithmetic of ``dv/ref/od_ref_fp.cc`` uses integer operations only, so the model does not
depend on the host's floating-point unit or its rounding, flush-to-zero or exception settings.
Each operation unpacks its operands (subnormals normalized), forms the exact result, or an
exact truncated significand with a sticky bit, in 64- or 128-bit integers (the product of two
significands is exact; an aligned addend is shifted with its lost bits or'ed into a sticky bit
only when the operands are so far apart that at most one leading bit can cancel; the quotient
has 40 bits plus the remainder as sticky; the square root comes from an exact integer square
root of a 62- or 63-bit radicand), then rounds once and packs. The rules, from the RISC-V F
specification and IEEE 754:

* Rounding: RNE, RTZ, RDN, RUP and RMM (ties away from zero); ``rm`` = 7 takes ``frm``.
* NaN: every NaN result is the canonical NaN ``0x7FC00000``; a signaling NaN operand raises NV.
  FSGNJ*, FMV.X.W, FMV.W.X, FLW and FSW move bits unchanged (payloads kept); FMIN/FMAX return
  the non-NaN operand when only one is NaN.
* Invalid (NV): inf - inf, 0 x inf (in the fused forms also when the addend is a quiet NaN),
  0 / 0, inf / inf, the square root of a negative nonzero value (``sqrt(-0)`` is -0), signaling
  NaN operands, FLT/FLE with any NaN, FEQ and FMIN/FMAX with a signaling NaN, and conversions
  to integer that do not fit.
* Divide by zero (DZ): a finite nonzero value divided by +-0 (result +-inf).
* Overflow (OF, always with NX): the result rounded with an unbounded exponent exceeds the
  largest finite value; the result is +-inf or +-``0x7F7FFFFF`` as the rounding direction says.
* Underflow (UF, always with NX): tininess is detected after rounding, as the F specification
  requires: the result rounded to 24 bits with an unbounded exponent is below 2^-126 in
  magnitude; UF is raised only when the result is also inexact. Subnormal results are kept
  (no flush to zero); an exact tiny result raises nothing.
* Zero signs: an exact zero sum of operands of opposite sign (or ``x - x``) is +0, or -0 in
  RDN; in the fused forms this applies to the exact product plus the addend.
* FMIN/FMAX are the IEEE 754-2019 minimumNumber/maximumNumber (-0 < +0).
* FCVT.W.S and FCVT.WU.S round to an integer per ``rm``; a NaN or a rounded value above the
  range gives ``0x7FFFFFFF`` or ``0xFFFFFFFF``, a rounded value below it (including -inf)
  ``0x80000000`` or 0, with NV and without NX. A negative value that rounds to 0 converts to 0
  with NX only (FCVT.WU.S of -0.5 in RNE, for example).
* FCVT.S.W and FCVT.S.WU round, with NX when the integer is not exactly representable (more
  than 24 significant bits); 0 converts to +0.
* Exception flags accrue (are or'ed) into ``fflags``; a trapping F instruction accrues nothing.

mstatus.FS
----------

``mstatus.FS`` [14:13] and ``SD`` [31] follow ``doc/registers.rst`` (section Standard CSRs, the
``mstatus.FS`` list) and the privileged architecture's floating-point context status:

* FS resets to Off (00); a CSR write of ``mstatus`` stores FS as written, all four values; the
  write itself does not set Dirty; ``SD`` reads 1 exactly when FS is Dirty (11) and ignores
  writes. Trap entry and MRET leave FS unchanged (the model keeps it apart from MIE, MPIE and
  MPP).
* While FS is Off, every F instruction (OP-FP, the fused forms, FLW, FSW and the RVC forms
  C.FLW, C.FSW, C.FLWSP, C.FSWSP) and every CSR instruction on ``fflags``, ``frm`` or
  ``fcsr``, reads included, raises illegal instruction (``mtval`` = the instruction bits).
* FS becomes Dirty when an FPU instruction (any OP-FP or fused form, GPR destinations and
  flagless operations included), an FLW (or C.FLW, C.FLWSP) or a CSR instruction that writes
  ``fflags``, ``frm`` or ``fcsr`` (CSRRW/CSRRWI always, CSRRS/CSRRC with ``rs1`` != x0,
  CSRRSI/CSRRCI with a nonzero immediate) executes without trapping. FSW, C.FSW, C.FSWSP and
  CSR reads leave FS as it is. The state change has no retire-record field; it is seen by later
  reads of ``mstatus`` and by the legality of later F instructions.
* ``Model::csr()`` (inspection) returns the FP CSRs whatever FS holds; ``set_csr(0x300, v)``
  sets FS like a CSR write. The C++ test rig starts F configurations with FS = Initial.

TCM ECC
-------

``od_ref_ecc.cc`` and ``od_ref_ecc.h`` model the SECDED code of the TCMs (doc/tcm.rst, ECC) as far
as it is visible to the program. ``od_ref_ecc.h`` is the (39,32) code written from the page's
definition (data bit ``j``: the ``j``-th 7-bit value with three bits set; check bit ``i``:
``1 << i``), independent of the design's encoder. The memory keeps the true data of every word;
a map keeps, per 32-bit TCM word (DTCM bank word, half of an ITCM line), the 39-bit mask by which
the stored code word differs from the code word of its data.

* Registers: ``ECCCTRL`` (reset 0x7), ``ECCINJLO``, ``ECCINJHI`` and the fields [4:1] of
  ``ECCINJ`` are written by the program's stores and predicted on loads (the last three only
  once written: the specification gives no reset value). ``ECCINJ.ARM``, ``ECCSTAT``,
  ``ECCINIT``, ``ECCCNT[t]``, ``ECCREC`` and ``ECCRECOFF`` take the design's value: they depend
  on reads the model does not see (wrong-path fetches, loads killed in E2, the drain's merge
  reads, the AXI slave and debug) and on the cycle of a scrub. Tests check them in the program
  against the values the specification gives for their controlled sequences.
* Injection: the armed mask applies to the next core store (program order) into the selected
  bank of the selected TCM (ITCM: to the selected half of the stored line), or to index 0 of the
  bank when an ``ECCINIT`` command starts that TCM's engine; the store disarms it. Writes of the
  AXI slave and the debug port, scrubs and held-word write-backs are not seen: a test arms the
  injection with no store in flight (FENCE) and stores to the bank right after.
* Stores: a full word rewrites its word clean; a partial store merges into the corrected word
  (clean) or, when the word is checked and uncorrectable, leaves it poisoned (uncorrectable);
  with the check disabled the merge uses the data as stored (the flipped data bits enter the
  memory). A store into the ITCM rewrites both halves of the line.
* Loads: a checked uncorrectable word read by a core load is a load access fault with ``mtval``
  the access address, after the region and PMP checks (a 32-bit DTCM load checks the words of
  both halfwords; a dual load the words of both halves, X first, after the PMP checks of both);
  a checked corrected word reads its true data and is then held clean (the scrub; the design
  scrubs when the bank holds no other word, which the tests ensure with FENCE before the read);
  an unchecked word reads as stored.
* Fetch: a checked uncorrectable ITCM word is a fault word (``fetch16`` fails, as for a PMP
  denial).
* The ECC sources ``N+3`` and ``N+4`` are in the external class (``mie.MEIE``) for the
  interrupt legality checks. ``periph_mapped`` includes the ECC registers (0x3100 to 0x3108,
  0x3110 to 0x3118, 0x3120, 0x3124, 0x3130 to 0x3138).
* Not modelled: a load whose word has a pending (forwarded) store in the store buffer reads the
  RAM word, which may still be in error; the model has already applied the store. Tests read
  after FENCE. The uncorrectable interrupt-vector word (used as read).

Instruction cache
-----------------

With ``Config::icache_bytes`` nonzero (``Cfg.icache_bytes`` through ``od_ref_set_icache``, set by
the SystemVerilog class right after construction: both shipped configurations) the model knows
the architectural part of doc/icache.rst (Register and CSR map, Event counters); with 0 the
CSRs 0x7C8 to 0x7CD are illegal and the registers below fault, as before the cache.

* ``odicctl`` (0x7C8): resets to 0x34; a write keeps EN, PFEN, PCHK, ALLOC and LOCK (0x337).
  PFBUSY [16] and FILLBUSY [17] follow the fills and prefetches in flight: a read returns the
  model's fields with the design's two bits (``StepIn::csr_rdata``), and so does the read-back
  (``csr_wdata``) of a write.
* ``odicinva``, ``odicinvl``, ``odicpf`` (0x7C9 .. 0x7CB): write-only, read 0, a write reads back
  0. The operations change no architectural state: the model holds no cache contents and its
  fetch always sees the current memory, so FENCE.I and the maintenance operations have no
  effect on it, and the refetch after a write is not modelled (as for a PMP write).
* ``odicncb`` (0x7CC) keeps [31:5] and [0]; ``odicncm`` (0x7CD) keeps [31:5]; both reset to 0.
  0x7CE and 0x7CF stay illegal. All six are machine CSRs (illegal in user mode by the number).
* Event counters 10 to 13 (hits, misses, miss cycles, prefetches) and their ``mcounteren`` and
  ``mcountinhibit`` bits [13:10]: as the other event counters (`Counters`_); ``mhpmevent10`` to
  ``mhpmevent13`` read 10 to 13 (doc/registers.rst: ``mhpmevent3..13`` read as their numbers).
* Core-local registers (0x3200 .. 0x3210; every other word of 0x3200 .. 0x32FF is a precise
  access fault): ``ICINFO`` predicted (``Sets | 2 << 16 | 5 << 24``: 0x05020100 in npu-control,
  0x05020040 in sensor-hub); ``ICINJ`` fields TAG, WORD and LINE [4:1] predicted as the program's
  stores wrote them (reset 0), ``ARM`` [0] the design's (it clears when the next line is written
  into the arrays, a time of the fetch stream the model does not see); ``ICPERRCNT``,
  ``ICPREC`` and ``ICPRECADDR`` the design's (lookups of wrong-path fetches count too).
* A refill beat with an error response is an instruction access fault that only the design
  sees: it is taken as for every AXI fetch (`Memory`_: the design's trap with cause 1 at the
  halfword the model fetches).
* Not modelled: hits, misses, fills, replacement, locking, parity and the timing; the tests
  check them through the cycle counts and the figures of doc/testplan.rst (Instruction cache).

Interpretations of the specification
------------------------------------

Where the specification is silent or could be read two ways, the model does the following.

* EBREAK (and C.EBREAK) writes ``mtval`` = ``pc``, the address of the breakpoint, as the
  privileged architecture describes for breakpoints; ``doc/registers.rst`` lists only faulting
  addresses and instruction bits.
* ``mip`` reads the design's value (MSIP, MTIP, MEIP only); its writes are ignored as
  specified.
* ``mcause`` holds bit 31 and a 7-bit code (``doc/trap.rst``); ``doc/registers.rst`` still says
  [5:0].
* Z and S of a GPR are kept as flags latched with every write (they equal the value's zero and
  sign test except after an interrupt return): the pop restores them with the V flags, as
  ``doc/trap.rst`` lists them in the saved context, while ``doc/isa.rst`` calls them functions of
  the value. A handler that changes a GPR without restoring it leaves the restored flags, which
  the next dynamic predicate on that register reads.
* Interrupt entry requires ``mstatus.MIE`` = 1 in user mode as well (``doc/trap.rst``, Legality),
  unlike the privileged architecture's rule for lower privileges.
* A tail chain changes only what ``doc/trap.rst`` lists; ``mstatus.MIE`` keeps its value.
* The vector word's bit 0 is dropped (the handler address is halfword aligned).
* The vector read uses the model's memory, which always holds the latest store; the design's
  vector read does not search the store buffer, so a program that changes the table must FENCE
  before an interrupt can use the entry.
* A write of ``odssctl`` with both SPILL and FILL still writes ``EXC``.
* An illegal event is still performed, so that the comparison can go on after the error.
* PMP: see `PMP`_. The ``rvc`` bit of an instruction whose first parcel faults is 1 (its
  parcel is delivered as 0x0000 by the fetch path of doc/align.rst); the field has no
  architectural meaning for a trapping instruction.
* GPRs and FPRs have no specified reset value: the model starts them at 0.
* Dual-load exception order: X misaligned, X outside X DTCM, X PMP denial (lower, then upper
  halfword), Y misaligned, Y outside Y DTCM, Y PMP denial; misaligned by the 32-bit load rule
  of each half, so a halfword-aligned pointer in the wrong DTCM is an access fault and one in
  the ITCM is misaligned.
* A 32-bit load whose upper-halfword address comes from the modulo rule is computed with the
  table of ``doc/isa.rst`` also outside the rule's limits (``a`` outside the buffer, ``l < 2``):
  the page says that is what the hardware computes.
* Dual MAC operations set each accumulator's V from its own lane (its saturation or its
  ``-1 x -1`` product).
* The hardware-loop end rule sees the instruction's own writes; an LPSETUP with count zero and
  MRET are taken transfers (no loop-end action).
* CSR instructions report only ``csr_*`` (and ``gpr_*``) in the retire record, not ``sflag_*``,
  ``ar_*`` or ``acc_*``, even for the DSP CSRs.
* Fields that ``doc/isa.rst`` neither uses nor marks "0" are ignored: ``rt`` of a statically
  predicated BRF, ``fs1``/``fs2`` of SET and CLR, ``fs2`` of MOV, and [19:15] of ACCCLR and
  [19:17] of ACCMV.
* FENCE and FENCE.I ignore their reserved fields as the base ISA requires (not illegal).
* ``dut_csr_rdata`` is used for cycle and event counters 3 to 9 (3 to 13 with the instruction
  cache), for ``mip`` and for ``odicctl.PFBUSY`` and ``FILLBUSY``; the other counters read 0.
* An instruction writing ``mcountinhibit``, ``minstret`` or ``minstreth``: see `Counters`_.
* A 32-bit instruction whose second halfword is outside the fetchable space: instruction access
  fault with ``mtval`` = ``pc + 2``, ``mepc`` = ``pc``, ``raw`` = the first halfword.
* WFI in user mode is legal (``mstatus.TW`` reads 0).
* ``mstatus.FS`` is set to Dirty conservatively, as ``doc/registers.rst`` specifies: by every
  FPU instruction, also one that leaves every FP register and flag unchanged (FEQ, FMV.X.W,
  FCLASS), and by every CSR write of an FP CSR, also one that writes the value it had.
* A reserved rounding mode (``rm`` 5 or 6, or ``rm`` = 7 with ``frm`` 5, 6 or 7) on an
  instruction with an ``rm`` field raises illegal instruction; the F specification calls these
  encodings reserved, and illegal instruction is the behaviour it names as compatible.
  Instructions without an ``rm`` field (sign injection, FMIN/FMAX, compares, FCLASS, moves) are
  legal whatever ``frm`` holds.
* ``fflags_wdata`` is the accrued state after the instruction, not the flags it raised: the
  record then also shows whether earlier flags are still set (see `Retire record`_).
* The dynamic flags of x0 as a predicate register: Z = 1, S = 0, V = 0.
* Data loads and stores may target the ITCM; fetch from the DTCMs faults.

Complex MAC and BF16
--------------------

Complex MAC (``Model::exec_cmac``, ``od_ref_mac.cc``): MAC op4 1011, 1100, 1101 of custom-3
f3 = 110 (op4 1110 and 1111 stay illegal); ``p`` = [8] selects the pair ``re`` = acc[2p], ``im`` =
acc[2p + 1], ``c`` = [7] the conjugate form. The four products are ``P()`` of the MAC table
(fractional -1 x -1 = 2^31 - 1); the flag of a saturated product goes to the V of the
accumulator it feeds (``P(lo1, lo2)`` and ``P(hi1, hi2)`` to ``re``, ``P(lo1, hi2)`` and
``P(hi1, lo2)`` to ``im``). R, I and the accumulates are exact in 64 bits and saturated to 40 bits
once per accumulator (CMAC, CMSU), which sets that accumulator's V; CMUL writes R and I, which
always fit. The predicate register is ``re`` (its Z, S and V), checked after the decode (illegal
precedes predication). Both accumulators are written, ``re`` first (``acc_wdata[0]``).

BF16 (``Model::exec_bf16`` and ``fp::bfdot``, ``fp::bf16_pack``, ``fp::bf16_to_s``,
``od_ref_fp.cc``): custom-0 f3 = 101 with f2 = 01 BFDOT, 10 BFCVT.BF16.S, 11 BFCVT.S.BF16. Decode
order: illegal without ``has_bf16``, without the FPU, with ``mstatus.FS`` Off, with ``frm`` 5, 6
or 7 (all three forms, BFCVT.S.BF16 included), with a BFCVT.S.BF16 selector ([24:20]) other than
0 and 1, with a reserved predicate, and with a dynamic predicate on BFDOT or BFCVT.S.BF16 (no
predicate register); then the predicate (BFCVT.BF16.S: its GPR ``rd``). Executed, each accrues
its flags, reports ``fflags`` and sets FS Dirty; predicated off, it changes nothing.

The BF16 arithmetic shares no code with the single-precision operations: every finite term
(the two products, each an exact 16-bit significand times a power of two, and ``fd``) is added
exactly into one 640-bit two's-complement fixed-point integer whose LSB weighs 2^-320 (the
smallest term, a product of two BF16 subnormals, is 2^-266; the largest sum is below 2^258), so
the sum is exact without any sticky-bit argument, and one rounding of its own (``round_wide``)
rounds it to 24 bits (BFDOT) or 8 bits (BFCVT.BF16.S) in the binary32 exponent range: overflow
to infinity or the largest finite value by the direction, subnormal results kept, tininess after
rounding (rounded to p bits with an unbounded exponent, below 2^-126), UF only with an inexact
tiny result. Special cases of BFDOT, in this order: NV for a signaling NaN among the five
inputs and for inf x 0 in either product (whatever the other operands, a quiet NaN included,
as the F extension's fused multiply-add); NV and the canonical NaN for infinities of opposite
signs among the two products and ``fd``, also when another input is a quiet NaN (the
instruction-set page states it; a product with a NaN factor is a NaN, not an infinity); the
canonical NaN for inf x 0 or any NaN input; else the infinity. An exact zero sum is the common
sign when all three terms are zeros of one sign, else +0 (-0 under RDN).
BFCVT.BF16.S rounds ``f[rs1]`` into the low half and ``f[rs2]`` into the high half (a NaN gives
0x7FC0, NV for a signaling one; infinities and zeros exact) and or's the flags of both;
BFCVT.S.BF16 widens one half with 16 zero bits (a NaN gives the canonical NaN, NV for a
signaling one). Unit testbenches reach the three operations without a model handle through
the DPI-C functions ``od_ref_bf16_result`` and ``od_ref_bf16_flags`` (``od_ref_pkg``, kind
``od_ref_bf16_op_e``: 0 BFDOT with a, b packed and c = fd, 1 BFCVT.BF16.S with a for the low and
b for the high half, 2 BFCVT.S.BF16 of a[15:0]; an unknown kind or rounding mode gives result 0
and flags 0xFFFFFFFF).

Tests
-----

``dv/ref/test/run.sh`` builds the C++ unit-test program with
``g++ -std=c++17 -O2 -Wall -Werror`` into ``build/ref`` (or ``$OD_REF_BUILD``), runs it, then
builds and runs ``od_ref_dpi_tb`` under Verilator (``-Wall``), which drives the DPI-C layer and
the SystemVerilog class through a short program (and, in the sensor-hub configuration, an
interrupt entry, a core-local load and an illegal entry through ``step_ev``). It prints ``N passed, M failed`` (every C++
case and the DPI check count one each) and exits nonzero on any failure or on a test that could
not run. Expected values in the tests are worked out by hand from the specification text or
computed by formulas written in the tests independently of the model (for example the random
SIMD comparison and the bit-reversed index order); RVC encodings are taken from the GNU
assembler.

Coverage of the C++ cases: every SIMD operation with saturation corners and V; every MAC
operation in integer and fractional mode including ``-1 x -1`` and 40-bit saturation at both
limits; the three extraction roundings at the half-way points, positive and negative, with and
without saturation, EXTRH/EXTRP and the 41-bit rounding carry; accumulator moves and CSRs; every
address-register mode for loads and stores; modulo wrap forward and backward, steps of the
buffer length and beyond, odd lengths and unaligned bases, the single-correction rule outside
its limits; bit-reversed order for N = 8 words and N = 16 halfwords; the dual load with each
exception; address-register control and LBCTL; loops (single, count zero and one, nested, shared
end address, loop 0 before loop 1, taken branch or trap as last instruction, predicated-off and
RVC last instruction, CSR-programmed); static and dynamic predicates; compares, flag logic, BRF;
32-bit loads (``od_ref_test_ld32.cc``): LW, C.LW, C.LWSP, FLW, C.FLW and C.FLWSP at
halfword-aligned X and Y DTCM addresses at both word parities; every address-register mode
with the modulo wrap inside the access (buffer at an unaligned base with a length that is not a
power of two; POSTM, POSTI, PREM and PREI wrapping, IDXI and IDXR reading past the buffer, the
pointer updates); a buffer ending at the X DTCM end (performed where the linear load faults);
an odd buffer end (wrap to an odd address: misaligned, no update; no wrap: performed);
bit-reversed and linear registers; the dual load with each half at each of the four halfword
positions, with modulo wraps forward and backward on both halves, and its faults (odd wrap in
either half, a DTCM end, the ITCM, the wrong DTCM, X first); the faults that remain (ITCM, AXI,
core-local region, both DTCM ends, odd addresses, LH/LHU odd, SW and FSW at halfword
addresses); predicated-off forms. The PMP cases check the upper halfword denied, the lower
halfword denied and the dual load at halfword addresses. Expected words are assembled by hand
from halfword patterns the tests write.

Instruction cache (``od_ref_test_icache.cc``): the reset values and write masks of ``odicctl``,
``odicncb`` and ``odicncm``, the design's PFBUSY and FILLBUSY in reads and read-backs, the
write-only CSRs reading 0, 0x7CE and 0x7CF illegal, every cache CSR illegal in user mode and
without the cache, debug legality and predictability, the counters 10 to 13 (design's values,
0x3FFD masks, a user read under ``mcounteren.HPM10``, counter 14 and the selectors), and the
core-local registers in both configurations (``ICINFO``, the design's counters, ``ICINJ``
fields, faults for the other words of the window and without the cache).

PMP (``od_ref_test_pmp.cc``: CSR existence and privilege, WARL read-back in both configurations,
every lock rule, every address mode at its boundaries and NAPOT sizes from 8 bytes to the whole
space, the decision rules, loads, stores, every fault order of the dual load, address-register
access addresses, AXI space and the core-local region, fetch parcels with ``mtval`` = pc or pc +
2, the configuration); RV32IM results, loads and stores, RVC forms and reserved RVC encodings,
illegal encodings, traps and user-mode restrictions, CSR access and write semantics, counters,
fetch faults, the FPU and AXI options, the sensor-hub memory map; and a throughput check (at
least two million instructions per second, measured in processor time; ``dv/ref/test/run.sh``
printed 4.5 million for the DSP loop and 4.7 million for the F loop on an idle 8-core machine on
2026-12-19, after the PMP check was given decoded ranges and the ECC lookups a fast path for
memory without errors: before that the two loops ran at 2.1 and 2.9 million, close enough to the
limit that one loaded run fell below it).

F extension cases (``od_ref_test_fp.cc``, ``od_ref_test_fp_host.cc``):

* Corner values worked out by hand from the F specification and IEEE 754, each checked through
  ``fp::compute`` and through the instruction with a static ``rm`` and with ``rm`` = 7 and
  ``frm``: signed zeros of sums, products and fused results in RNE and RDN; infinities and
  every invalid operation; NaN propagation (canonical results, NV for signaling operands only,
  quiet FEQ, signaling FLT/FLE, FMIN/FMAX with one or two NaNs, sign injection keeping
  payloads); halfway cases in every rounding mode for add, subtract, integer-to-float
  conversion and float-to-integer conversion; the overflow threshold (largest finite value
  plus half and a quarter of an ulp, in every mode and both signs); subnormal results, ties at
  2^-150, and both sides of the tininess-after-rounding rule ((2^24 - 1) x 2^-150 rounds to
  2^-126 with UF, (2^25 - 1) x 2^-151 rounds to 2^-126 without UF in RNE, RUP and RMM);
  single rounding of the fused forms (2 x max - max, (1 + 2^-12)^2 - 1); FCLASS of every
  class; FCVT saturation at 2^31, -2^31, 2^32, -1, +-inf and NaN.
* Decoding: the retire record of each destination kind, FMV payloads, ``rd`` = x0; reserved
  encodings (other formats, nonzero ``rs2`` of one-operand forms, unused ``funct3``/``funct5``
  values, RV64-only conversions); ``rm`` 5 and 6 and ``frm`` 5 to 7 illegal for every
  rounding instruction; flag accrual and the ``fflags``/``frm``/``fcsr`` CSRs (write masks,
  user access, ``csr_*`` only for CSR instructions); ``mstatus.FS``: reset Off, the four values
  written, SD, every F instruction and FP CSR access (32-bit and RVC, reads included) illegal
  while Off, Dirty set by every FPU instruction, FLW and FP CSR write from Initial and Clean and
  kept by FSW, CSR reads, trapping F instructions, a trap and MRET; ``fflags_we`` and
  ``fflags_wdata`` of each record kind; every F encoding illegal without the FPU; the DPI-C
  functions ``od_ref_fp_result``, ``od_ref_fp_flags`` and ``od_ref_set_fpr``; a throughput
  check with F instructions (16 to 25 million per second on the development machine).
* Random cross-check against the host's IEEE 754 single-precision arithmetic, an independent
  implementation: add, subtract, multiply, divide, square root, the four fused forms and the
  four conversions, 200,000 samples per operation and rounding mode (13 million in all,
  fixed seeds), results and flags compared; compares, FMIN/FMAX, FCLASS and sign injection
  get 1.8 million more. The host computes on volatile floats under
  ``fesetround`` (RNE, RTZ, RDN, RUP) with ``std::fma`` and ``std::sqrt``; RMM, which the host
  lacks, is RNE except on an exact tie, detected exactly in double arithmetic from the
  midpoint of the RTZ and away-from-zero results; float-to-integer conversions use
  ``floor``/``ceil``/``trunc``/``round`` and the range table of the F specification; the
  non-rounding operations use host comparisons and ``copysign``. Operands are
  biased to special values, subnormals, the overflow and underflow ranges, near-equal operands
  (cancellation), addends near the product, short significands (exact results and ties) and
  integers beyond 24 bits. Each run must hit every flag it can raise, RMM ties, subnormal
  results and inexact results of magnitude 2^-126 at least 100 times, or it fails. A further
  200,000 random instructions run through ``Model::step`` with static and dynamic rounding
  modes against the same oracle. A probe case first checks, on hand-worked values, that the
  host rounds as asked, keeps subnormals, detects tininess after rounding and fuses the
  multiply-add; on a host that does not, the probe and every cross-check case fail.

Interrupt cases (``od_ref_test_irq.cc``; events given as the design would report them, every
expected PC, CSR value, entry word and spilled word worked out by hand): entry with the whole
saved entry read through the window and the pop restoring it (loops, lock mode, flags,
accumulators, the latched Z flag of a GPR the handler changed); entry from user mode and from
each class (bus error, timer, software); eleven illegal entries (``MIE`` 0, each class disabled,
priority equal to ``odlevel``, below or equal to ``odthresh``, priority 0, no such ID, overflow
with a free stack) and legal ones at the limits, the same ID in service, a normal entry into a
full stack; nesting to depth + 2 in both configurations with two overflow traps, spill handlers
written as instructions, the spilled words in memory, then the returns with two underflow traps
and fills back to the program; tail chain (below ``odlevel``, above the saved level) with its
effects and six illegal chains, a chain on a non-MRET, on a standard MRET, with an entry on the
same record; each MRET kind (exception return with an entry present, standard, underflow after a
software SPILL, an interrupt in an exception handler with ``EXC`` saved and restored); the
window CSRs (field masks of every entry word, read-only fields, ignored SPILL and FILL, both
commands, ``odvtab`` WARL in both ITCM sizes, ``odssdata`` read-back, ``mip``, user-mode
access); the core-local decode at every boundary of the map in both configurations; core-local
loads of each size and sign, ``INFO`` and ``MSIP`` predicted in both configurations, stores,
unmapped and misaligned accesses, address-register loads,
the dual load, dropped byte writes; the vector read with ``odvtab`` moved; AXI load and fetch
bus errors taken from the design's trap, and ignored for another address, a TCM load and a
store. Not covered: the spilled count saturating at 255.

Complex MAC cases (``od_ref_test_cmac.cc``, values worked out by hand from the page): every form
(CMAC, CMSU, CMUL, each with and without the conjugate) on both pairs with the retire record's
``acc_we`` and ``acc_wdata``; signed and extreme lanes in integer mode; Q15 products; the
fractional -1 x -1 product in the real and in the imaginary part and its V; 40-bit saturation
of each part at both signs and V cleared by the next write; static and dynamic predicates on
``re`` (not ``im``); EXTRP of a pair with each rounding and saturation of either half; op4 1110
and 1111 and reserved predicates illegal; every form illegal with ``has_cmac`` off.

BF16 cases (``od_ref_test_bf16.cc``): 94 BFDOT rows and 48 BFCVT.BF16.S rows of corner values
worked out by hand (each in the rounding modes it names: ties in every mode, a tie decided by
the second product alone, exact cancellation of products beyond the single range, exact zero
signs, NaNs in each of the five inputs, inf x 0 with a quiet NaN, infinities, overflow by mode
and sign, subnormal inputs and results, tininess after rounding on both sides of 2^-126),
BFCVT.S.BF16 widening; the instructions' retire records, FS Dirty, fflags accrual, rounding by
``frm``, predication (predicated off: no write, no flag, FS unchanged) and every illegal case
(FS Off, ``frm`` 5 to 7, selectors 2 to 31, dynamic predicates, reserved predicates, no FPU, no
BF16). Two randomized comparisons with the host's IEEE 754 arithmetic: 200,000 BFDOTs with one
product zero against the host's single-precision fused multiply-add of the widened operands
(RNE, RTZ, RDN, RUP, results and flags), and 400,000 draws with both products nonzero of which
those whose double-precision sum is exact (two error-free additions show a zero error; all of
them for the exponent ranges drawn) are compared with the host's conversion of that sum to
single under the same modes. A fault planted in the rounding (RNE without the sticky bit) fails
both comparisons and the corner tables.

Debug hooks (``od_ref_test_dbg.cc``): the debug GPR write clears V and ignores x0, ``set_pc``
redirects the next step, the CSR rules (a writable CSR, a read-only number read and written, an
undefined number, ``time``, a loop CSR; ``minstret``, ``mcycle``, ``hpmcounter3h``, ``mip`` and
``mhpmcounter10`` predictability; an FP CSR with FS Off and Initial, and without the FPU) and
memory accesses of every size, the core-local region included.

During development the RV32IMC part was also compared with QEMU user mode (``qemu-riscv32``)
on randomly generated straight-line programs; that comparison is not part of ``run.sh``. The
model's commit logs of the suite's user-level programs, F programs and F random streams
included, are compared with QEMU by ``make dv-qemu-ref`` and ``make dv-qemu``
(doc/verification.rst, QEMU comparison) and with Spike by ``make dv-spike-ref`` and ``make
dv-spike`` (doc/verification.rst, Spike comparison).
