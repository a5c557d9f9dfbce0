Physical memory protection
==========================

This page is the specification and microarchitecture of the physical memory protection unit
``od_pmp`` of ``rtl/trap`` (``rtl/trap/od_pmp.sv``, types and functions in
``rtl/trap/od_pmp_pkg.sv``; ``rtl/trap/trap.f`` lists the files). The architectural rules are
those of the RISC-V privileged specification, Machine-Level ISA, section "Physical Memory
Protection"; this page states the choices the specification leaves to an implementation and how
the unit is built and connected. The CSR access protocol (E1 read, W write broadcast, legality
in ``od_csr``) is described on the trap page.

Summary
-------

* ``Cfg.pmp_regions`` entries: 8 in npu-control, 4 in sensor-hub (1 to 16 are legal).
* Address matching OFF, TOR, NA4 and NAPOT; permissions R, W, X; lock bit L. Grain 4 bytes
  (G = 0): every mode, NA4 included, is selectable.
* The lowest-numbered matching entry decides. Machine mode: no match allows, an unlocked entry
  allows, a locked entry enforces its permissions. User mode: no match denies, a matching entry
  grants its permissions.
* Checked: every instruction fetch (per 2-byte parcel, ITCM, loop-buffer hits and AXI space
  alike) and every load and store of the load-store unit (TCM, core-local region and AXI space;
  both halves of the dual X/Y load, and both halfwords of a 32-bit load in a DTCM). Not checked: debug accesses, the AXI slave port, the
  store-buffer drain (its stores were checked before they entered) and the interrupt
  vector-table read.
* Faults are precise: instruction access fault (cause 1) on the instruction that reaches W, load
  access fault (5) and store access fault (7) from E2; ``mtval`` the faulting address.
* Each check is combinational: one compare per entry and a priority select over registered,
  precomputed entry state. No pipeline stage inside the unit; fetch registers the result from F1
  into F2, the load-store unit checks its E2 registers.

Privilege
---------

The privilege of a data check is ``od_csr``'s ``priv_o`` (``2'b11`` machine, ``2'b00`` user) in
the cycle of the check. ``mstatus.MPRV`` is not implemented (``mstatus`` has no MPRV bit, as on
the registers page), so loads and stores are checked with the current privilege. There is no
supervisor mode. The privilege changes only at an exception entry, an interrupt entry (at its
shadow-stack push, trap page), MRET and the interrupt return, each of which flushes every
younger instruction and redirects fetch. Therefore:

* a fetch is checked with the privilege of the instruction it delivers (every instruction
  fetched before a privilege change is discarded by the change), by the fetch privilege rule
  below;
* a load or store is checked with the privilege of its own instruction.

Fetch privilege rule. Every trap and every interrupt enters machine mode, but an interrupt entry
switches ``priv_o`` only at its push, after the vector read and possibly after the handler's
first line fetches. The fetch check therefore uses machine privilege for every fetch started by
a ``REDIR_TRAP`` or ``REDIR_VECTOR`` redirect of ``od_trap`` (the handler redirect of a vector
read included) and for its successors until the next ``od_trap`` redirect of another cause
(``REDIR_XRET``, ``REDIR_FENCEI``); every other fetch uses ``priv_o``. A return
(``REDIR_XRET``: MRET or interrupt return) registers its redirect at the W edge that also
switches ``priv_o``, so its target is fetched at the privilege being returned to; a refetch
keeps the current privilege. A refetch at W during an interrupt entry registers the vector
again (``REDIR_VECTOR``, trap page), so the handler is still checked as machine mode. An E1
mispredict keeps the mode: an interrupt entry issues nothing before its push, and in a trap
handler ``priv_o`` is machine mode anyway. ``od_fetch`` forms the fetch privilege
(``pmp_priv_o``) and ``od_pmp`` takes it on ``fetch_priv_i``. The reference model checks each
fetch at the privilege the instruction executes in (it enters machine mode before the handler's
first fetch and reads the vector word unchecked), which is the same rule.

CSRs
----

=====================  =======  ===========================================================
CSR                    number   content
=====================  =======  ===========================================================
pmpcfg0..pmpcfg3       0x3A0..  ``pmp(4k+j)cfg`` in bits ``[8j+7:8j]`` of pmpcfg\ ``k``;
                       0x3A3    bytes of entries ``Cfg.pmp_regions`` and above read 0 and
                                ignore writes
pmpcfg4..pmpcfg15      0x3A4..  read 0, writes ignored (entries 16 to 63 are not implemented)
                       0x3AF
pmpaddr0..pmpaddr15    0x3B0..  ``pmpaddr[31:0]`` = physical address bits 33:2 of entry
                       0x3BF    ``i``; ``pmpaddr{i}`` for ``i >= Cfg.pmp_regions`` reads 0,
                                writes ignored
pmpaddr16..pmpaddr63   0x3C0..  read 0, writes ignored
                       0x3EF
=====================  =======  ===========================================================

Access: every number of 0x3A0..0x3AF and 0x3B0..0x3EF is a legal machine-mode read/write CSR
in both configurations, implemented entry or not. In user mode each is an illegal instruction
(``od_csr`` decides from the number bits [9:8] = 11), ``mtval`` the instruction bits. So the
unimplemented entries are *read-only zero*, not illegal: the privileged specification allows
every PMP field to be read-only zero, and software that probes the entries (write a nonzero
value to a pmpaddr, read it back) finds the implemented number without a trap. In sensor-hub
(4 entries) pmpcfg0 holds entries 0 to 3 and every other pmpcfg reads 0; in npu-control (8)
pmpcfg0 and pmpcfg1 hold entries 0 to 7.

pmpNcfg byte: ``[7]`` L, ``[6:5]`` reserved, read 0, ``[4:3]`` A (0 OFF, 1 TOR, 2 NA4, 3 NAPOT),
``[2]`` X, ``[1]`` W, ``[0]`` R.

WARL rules (the value read back, also in the retire record of the writing instruction, which
carries the CSR as stored):

* Grain 4 bytes (G = 0). All 32 bits of pmpaddr are writable and read back as written in every
  mode (no bits read as 0 or 1 for NAPOT or OFF); NA4 is selectable. Physical addresses are 32
  bits, so accesses have bits 33:32 zero: a TOR top at or above ``0x4000_0000`` covers the top
  of the address space, and a NAPOT region with a base at or above 4 GB matches no access.
* R = 0 with W = 1 is reserved. A write of that combination stores W = 0 (R = 0, X, A and L as
  written): the entry grants less than was asked, never more. (R = 0, W = 1, X = 1 is stored as
  X only.)
* Reserved bits ``[6:5]`` read 0 whatever is written.
* Reset: every entry OFF (pmpcfg 0), unlocked, no permission, pmpaddr 0. User mode can therefore
  access nothing until machine mode programs an entry; machine mode accesses everything.

Lock. An entry with L = 1 ignores writes of its pmpcfg byte and of its pmpaddr until reset (L
can only be cleared by reset). When a locked entry ``i`` has A = TOR, writes of
``pmpaddr{i-1}`` (its lower bound) are ignored too, whatever the mode and lock of entry
``i-1``; a locked TOR entry 0 protects nothing below. The other bytes of a pmpcfg write are
applied normally (a write of pmpcfg0 with entry 1 locked changes entries 0, 2 and 3). The lock
state before the write decides: a write that sets L takes effect in full, and the entry is
locked from the next instruction on. Setting L on an OFF entry locks it too (and a locked OFF
entry still protects nothing below: only a locked *TOR* entry protects its lower bound). A
locked entry applies its R/W/X to machine mode as well.

Matching and decision
---------------------

For entry ``i`` with ``a = pmpaddr{i}`` and a word address ``y`` (byte address / 4):

* OFF: matches nothing. ``pmpaddr{i}`` still serves as the lower bound of a TOR entry ``i+1``.
* TOR: ``pmpaddr{i-1} <= y < a`` (lower bound 0 for entry 0), whatever the mode of entry
  ``i-1``; empty (matches nothing) when ``pmpaddr{i-1} >= a``.
* NA4: ``y == a``.
* NAPOT: ``a`` ends in ``t`` ones below a zero (``t`` from 0 to 31); the region is
  ``2^(t+3)`` bytes, aligned, and ``y`` matches when it equals ``a`` on every bit above bit
  ``t``. ``t = 0`` is 8 bytes. An all-ones ``a`` has no zero and covers the whole 34-bit
  physical address space, so every access.

Decision of one access: the lowest-numbered entry that matches any byte of it decides; it must
match all bytes, or the access fails. A matching entry allows a machine-mode access when L = 0;
otherwise its R (load), W (store) or X (fetch) bit decides. No matching entry: machine mode is
allowed, user mode is denied (at least one entry is always implemented).

Checked accesses
----------------

Every check below is one *access* in the sense of the decision rule, with the privilege of its
instruction.

Loads and stores
~~~~~~~~~~~~~~~~

* Every load and store of the load-store unit is checked at E2, by construction from its E2
  record (a record that reads or writes memory is checked; there is no unchecked access kind):
  LB/LH/LW/LBU/LHU, SB/SH/SW, every address-register load and store of the DSP extension
  (post- and pre-modify, indexed, modulo, bit-reversed: the address checked is the access
  address, not the updated pointer), both halves of the dual X/Y load, and FLW/FSW when the F
  extension is present. Loads need R, stores need W.
* Every target region is checked: ITCM (data side), X and Y DTCM, the core-local region and AXI
  space. The region rules of the load-store page still apply (a dual load outside X/Y DTCM,
  an access to an unmapped core-local offset): they give the same access-fault cause and
  ``mtval`` as a PMP denial.
* Loads and stores are at most 4 bytes wide. Stores and sub-word loads are naturally aligned,
  and so is every 32-bit load outside the X and Y DTCM; a misaligned access takes the
  address-misaligned exception (cause 4 or 6) and is never performed, so the PMP is not
  consulted for it. A 32-bit load in a DTCM (LW, FLW, the address-register word load, each half
  of the dual load) needs only a halfword-aligned address ``A``, and its upper halfword is read
  at the upper-halfword address ``A2`` (``A + 2``, or the modulo wrap of it; instruction-set
  page, *32-bit loads in the DTCMs*). Such a load is checked as two accesses: the halfword at
  ``A`` and the halfword at ``A2``, each a naturally aligned 2-byte access with R permission. A
  word-aligned load without a wrap is checked as the word at ``A`` and its upper halfword, which
  lie in the same grain. With the 4-byte grain every checked access lies in one grain, so
  partial matches cannot occur; a halfword-aligned load whose two halfwords lie in two grains,
  or a wrapped one, is allowed only when both grains allow it.
* The dual X/Y load is two 32-bit loads (X address and Y address), each checked as above: four
  checks, the lower and upper halfword of the X half and of the Y half.
* A predicated-off instruction performs no access and is not checked (no fault).
* Effects of a denied access: a load writes no register and no pointer; the TCM read done in E1
  (or the data-side ITCM read) is discarded; an AXI-space load is not sent to the BIU (no AXI
  read is issued); a core-local load is not performed; a store never enters the store buffer
  and writes nothing anywhere; no address register is updated. The store buffer holds only
  checked, committed stores, and its drain is not checked again.

Instruction fetch
~~~~~~~~~~~~~~~~~

* Fetch is checked per 2-byte parcel (the instruction alignment of RV32C), each an aligned
  2-byte access needing X; the specification allows a fetch that spans two grains to be
  decomposed this way. A parcel lies in one 4-byte grain, so the fetch unit checks each 64-bit
  fetch line as two words: ``allow[0]`` for bytes 0 to 3, ``allow[1]`` for bytes 4 to 7.
* An instruction takes an instruction access fault when any of its parcels lies in a denied
  word. ``mtval`` is the address of the first denied parcel: ``pc`` when the first parcel is
  denied, ``pc + 2`` when only the second parcel of a 32-bit instruction is denied (at
  halfword 1 of a line with word 1 denied, or at halfword 3 with word 0 of the next line
  denied). The non-executable regions (X DTCM, Y DTCM, core-local region) and an AXI bus error
  on the line give the same cause and the same ``mtval`` rule.
* The check is on the fetch address, wherever the line comes from: ITCM bank, loop buffer or
  AXI. Loop-buffer hits are checked on use like ITCM reads: the buffer stores and returns lines
  without regard to PMP (a line may be allocated while the PMP denies it, and a buffered line
  stays valid when the PMP changes), and every fetch that hits is checked with the PMP state and
  privilege of that fetch. A PMP change after a line was buffered therefore takes effect at the
  next fetch of that line, and the buffer's contents and hit counter do not depend on PMP.
* AXI space: a line whose needed words (from the fetch offset on) are all denied is not read on
  AXI: it becomes a fault line without a request. A line with one allowed and one denied needed
  word is read (a 64-bit read that holds an executable word); the denied word's data is discarded
  and never decoded. ITCM lines are always read (an ITCM read has no side effect); a denied
  word's data is replaced by zero before the fetch queue.
* Speculative fetches (a path later discarded by a mispredict, a redirect or a refetch) may be
  checked and denied without effect: only an instruction that reaches W traps.
* The interrupt vector-table read (the word at ``odvtab + 4 * ID``, always in the ITCM) is an
  implicit read of the interrupt hardware, not an instruction, and is not checked (the word is
  taken from the F2 line data before denied words are cleared); the handler's fetches are checked
  like any other, with machine privilege (fetch privilege rule above).

Not checked
~~~~~~~~~~~

Debug accesses (register and memory access of the debug unit, through the TCM arbiters' debug
port or the BIU), the AXI slave port (it reaches the TCMs without passing the pipeline), the
store-buffer drain, and the vector-table read. PMP restricts only what the core's own
instructions fetch, load and store.

Faults and their order
----------------------

==================  ====================================================  ===========================
access              order (first that applies wins)                       ``mtval``
==================  ====================================================  ===========================
fetch               instruction access fault is the highest-priority      ``pc`` or ``pc + 2`` (above)
                    exception of an instruction (before illegal
                    instruction, ECALL, EBREAK); first parcel before the
                    second
load, store         1. address misaligned (cause 4 / 6); 2. access fault  the access's byte address
                    (cause 5 / 7): region rule or PMP denial (same        (``addr``), also when the
                    cause and ``mtval``, so their order is not            denied halfword is the
                    visible; a 32-bit DTCM load: lower halfword, then     upper one (``A2``)
                    upper); 3. AXI bus error of the load (cause 5),
                    only for an allowed load
dual X/Y load       1. X misaligned; 2. X access fault (region or PMP,    the X or the Y address
                    lower then upper halfword); 3. Y misaligned; 4. Y     of the faulting half
                    access fault (region or PMP, lower then upper)        (``a_x`` or ``a_y``)
==================  ====================================================  ===========================

All these faults are precise: the instruction does not commit, nothing younger commits, every
older instruction has committed, ``mepc`` is the instruction's PC and ``mcause`` the cause.
Stores have no imprecise PMP error (only AXI write bus errors are imprecise, and a denied store
never reaches the bus).

Ordering: CSR writes
--------------------

A PMP CSR write is applied at the clock edge that ends the writing instruction's W cycle. CSR
instructions are serializing, so no younger load or store is in E1 or E2 then: every later load
and store is checked with the new values. Younger instructions may already have been fetched
and checked with the old values, so every committed CSR instruction that writes (``csrrw``,
``csrrwi`` always; ``csrrs``, ``csrrc``, ``csrrsi``, ``csrrci`` with a nonzero ``rs1`` or
``uimm``) a number in 0x3A0..0x3EF refetches its successor with FENCE.I's refetch redirect:
the fetch queue and every younger instruction are discarded and fetch restarts at the next PC
with the new configuration (the loop buffer is not invalidated and the store buffer is not
drained; neither is needed, as every fetch and access is checked on use). This holds for writes that are ignored (locked entry, unimplemented entry) as
well: the rule is by CSR number. A PMP CSR read without a write does not refetch. Cost: the
same refetch redirect as after FENCE.I (fetch page, redirects), a few cycles per PMP CSR write;
PMP programming is not on any timed path of the requirements.

Microarchitecture
-----------------

State per implemented entry, all reset to zero and written only by CSR writes:

* ``cfg_q[i]`` (8 bits) and ``addr_q[i]`` (32 bits), the architectural registers;
* ``match_q[i]``, the match record, recomputed and registered whenever ``cfg_q[i]`` or
  ``addr_q[i]`` is written (``od_pmp_pkg::pmp_decode`` of the next values): ``tor``, ``masked``
  (NA4 or NAPOT), ``care`` (the 32-bit mask of word-address bits that must equal ``addr_q[i]``:
  all ones for NA4, ``~(a ^ (a + 1))`` for NAPOT, which clears the size field), ``perm_u`` (X, W,
  R) and ``perm_m`` (all ones unless L).

The write path (W): number decode, lock test from ``cfg_q``, legalization, the 32-bit
incrementer of the care mask and the register enables. It is registered state to registered
state apart from the ``od_csr_wr_t`` broadcast.

The check of one word address ``y`` against entry ``i``, in parallel for all entries:

* ``lt[i] = y < addr_q[i]``, one 32-bit magnitude compare;
* ``eq[i] = ((y ^ addr_q[i]) & care[i]) == 0``;
* ``hit[i] = masked[i] & eq[i] | tor[i] & lt[i] & ~lt[i-1]`` (the compare of the entry below is
  the lower bound, shared; entry 0 has no lower bound);
* priority select: one-hot of the lowest ``hit`` (``pmp_first``), AND with the permission vector
  of the access type and privilege (from ``match_q`` and ``priv_i``, registered), OR-reduced;
  ``allow = ~valid | (any hit ? selected permission : machine mode)``.

The fetch line shares its compares between its two words: the line address is compared once
with ``addr_q[i][31:1]`` (less-than and equality); ``{line, b} < addr_q[i]`` is
``line < hi | line == hi & b < addr_q[i][0]``, and for NA4 (``care[0]`` = 1) ``addr_q[i][0]``
picks the word. Every check port therefore has one compare stage per entry, independent of the
number of ports.

Timing and size (ORFS synthesis, ASAP7 slow corner, 2.5 ns, ports timed as registered:
``make -f syn/syn.mk synth-unit UNIT=od_pmp CFG=<cfg>``):

==============  ======  =========================================================  ==========
configuration   cells   worst path                                                 slack
==============  ======  =========================================================  ==========
npu-control     6,584   write path ``cfg_q`` to ``match_q`` (care mask); checks:     1,744 ps
                        ``addr_q`` to ``fetch_allow_o`` 641 ps, slack 1,779 ps
sensor-hub      3,292   check ``addr_q`` to ``data_allow_o`` 616 ps; write path      1,804 ps
                        slack 1,812 ps
==============  ======  =========================================================  ==========

So a check takes about 0.65 ns from registered inputs before placement; the connection below
puts it after a register (E2) or after the F1 address multiplexer and before a register (F1 to
F2).

Ports
-----

Parameters: ``Cfg``; ``csr_rd_req_t``, ``csr_rd_rsp_t``, ``csr_wr_t`` (defaults the od_pkg CSR
bus structs); ``fetch_req_t`` (default ``od_pmp_pkg::od_pmp_fetch_req_t``: ``valid``, ``addr``
of type ``line_addr_t``); ``data_req_t`` (default ``od_pmp_pkg::od_pmp_data_req_t``:
``valid``, ``addr``, ``size`` log2 bytes, ``store``); ``NumData`` (data check ports, default 2;
``od_core`` sets 4).

=====================  ====  ==============================  ===================================
port                   dir   type                            meaning
=====================  ====  ==============================  ===================================
``clk_i``              in    ``logic``                       clock
``rst_ni``             in    ``logic``                       asynchronous reset, active low
**CSR bus**
``csr_rd_req_i``       in    ``csr_rd_req_t``                E1 read; ``hit`` ignores ``re``
``csr_rd_rsp_o``       out   ``csr_rd_rsp_t``                hit for 0x3A0..0x3AF, 0x3B0..0x3EF
                                                             and the read data, combinational
``csr_wr_i``           in    ``csr_wr_t``                    W write broadcast
**privilege**
``priv_i``             in    ``logic [1:0]``                 ``od_csr`` ``priv_o``: data checks
``fetch_priv_i``       in    ``logic [1:0]``                 ``od_fetch`` ``pmp_priv_o``: fetch
                                                             check (fetch privilege rule)
**fetch check**
``fetch_req_i``        in    ``fetch_req_t``                 line address, valid
``fetch_allow_o``      out   ``logic [1:0]``                 word ``k`` (bytes ``4k..4k+3``) may
                                                             be executed; ``2'b11`` when not
                                                             valid
**data check**
``data_req_i``         in    ``data_req_t [NumData-1:0]``    address, size, store, valid
``data_allow_o``       out   ``logic [NumData-1:0]``         the access may be performed; 1 when
                                                             not valid
=====================  ====  ==============================  ===================================

Assertions (``ifndef SYNTHESIS``): ``priv_i`` and ``fetch_priv_i`` are 00 or 11; the priority selects are one-hot or
zero; a valid data request is naturally aligned and at most 4 bytes wide, with known address
and kind; a valid fetch request has a known address; a locked entry and the lower bound of a
locked TOR entry do not change; every match record equals the decode of its registers; no entry
holds reserved bits or R = 0 with W = 1.

Connection to the pipeline
--------------------------

The unit is instantiated once in ``od_core`` (``u_pmp``, ``NumData`` = 4): the fetch port and
the four data ports share the entry state.

* CSRs: ``csr_rd_req_i`` is the E1 CSR read request, ``csr_rd_rsp_o`` the seventh element of
  ``od_csr``'s ``unit_rsp_i`` (``NumRsp`` = 7: branch file, LSU, MAC unit, hardware loops,
  ``od_trap``, FPU, PMP), ``csr_wr_i`` the W write broadcast, ``priv_i`` ``od_csr``'s ``priv_o``,
  ``fetch_priv_i`` ``od_fetch``'s ``pmp_priv_o`` (through ``od_core_fe``). The legality of
  the numbers follows from the hit (trap page, legality).
* Refetch (``od_core_wb``): a committing CSR instruction that writes a number of 0x3A0..0x3EF
  (``od_pmp_pkg::pmp_csr_hit``) raises ``refetch_o`` with its next PC, like FENCE.I; ``od_trap``
  flushes everything younger and redirects fetch (``REDIR_FENCEI``). The write and the redirect
  are both registered at the same W edge, so the refetched line is checked with the new state.
  During an interrupt entry (``od_trap`` in ENTRY or OVF) the refetch commits its instruction and
  registers the sequencer's redirect again (``REDIR_VECTOR``, trap page): the vector and the
  handler are fetched after the write, the handler as machine mode.
* Fetch privilege (``od_fetch``, ``pmp_priv_o`` to ``fetch_priv_i``): machine mode from a
  ``REDIR_TRAP`` or ``REDIR_VECTOR`` redirect until the next ``od_trap`` redirect of another cause
  (``fetch_m_q``), else ``priv_i`` (Privilege, above). The vector word is selected from the F2
  line data before denied words are cleared, so the vector read is not checked.
* Core-local port (``od_lsu``, ``od_lsu_periph``): a core-local load's register-port read is gated
  with the X check (``deny_i``); a denied load holds E2 one cycle and its registered denial
  (``ld_deny_q``) ends the hold. The W record's ``pst`` (the store enters the core-local store
  register at commit) excludes a denied store, so a denied core-local access never reaches the
  port.
* Fetch (``od_fetch``): ``pmp_line_o`` is the F1 line address ``f1_addr[31:3]`` (fetch port
  ``valid`` tied to 1); ``pmp_allow_i`` is registered into F2 with the line when F1 fires
  (``f2_allow_q``), like the BTB result, and travels with an AXI line through the F2 FIFO. At
  the queue write, word ``k`` is a fault word when the line is a fault line (non-executable
  region, PMP-denied AXI line, AXI bus error) or ``allow[k]`` is 0; the data of a fault word is
  cleared. ``fl_fault_o`` is one bit per word. For a line in AXI space whose needed words are all
  denied (``!allow[1] && (f1_addr[2] || !allow[0])``) F1 makes a fault line without a request.
  ITCM lines (bank or loop buffer) are always read; the loop buffer sees no PMP signal
  (``f2_fault_i`` stays 0), so its allocation, hits and contents are independent of PMP.
* Align (``od_align``): the fetch-queue line record holds the two fault bits; an instruction's
  first-parcel fault is the bit of the word that holds its first parcel, its second-parcel fault
  that of the word of its second parcel (possibly in the next line); ``fault`` and
  ``fault_upper`` keep their meaning, and decode gives ``mtval`` = ``pc`` or ``pc + 2``.
* Load-store unit (``od_lsu``), E2, four data ports (``data_req_i`` elements 0 to 3):
  ``pmp_x_req_o`` = the X or single access (``valid`` for a load or store record that is not
  predicated off and has no E1 fault of that address; its address and store bit; its size, or a
  halfword for a 32-bit load at a halfword-aligned address), ``pmp_y_req_o`` = the Y address of
  the dual load (valid without any E1 fault; a word, or a halfword when the address is halfword
  aligned), ``pmp_xu_req_o`` = the upper halfword ``A2`` of a 32-bit DTCM load of the X or
  single access, ``pmp_yu_req_o`` = the upper halfword of the Y half (each a halfword load with
  the validity of its lower check); all from E2 registers only. ``rsp_o.fault`` adds the four
  denials with the order of the fault table (the upper check of a half after its lower one,
  ``mtval`` the access address of the half in both cases; one more E2 bit, ``fault_y``, says an
  E1 fault is on the Y address).
  The W record's ``st`` (the store enters the buffer at commit) excludes a denied store. The
  store-buffer room count that feeds ``e1_hold_o`` still counts a denied store in E2 (it stays a
  function of registers; at most one cycle of hold before the trap flushes the pipeline).
* AXI loads: the BIU request is raised at the end of the first E2 cycle only when the PMP allows
  the load; a denied load's hold ends in its second E2 cycle on the registered denial
  (``pmp_deny_q``), so ``e2_hold_o`` stays a function of registers. A denied AXI load therefore
  stays two cycles in E2 and reports its fault; no AXI read is issued (asserted in ``od_lsu``).
* The data-side ITCM read of a load is requested from E2 registers whatever the PMP decides (the
  request is a function of registers, as the fetch grant requires); its data is discarded when
  the load faults.

Cycle cost: none for an allowed fetch or access (no stall or hold depends on a check result
except the end of a denied AXI load's hold, which uses a register). For code and data in the
TCMs the cycle count of a program that does not fault is therefore the same under every PMP
configuration; in AXI space a line the PMP denies becomes a fault line without a bus read, which
changes the timing of a speculative fetch there. A denied AXI load leaves E2 after two
cycles with its fault (an allowed one waits for its response); a committed PMP CSR write costs
the refetch of its successor, as FENCE.I does.

Timing of the connection:

* E2: the data checks start from E2 registers (address, size, kind), in parallel with the TCM
  read data, forwarding merge and alignment, and end in the fault and cause multiplexer into the
  W register. Nothing of the check is in E1, so the AGU path into the DTCM address (the E1
  critical path) and the load data path (RAM output, merge, alignment, W register) are
  unchanged.
* F1: the fetch check follows the F1 address multiplexer (registered selects and sources) and
  ends in ``f2_allow_q``; only the AXI request decision (``line_req_o.valid`` and F1's fire) takes
  the allow bits combinationally. The ITCM request, the loop-buffer lookup and its chip-enable
  suppression do not see the check.

Measured (timing page, PMP in the pipeline; ``make synth-unit UNIT=od_core CFG=npu`` with and
without the connection, and ``make synth CFG=sensor``, WC after synthesis; these runs had the two
data ports of the X and Y address and were not repeated with the four ports; the upper-halfword
checks are two more copies of the same check on E2 registers, in parallel with the others): the E2 check into
the W record +1,230 ps (+1,228 ps without PMP), the load data paths from the DTCM read data
unchanged (+1,724 / +1,678 ps against +1,725 / +1,691 ps), the AGU address path +582 ps (+414 ps
without PMP: mapping noise, the path does not pass the check); the F1 check into
``f2_allow_q`` +763 ps (npu-control) and +747 ps (sensor-hub top); PMP entry registers through a
data check into the W record +980 ps (npu-control) and +646 ps (sensor-hub top). No worst path
of either run passes ``od_pmp``.

Verification
------------

Unit testbench ``dv/unit/pmp`` (``run.sh``; Verilator ``--binary --timing --assert`` with random
initial state, both shipped configurations, six tests each; ends with ``N passed, N failed`` and
exits nonzero on any failure, a build failure or a missing required event).

* Reference ``od_pmp_model``, written from the privileged specification and the choices above:
  each entry is a byte range ``[lo, hi)`` of the 34-bit address space (TOR from the two address
  registers, NA4 four bytes, NAPOT from the count of trailing ones), and an access is the set of
  its bytes; the lowest-numbered entry that holds any byte decides, a partial hold fails. It
  shares no code or structure with the RTL (no masks, no compares of the word address). CSR
  model: pmpcfg bytes and pmpaddr with the lock rules, 64 CSR-visible entries, the
  implemented ones writable.
* Stimulus (``od_pmp_gen``): per episode a reset and a configuration of every entry, modes drawn
  by profile weights, addresses in a window shared by the entries so they overlap: TOR chains
  with steps of one word to 16 MB, empty and inverted TOR ranges, TOR tops above 4 GB, NA4 words,
  NAPOT regions of every size (0 to 32 trailing ones, bases above 4 GB), random permissions
  including R = 0 with W = 1, locks, random reserved bits, pmpcfg before or after pmpaddr, and
  rewrites; then checking cycles with extra CSR writes (locked entries, the lower bound of a
  locked TOR entry, unimplemented entries, numbers outside the range). Every cycle: a CSR read
  (implemented, unimplemented and foreign numbers), a random privilege, a fetch line and two data
  accesses of random size and kind, at entry boundaries (lo, hi and the words next to them),
  inside a region or random.
* Checked every cycle: CSR hit and read data, both fetch words (each against both of its parcels
  in the model), both data ports, the allow bits of invalid requests; resets, also asynchronous
  in the middle of a cycle with writes and requests going on (``reset_traffic``).
* Tests (profiles): ``mixed``, ``napot_sizes``, ``tor_chains``, ``locks`` (60 % locked entries,
  many writes to them), ``csr_warl`` (writes in 60 % of checking cycles), ``reset_traffic``.
  Each must produce its events: every NAPOT size deciding an access (except ``tor_chains``), NA4,
  TOR, TOR entry 0, TOR above 4 GB, an access inside an inverted TOR range, a lower entry deciding
  against a higher matching one, machine mode denied and allowed by locked entries and allowed by
  an unlocked entry without the permission, no-match in both modes, user allow and deny, a store
  denied where a load is allowed, a fetch line with different word answers, writes ignored for
  each lock reason, R = 0 / W = 1 writes, writes and reads of unimplemented entries, reads of
  foreign numbers, and (``reset_traffic``) resets under traffic.

Run: ``dv/unit/pmp/run.sh``: 12 passed, 0 failed (about 40,000 cycles and 190,000 checks per
test). Twelve one-line faults planted in a copy of the RTL (TOR lock, NAPOT mask, machine-mode
lock rule, user no-match rule, NA4 word select of the fetch line, R = 0 / W = 1 legalization,
priority, TOR bound, fetch compare, stale match record, CSR range, pmpaddr width) each failed
all twelve tests with model mismatches, also with the assertions compiled out.

Not covered by the unit testbench: the connection to the pipeline (above). At the top level the
existing suite runs with the unit connected (its programs run in machine mode with every entry
OFF, or program PMP entries for user mode); the top-level PMP tests are written from this page
by another team member and are not part of this page's results.
