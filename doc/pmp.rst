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
* Checked: instruction fetch (per 4-byte word of each fetch line) and the loads and stores of
  slot 0 (both addresses of the dual X/Y load). Not checked: debug accesses and the AXI slave
  port, which do not go through the pipeline.
* Each check is combinational: one compare per entry and a priority select over registered,
  precomputed entry state. No pipeline stage inside the unit.

Privilege
---------

The privilege of every check is ``od_csr``'s ``priv_o`` (``2'b11`` machine, ``2'b00`` user).
``mstatus.MPRV`` is not implemented (``mstatus`` has no MPRV bit, as on the registers page), so
loads and stores are checked with the current privilege, like fetches. There is no supervisor
mode. The privilege changes only at trap entry and MRET, which flush everything younger and
redirect fetch; the new privilege is in effect from the cycle of the redirect.

CSRs
----

=====================  =======  ===========================================================
CSR                    number   content
=====================  =======  ===========================================================
pmpcfg0..pmpcfg3       0x3A0..  ``pmp(4k+j)cfg`` in bits ``[8j+7:8j]``; bytes of entries from
                       0x3A3    ``Cfg.pmp_regions`` on read 0 and ignore writes
pmpcfg4..pmpcfg15      0x3A4..  read 0, writes ignored (entries 16 to 63 are not implemented)
                       0x3AF
pmpaddr0..pmpaddr15    0x3B0..  ``pmpaddr[31:0]`` = physical address bits 33:2 of entry i;
                       0x3BF    entries from ``Cfg.pmp_regions`` on read 0, writes ignored
pmpaddr16..pmpaddr63   0x3C0..  read 0, writes ignored
                       0x3EF
=====================  =======  ===========================================================

All are machine-mode read/write (user mode: illegal instruction, decided by ``od_csr`` from the
number). The unit answers the whole standard range, 16 pmpcfg and 64 pmpaddr numbers, so that
software that probes the entries finds read-only zero fields instead of traps; the specification
allows every PMP field to be read-only zero. The number of implemented entries is found by
writing a nonzero value to a pmpaddr and reading it back.

pmpNcfg byte: ``[7]`` L, ``[6:5]`` reserved, read 0, ``[4:3]`` A (0 OFF, 1 TOR, 2 NA4, 3 NAPOT),
``[2]`` X, ``[1]`` W, ``[0]`` R.

Implementation choices (WARL):

* Grain 4 bytes (G = 0). All 32 bits of pmpaddr are writable and read back as written in every
  mode; NA4 is selectable. Physical addresses are 32 bits, so accesses have bits 33:32 zero: a
  TOR top at or above ``0x4000_0000`` covers the top of the address space, and a NAPOT region
  with a base at or above 4 GB matches no access.
* R = 0 with W = 1 is reserved. A write of that combination stores W = 0 (R = 0, X, A and L as
  written): the entry grants less than was asked, never more.
* Reserved bits ``[6:5]`` read 0.
* Reset: every entry OFF, unlocked, no permission, pmpaddr 0. User mode can therefore access
  nothing until machine mode programs an entry.

Lock. An entry with L = 1 ignores writes of its pmpcfg byte and its pmpaddr until reset. When a
locked entry ``i`` has A = TOR, writes of ``pmpaddr[i-1]`` (its lower bound) are ignored too. The
other bytes of a pmpcfg write are applied normally. The lock state before the write decides: a
write that sets L takes effect, and the entry is locked from the next cycle on. Setting L on an
OFF entry locks it too.

Write ordering. A CSR write is applied at the clock edge that ends the instruction's W cycle.
Loads and stores after it are checked with the new values (CSR instructions are serializing).
Fetches of younger instructions may already have been checked with the old values, so a
committed write of a PMP CSR must refetch the next instruction, as FENCE.I does (see
Integration); with that, fetches too see the new configuration from the next instruction on, as
the specification requires without paging.

Matching and decision
---------------------

For entry ``i`` with ``a = pmpaddr[i]`` and a word address ``y`` (byte address / 4):

* OFF: matches nothing. ``pmpaddr[i]`` still serves as the lower bound of a TOR entry ``i+1``.
* TOR: ``pmpaddr[i-1] <= y < a`` (0 for entry 0), whatever the mode of entry ``i-1``; empty when
  ``pmpaddr[i-1] >= a``.
* NA4: ``y == a``.
* NAPOT: ``a`` ends in ``t`` ones below a zero (``t`` from 0 to 32); the region is ``2^(t+3)``
  bytes, aligned, and ``y`` matches when it equals ``a`` on every bit above bit ``t``. ``t = 0``
  is 8 bytes; an all-ones ``a`` covers everything.

Decision of one access: the lowest-numbered entry that matches any byte of it decides; it must
match all bytes, or the access fails. A matching entry allows a machine-mode access when L = 0;
otherwise the R (load), W (store) or X (fetch) bit decides. No matching entry: machine mode is
allowed, user mode is denied (at least one entry is always implemented).

Which accesses are checked, and what an access is:

* Loads and stores are naturally aligned and at most 4 bytes wide (misaligned accesses take the
  misaligned exception in E1 and are not checked). With a 4-byte grain such an access lies in
  one grain, so every entry matches all of its bytes or none: partial matches cannot occur, and
  the word address decides. The dual X/Y load is two 4-byte loads; both are checked.
* Instruction fetch is checked per 2-byte parcel (the instruction alignment of RV32C), each an
  aligned access; the specification allows a misaligned fetch to be decomposed. A parcel lies in
  one grain, so the check works per 4-byte word of the 64-bit fetch line: ``allow[0]`` for bytes
  0 to 3, ``allow[1]`` for bytes 4 to 7. An instruction takes an instruction access fault when
  any of its parcels lies in a denied word. For a 32-bit instruction whose first parcel is
  allowed and whose second is denied (at halfword 1 with word 1 denied, or at halfword 3 with
  word 0 of the next line denied), the fault is on the second parcel and ``mtval`` is
  ``pc + 2``.
* Faults: instruction access fault (cause 1), load access fault (5), store access fault (7),
  ``mtval`` the faulting address (the parcel's for a fetch). A load that faults discards the
  TCM read already done in E1; a store that faults does not enter the store buffer; an AXI-space
  load that faults is not sent to the BIU.
* The interrupt vector-table read goes through fetch and is checked like a fetch, in machine
  mode (only a locked entry without X can deny it).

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

So a check takes about 0.65 ns from registered inputs before placement; the fetch and LSU
connections below put it after a register (E2) or after the F1 address multiplexer and before a
register (F1 to F2).

Ports
-----

Parameters: ``Cfg``; ``csr_rd_req_t``, ``csr_rd_rsp_t``, ``csr_wr_t`` (defaults the od_pkg CSR
bus structs); ``fetch_req_t`` (default ``od_pmp_pkg::od_pmp_fetch_req_t``: ``valid``, ``addr``
of type ``line_addr_t``); ``data_req_t`` (default ``od_pmp_pkg::od_pmp_data_req_t``:
``valid``, ``addr``, ``size`` log2 bytes, ``store``); ``NumData`` (data check ports, default 2).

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
``priv_i``             in    ``logic [1:0]``                 ``od_csr`` ``priv_o``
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

Assertions (``ifndef SYNTHESIS``): ``priv_i`` is 00 or 11; the priority selects are one-hot or
zero; a valid data request is naturally aligned and at most 4 bytes wide, with known address
and kind; a valid fetch request has a known address; a locked entry and the lower bound of a
locked TOR entry do not change; every match record equals the decode of its registers; no entry
holds reserved bits or R = 0 with W = 1.

Integration
-----------

The unit is instantiated once in ``od_core`` (the fetch port and the LSU ports share the entry
state). These steps connect it; none changes the unit.

1. ``od_core``: instantiate ``od_pmp #(.Cfg(Cfg)) u_pmp`` with ``csr_rd_req_i`` = the E1 CSR
   read request, ``csr_wr_i`` = the W write broadcast, ``priv_i`` = ``od_csr`` ``priv_o``;
   ``csr_rd_rsp_o`` becomes one more ``unit_rsp_i`` element of ``od_csr`` (``NumRsp`` + 1). From
   then on pmpcfg/pmpaddr are legal in machine mode.
2. Refetch on a PMP CSR write: ``od_core_wb`` treats a committing CSR instruction whose number
   is in 0x3A0..0x3EF and that writes (``od_csr_wr_t.we``) like FENCE.I: ``refetch_o`` with the
   next PC, so that the next instruction is fetched after the new configuration is in the
   registers. (The write and the refetch redirect are both registered at the same W edge; the
   refetched line is checked in the next cycle.)
3. ``od_lsu``, E2: data port 0 = ``{valid: e2_valid_q & (e2_q.load | e2_q.store) &
   ~e2_q.pred_off, addr: e2_q.addr_x, size: e2_q.size, store: e2_q.store}``; data port 1 =
   ``{valid: e2_valid_q & e2_q.dual & ~e2_q.pred_off, addr: e2_q.addr_y, size: 2, store: 0}``.
   All fields are E2 registers, so the check adds nothing to E1. Fault priority in E2, oldest
   rule first: an E1 fault of the X address (misaligned, region), then ``~data_allow_o[0]``, then
   an E1 fault of the Y address, then ``~data_allow_o[1]``. This needs one more E2 register bit,
   "the E1 fault is on the Y address" (the E1 fault block already knows it). A PMP fault gives
   ``fault = 1``, cause 5 (load, dual load) or 7 (store) and ``tval`` the address of that port.
   The load data of a faulting access is discarded (the TCM read of E1 is not used).
4. ``od_lsu``, stores: the W record's ``st`` (the store commits into the buffer) excludes a PMP
   fault. The store-buffer room count that feeds ``e1_hold_o`` may keep counting the faulting
   store (``e2_st`` without the PMP term): the count stays a function of registered state, and
   the cost is at most one cycle of hold before the trap flushes the pipeline.
5. ``od_lsu``, AXI-space and data-side ITCM loads: register ``~data_allow_o[0]`` at the end of the
   first E2 cycle (``e2_pmp_fault_q``). The BIU load request of the second E2 cycle requires
   ``~e2_pmp_fault_q``, and the E2 hold of an AXI load ends when ``e2_pmp_fault_q`` is set, so a
   denied AXI load never reaches the bus and reports its fault one cycle later. The ITCM data
   load may be requested regardless (a TCM read has no side effect).
6. ``od_fetch``: drive ``fetch_req_i = {valid: 1, addr: f1_addr[31:3]}`` in F1 and register
   ``fetch_allow_o`` into F2 when F1 fires, like the BTB result (``f2_pmp_allow_q``). The path
   is the F1 address multiplexer (registered selects) plus the 0.65 ns check into a flop. In F2
   the line is written with a per-word fault: ``fault[k] = ~f2_pmp_allow_q[k]`` for ITCM lines
   and fault lines of the non-executable regions (both words), the data of a denied word forced
   to zero. For AXI lines, ``f2_pmp_allow_q`` goes into the F2 FIFO with the other F2 fields;
   at the response ``fault[k] = line_rsp_i.err | ~allow[k]``. The AXI read of a denied line is
   still issued (fetch reads are speculative and side-effect free; its data is replaced by
   zeros); gating ``line_req_o.valid`` with the check would put the check in front of F1's fire
   decision. The loop buffer's ``f2_fault_i`` stays the fault-line source only: a PMP-denied
   word is masked at the queue write, so the buffer still supplies the allowed word of a hit.
7. ``od_fetch`` to ``od_align``: ``fl_fault_o``/``fl_fault_i`` become ``logic [1:0]`` (one bit
   per 4-byte word); the line record of the fetch queue holds both bits; in the bundle,
   ``fault0`` is the bit of the first parcel's word (``w_line[first_idx].fault[first_hw[1]]``)
   and ``fault1`` that of the second parcel's word; ``fault``/``fault_upper`` keep their rules.
   The assertion "faulting line with zero data" becomes "every faulting word has zero data".
8. Reference model (``dv/ref``) and registers page: the rules of this page (CSR range, WARL
   choices, lock, matching, per-parcel fetch checks, no MPRV, refetch after a PMP CSR write).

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

Not covered here: the connection to the pipeline (the integration steps above), which is tested
at the top level once built.
