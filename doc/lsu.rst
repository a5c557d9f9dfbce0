Load-store unit and address generation
======================================

This page is the microarchitecture of ``rtl/lsu``: the load-store unit ``od_lsu``, its address
generation unit ``od_agu`` (address registers, pointer forwarding, address arithmetic), the
pointer-update adder ``od_agu_upd``, the store buffer ``od_store_buffer``, the DTCM
request and response path ``od_lsu_dtcm`` (both banks of a DTCM in one cycle, the second read of
a wrapped load), the data-side ITCM and AXI load path ``od_lsu_ext`` (BIU load port), the fault
logic ``od_lsu_fault`` (E1 alignment and region checks, the E2 fault priority), the E2 load
data path ``od_lsu_data`` (store-to-load forwarding, merge, halfword assembly, alignment) and the
core-local port ``od_lsu_periph`` (store register and load issue of the register port). Instruction
semantics are those of the instruction-set page (address registers and update rules,
address-register loads and stores, dual X/Y load); the pipeline signals are those of the
inter-unit interfaces page; the TCM protocol is the TCM page; loads and stores to AXI space go
through the bus interface unit (BIU page); loads and stores to the core-local region go through
the register port of the interrupt controller (interrupt controller page, Register port).
``rtl/lsu/lsu.f`` lists the files of the folder.

Stage summary
-------------

====  =========================================================================================
E1    operand and pointer forwarding, AGU (access address and upper-halfword address of each
      half, pointer updates), region decode, alignment and region checks, store data and
      byte-enable formation, DTCM read issue on one or both banks of each DTCM (directly from
      the AGU addresses, no grant), stall decisions from registered state
E2    DTCM read data (X and Y, each from one or two banks; the second read of a wrapped load),
      data-side ITCM access, AXI load through the BIU, core-local load through the register
      port, store-to-load forwarding over both words of each half from the store in W and the
      store buffer, byte merge, halfword assembly, load alignment and extension, precise fault
      (including the core-local offset decode)
W     pointer updates and the store commit with ``commit_i``; the store enters the buffer, or
      for the core-local region the one-entry store register
====  =========================================================================================

Loads read the TCMs speculatively in E1; nothing architectural happens before commit: pointer
updates, address-register writes and stores take effect only when the instruction leaves W with
``commit_i``. A killed or predicated-off instruction has no effect and its results are never
forwarded.

FLW and FSW (and C.FLW, C.FSW, C.FLWSP, C.FSWSP) are word loads and stores of this unit like LW
and SW: the request has ``size`` = word and ``fp`` = 1, which the unit does not otherwise use. They
take the same paths (X/Y DTCM, data-side ITCM, AXI space through the BIU), the same misaligned,
access-fault and bus-error exceptions, and store-to-load forwarding in both directions (an FSW's
data is forwarded to a later LW or FLW, an SW's to a later FLW). The FPR side is the core's:
``od_core_fp`` forwards the FSW data (FPR ``rs2``) into ``wdata`` of the E1 request, and the FLW
data leaves through ``rdata`` into the slot-0 W result register, from which ``od_core_wb`` writes
the FPR file at commit (Pipeline core page, FP side).

od_lsu ports
------------

Parameters: ``Cfg`` (``od_pkg::od_cfg_t``), type parameters ``lsu_req_t`` (``od_lsu_req_t``),
``agu_d_t`` and ``agu_fwd_t`` (``od_dec_pkg::od_agu_d_t``, ``od_agu_fwd_t``: the AGU's D inputs),
``lsu_rsp_t`` (``od_lsu_rsp_t``), ``csr_rd_req_t``, ``csr_rd_rsp_t``, ``csr_wr_t`` (``od_pkg``),
``dtcm_req_t``/``dtcm_rsp_t`` (``od_tcm_pkg::od_dtcm_req_t``/``od_dtcm_rsp_t``, the drain port),
``dtcm_core_req_t``/``dtcm_core_rsp_t`` (``od_tcm_pkg::od_dtcm_core_req_t``/``od_dtcm_core_rsp_t``:
one read request and one response per bank, the core port),
``itcm_req_t``/``itcm_rsp_t`` (``od_tcm_pkg::od_itcm_req_t``/``od_itcm_rsp_t``) and
``biu_ld_req_t``, ``biu_ld_rsp_t``, ``biu_st_req_t`` (``od_biu_pkg::od_biu_ld_req_t``,
``od_biu_ld_rsp_t``, ``od_biu_st_req_t``), ``reg_req_t``, ``reg_rsp_t``
(``od_irq_pkg::od_reg_req_t``, ``od_reg_rsp_t``) and ``pmp_req_t``
(``od_pmp_pkg::od_pmp_data_req_t``).

========================  ===  ================  ============================================
port                      dir  type              meaning
========================  ===  ================  ============================================
``clk_i``                 in   ``logic``         clock
``rst_ni``                in   ``logic``         asynchronous reset, active low
*pipeline control*
``e1_adv_i``              in   ``logic``         E1 moves to E2 at the end of the cycle
``e2_adv_i``              in   ``logic``         E2 moves to W
``w_adv_i``               in   ``logic``         W leaves (commit or trap)
``kill_e1_i``             in   ``logic``         discard E1
``kill_e2_i``             in   ``logic``         discard E2
``commit_i``              in   ``logic``         the slot-0 instruction in W commits (with w_adv)
``e1_pred_off_i``         in   ``logic``         E1 slot-0 instruction predicated off (late;
                                                 only registered)
``e1_hold_o``             out  ``logic``         registered state: the LSU cannot take the E1
                                                 instruction this cycle
``e2_hold_o``             out  ``logic``         registered state: the E2 access waits
*request and response*
``agu_d_i``               in   ``agu_d_t``       D stage: slot-0 record's addressing fields,
                                                 offset, operand A and its forwarding select
``agu_fwd_i``             in   ``agu_fwd_t``     results entering E2 and W (AGU operand copies)
``req_i``                 in   ``lsu_req_t``     slot-0 LSU instruction in E1, forwarded operands
``rsp_o``                 out  ``lsu_rsp_t``     E2 result: load data, fault, addresses, pointer
                                                 updates for the retire record
*CSR bus*
``csr_rd_req_i``          in   ``csr_rd_req_t``  CSR read in E1 (odarmode, a/m/b/l)
``csr_rd_rsp_o``          out  ``csr_rd_rsp_t``  ``hit`` and read data
``csr_wr_i``              in   ``csr_wr_t``      CSR write at W
*X DTCM*
``xdtcm_core_req_o``      out  ``dtcm_core_``    E1 load reads, one per bank (to
                               ``req_t``         ``u_xdtcm_arb.core_req_i``); the second read of
                                                 a wrapped load from E2 registers
``xdtcm_core_gnt_i``      in   ``logic``         ``core_gnt_o`` (registered state)
``xdtcm_core_rsp_i``      in   ``dtcm_core_``    read data of each bank, the cycle after
                               ``rsp_t``
``xdtcm_drain_req_o``     out  ``dtcm_req_t``    store-buffer head for the X DTCM
``xdtcm_drain_gnt_i``     in   ``logic``         drain accepted
*Y DTCM*
``ydtcm_core_req_o``      out  ``dtcm_core_``    as X
                               ``req_t``
``ydtcm_core_gnt_i``      in   ``logic``
``ydtcm_core_rsp_i``      in   ``dtcm_core_``
                               ``rsp_t``
``ydtcm_drain_req_o``     out  ``dtcm_req_t``
``ydtcm_drain_gnt_i``     in   ``logic``
*ITCM data side*
``itcm_core_req_o``       out  ``itcm_req_t``    data-side ITCM load, from E2 registers
``itcm_core_gnt_i``       in   ``logic``         ``u_itcm_arb.core_gnt_o``
``itcm_core_rsp_i``       in   ``itcm_rsp_t``    read data the cycle after the grant
``itcm_drain_req_o``      out  ``itcm_req_t``    store-buffer head for the ITCM
``itcm_drain_gnt_i``      in   ``logic``
*arbitration state*
``sb_full_o``             out  ``logic``         registered: store buffer full (``drain_first_i``
                                                 of all three arbiters)
``tcm_force_i``           in   ``logic``         registered: forced slave slot this cycle
                                                 (``force_o`` of the arbiters)
*BIU data side*
``biu_ld_req_o``          out  ``biu_ld_req_t``  AXI load from E2 registers (``valid``,
                                                 ``addr``, ``size``), to ``u_biu.ld_req_i``
``biu_ld_gnt_i``          in   ``logic``         ``ld_gnt_o``: the BIU takes the load
``biu_ld_rsp_i``          in   ``biu_ld_rsp_t``  ``ld_rsp_o``: the 64-bit beat or a bus error
``biu_ld_overlap_i``      in   ``logic``         ``ld_overlap_o``: a write in flight writes a
                                                 byte of ``biu_ld_req_o``
``biu_st_req_o``          out  ``biu_st_req_t``  store-buffer head for AXI space
                                                 (``u_biu.st_req_i``)
``biu_st_gnt_i``          in   ``logic``         ``st_gnt_o``: the store is taken (posted)
``biu_wr_idle_i``         in   ``logic``         ``wr_idle_o``: no AXI write in flight
*core-local port*
``periph_req_o``          out  ``reg_req_t``     register request from LSU registers (a load
                                                 from E2, a store from the store register), to
                                                 ``u_irq.reg_req_i``
``periph_rsp_i``          in   ``reg_rsp_t``     ``reg_rsp_o``: the response, the cycle after
                                                 the request
*PMP (od_pmp)*
``pmp_x_req_o``           out  ``pmp_req_t``     E2 registers: X or single access (valid,
                                                 address, size, store)
``pmp_y_req_o``           out  ``pmp_req_t``     E2 registers: Y access of the dual load
``pmp_xu_req_o``          out  ``pmp_req_t``     E2 registers: upper halfword ``A2`` of a 32-bit
                                                 DTCM load (X or single)
``pmp_yu_req_o``          out  ``pmp_req_t``     E2 registers: upper halfword of the Y half
``pmp_x_allow_i``         in   ``logic``         the X or single access may be performed
``pmp_y_allow_i``         in   ``logic``         the Y access may be performed
``pmp_xu_allow_i``        in   ``logic``         the upper halfword of X may be read
``pmp_yu_allow_i``        in   ``logic``         the upper halfword of Y may be read
========================  ===  ================  ============================================

Stalls
------

``e1_hold_o`` is the OR of, each computed from flops only (the E1 pipeline register of
``od_core``, which holds ``req_i``'s ``valid`` and ``op``, and the LSU's own state):

* a load or dual load in E1 and ``tcm_force_i`` (the arbiters give the cycle to the AXI slave);
* a load or dual load in E1 and the store buffer full (the drain gets the bank first);
* a store in E1 and ``count + stores in E2 + store in W >= Cfg.sb_entries`` (the buffer could
  not take the store when it commits; the count is registered, the E2/W stores are the LSU's
  stage registers);
* a FENCE in E1 and the store buffer not empty, or an AXI write not yet answered
  (``biu_wr_idle_i`` low; FENCE and FENCE.I are serializing, so every older store is already in
  the buffer; they wait until it has drained and every AXI store has its B response), or a
  core-local store in E2, in W or in the store register (not yet presented).

The E1 hold is conservative: it uses the instruction class, not the address, so every term is a
few gates from flops. While ``e1_hold_o`` or ``e2_hold_o`` is set, the LSU issues no TCM read.

``e2_hold_o``: a DTCM load in E2 whose second read (a wrapped upper halfword in the bank of its
lower halfword) has not yet been granted, a data-side ITCM load in E2 whose read has not yet
returned, an AXI load in E2 whose BIU response has not arrived, or a core-local load in E2 before
its response cycle (all below). All are functions of flops: the E2 register, the LSU's request state
and the BIU's registered response valid. The core-local hold does not use the offset decode (an
unmapped load takes the same hold cycle), so the decode is not on the hold path.

Regions and faults
------------------

The region of each access address is decoded in E1 with ``od_pkg::addr_region``. Faults are
decided in E1, registered, and raised in E2 (``rsp_o.fault``, ``cause``, ``tval`` = faulting
address); a predicated-off instruction raises none. Priority: misaligned, then access fault; for
the dual load the X half is checked first, then the Y half.

=================  ==============================================================================
access             result
=================  ==============================================================================
misaligned         load/store address misaligned: halfword at an odd address, store word not
                   aligned; 32-bit load by the rule of the instruction-set page (*32-bit loads
                   in the DTCMs*): ``A`` odd; in a DTCM ``A2`` odd or not in the DTCM of ``A``;
                   elsewhere ``A`` not word aligned
X or Y DTCM        E1 read of one or both banks, data in E2 (one more E2 cycle for a wrapped
                   upper halfword in the bank of the lower one); stores through the store
                   buffer
ITCM               loads: data-side ITCM access in E2 (below); stores through the store buffer
core-local region  loads and stores through the register port (below); an offset outside the
                   register map (``od_irq_pkg::irq_reg_mapped``) is a load or store access
                   fault with ``tval`` = the address, decided in E2
AXI space          loads: through the BIU, holding E2 until the response (below); a bus error
                   is a load access fault with ``tval`` = the load address; stores through the
                   store buffer, drained to the BIU as posted writes
dual load          load access fault unless ``a_x`` is in X DTCM and ``a_y`` in Y DTCM
=================  ==============================================================================

PMP (``od_pmp``, doc/pmp.rst) checks every access in E2 from the E2 registers: ``pmp_x_req_o`` the
X or single address, ``pmp_y_req_o`` the Y address of the dual load, each with its size and kind
(loads R, stores W). A 32-bit DTCM load is checked as two halfwords (the PMP grain is 4 bytes, so
each halfword is checked with the word that holds it): ``pmp_x_req_o`` at ``A``, ``pmp_xu_req_o``
at ``A2`` (``pmp_y_req_o`` and ``pmp_yu_req_o`` for the Y half), each a naturally aligned halfword;
a word-aligned load without a wrap checks the word at ``A`` and its upper halfword, which is the
same grain. The upper-halfword checks rank after the lower-halfword check of the same half, and
their denials report ``tval`` = ``A`` (or ``a_y``); a record that reads or writes memory is always
checked, so every access kind the unit performs is covered by construction. A denial is a load or
store access fault with ``tval`` the access address of the denied half. Fault order: an E1 fault of
the X address (misaligned, region), a PMP denial of it, an E1 fault of the Y address, a PMP denial
of it, then the AXI bus error of an allowed load or an uncorrectable ECC word of an allowed
TCM load (doc/tcm.rst, ECC: ``err`` of a DTCM or data-side ITCM response; for a dual load the X
half before the Y half, ``tval`` the access address of the half; the error of a first read is
kept with its data while a load in a modulo wrap reads its second word). A denied load's TCM data
is discarded; a denied
AXI load is never requested from the BIU (the request is raised at the end of the first E2 cycle
only when allowed, and the hold ends in the second cycle on the registered denial); a denied store
is not entered into the buffer (the W record's store bit excludes it).

A core-local access is checked like any other (the PMP covers the whole address space). A denied
core-local load is never requested from the register port: ``od_lsu_periph``'s issue is gated with
the check result, the load holds E2 one cycle like a mapped load and its registered denial ends
the hold, so the hold stays a function of registers. A denied core-local store is not loaded
into the store register (the W record's core-local store bit excludes it), so it never reaches
the port; it traps at W. A denial ranks before the unmapped-offset fault; both are access faults
with ``tval`` the address, so the order is not visible. Timing: the gate puts the PMP compare of
the E2 address on the register-port read request (the request is not registered), a path of
about one 32-bit compare and the priority select plus the request gate.

A faulting access updates no pointer and buffers no store. The core-local offset decode is the
only other fault decided in E2: it reads the E2 address register, so it lengthens neither the E1
address path nor the E2 load-data path; it feeds ``rsp_o.fault`` and the commit state of a store
only, not the E2 hold nor the register-port request.

Core-local accesses
-------------------

The core-local region (``Cfg.periph_base``, ``Cfg.periph_bytes``) is served by the interrupt
controller's register port: one request per cycle, always accepted, the response in the next
cycle with the register value of the request cycle; a write acts at the end of its request
cycle. Every request comes from LSU registers; byte and halfword accesses use the byte enables
and lanes of the store data, and loads extract and extend from the returned word like any load.

* Loads (not the dual load, which faults as for any region other than X/Y DTCM): requested from
  the E2 registers in the load's *issue cycle*, the first E2 cycle in which no older core-local
  store is in W or in the store register (both registered state). The issue cycle is the one E2
  hold cycle; the response arrives in the next cycle, the word is aligned and extended, and E2
  advances (if W is held the result is captured as for a TCM load). So a core-local load with no
  older core-local store in flight spends two cycles in E2 (load-to-use three cycles). The request
  is gated with ``kill_e2_i``: an older instruction in W can still trap in the first E2 cycle, and
  a killed load never reaches the port. A core-local load forwards nothing from the store buffer.
* Stores: a core-local store does not enter the store buffer. When it leaves W with
  ``commit_i`` it loads the one-entry store register (address, byte enables, lane data), which
  presents the write in the next cycle; one store per cycle can leave W, so the register is
  always free. The store register takes the port before a load: a load in E2 waits while a
  core-local store is in W or in the store register, then issues, and so reads the stored value.
  A store costs no stall; a load directly behind a store waits two cycles (the store's W cycle
  and its presentation cycle).
* Predicated-off, misaligned and killed accesses never reach the port, nor does an unmapped
  store. An unmapped load reads in its issue cycle like a mapped one (reads have no side
  effects; the answer is ``err``), but its access fault is already decided from the address, so
  the decode stays off the request path.

What a program sees (ordering):

* Core-local accesses are performed in program order: a core-local load returns the value
  written by every older core-local store and never a value written by a younger one (younger
  stores are still in E1, E2 or W when the load issues, and stores reach the port only after
  commit).
* Core-local stores are not ordered with TCM or AXI stores still in the store buffer: a
  core-local store is performed in the cycle after its commit, while an older TCM store may still
  wait in the buffer for its bank. The core's own loads still see the buffered data (forwarding),
  so this is visible only to another master (AXI slave, debug) or to a register whose effect
  depends on memory; FENCE orders them (it waits for the buffer, the AXI write responses and the
  core-local store register). Likewise ``BERRST`` reports an AXI store's error only after its B
  response: FENCE before reading it covers every older store.
* Core-local loads are not ordered with AXI stores in the buffer either (they are independent
  devices); the register port has no side effects on reads.

DTCM loads (od_lsu_dtcm)
------------------------

A DTCM load reads, per half (the X or single access, and the Y half of the dual load), its lower
word ``A >> 2`` and, for a 32-bit load, its upper word ``A2 >> 2`` (*32-bit loads in the DTCMs*,
instruction-set page; a sub-word load uses ``A`` for both). The DTCM core port
(``od_dtcm_core_req_t``) carries one read per bank: bank ``A[2]`` reads the lower word; bank
``A2[2]``, when it is the other bank, reads the upper word in the same cycle. So a linear load at
``A[1:0] = 2`` holds both banks of its DTCM in E1, and a dual load with both halves at such
addresses holds all four DTCM banks. The bank addresses are a 2:1 multiplexer per bank between
``A`` and ``A2``, selected by ``A[2]``; ``A2`` comes from the AGU in parallel with ``A`` (below), so
no adder is in series with the access address.

Second read: when ``A2`` lies in another word of the bank of ``A`` (only after a modulo wrap:
``A[2] = A2[2]``, ``A >> 2 != A2 >> 2``), E1 reads the lower word only and registers the
*second-read* flag with E2. In E2 the LSU presents the upper word's read from the E2 registers on
the same core port (E1 issues nothing: ``e2_hold_o`` is set from the flag) in the first cycle in
which the arbiters' ``core_gnt_o`` of every DTCM that needs a second read is set (both X and Y
second reads of a dual load go together), and E2 advances in the cycle its data returns. Cost:
one cycle when granted at once. The lower word's merged data (with the forwarding below) is
captured in the first E2 cycle; the upper word is merged in its own data cycle. The flag and the
hold are registered state; the bank addresses of the second read come from E2 registers, joined
to the E1 request by a multiplexer whose select (the second read is presented) is a flop.

Read data: the response of bank ``A[2]`` is the lower word, that of bank ``A2[2]`` the upper word;
the 32-bit result is ``{upper word halfword A2[1], lower word halfword A[1]}`` after forwarding;
sub-word loads align and extend the lower word as before.

Data-side ITCM loads
--------------------

An ITCM load does not read in E1. When it enters E2 its request is presented to
``u_itcm_arb.core_req_i`` from E2 registers (registered state, so the fetch grant, which the
arbiter refuses while a data-side request is presented, stays a function of registered state:
the reservation is made one cycle ahead, at the end of E1). ``e2_hold_o`` is set until the cycle
after the grant; the line returns on ``itcm_core_rsp_i`` and the word is selected by address
bit 2. Cost: one E2 hold cycle when granted at once (forced slots and a full-buffer ITCM drain
delay the grant).

AXI loads
---------

A load (not the dual load, which is DTCM only) whose address is in AXI space reads no TCM. It
goes to E2 without a fault and holds E2 (``e2_hold_o``) until its BIU response:

* First E2 cycle: the overlap decision. The load waits while an older AXI store writes one of its
  bytes: the committing store in W (compare of the W register), a buffer entry (the buffer's
  lookup, which matches AXI entries by their full address) or a write the BIU has in flight
  (``biu_ld_overlap_i``). When none does, the request register ``ax_req`` is set at the end of the
  cycle. An older store can only move on (from W into the buffer, from the buffer to the BIU, out
  of the BIU with its B response) and no store enters while E2 is held, so the registered "no
  overlap" stays true; an overlapping load waits until the store's B response has been taken,
  since AXI orders nothing between reads and writes.
* From the second cycle: ``biu_ld_req_o.valid`` (from ``ax_req``, with the E2 address and size),
  held until ``biu_ld_gnt_i``. By then every older instruction has left W (E2 was held, so W holds
  a bubble), so no flush can discard the load: the read is never speculative, which matters for
  devices whose reads have side effects. A flush in the first cycle clears the decision.
* Response (``biu_ld_rsp_i.valid``): the word is selected by address bit 2 from the beat, aligned
  and extended as any load, and E2 advances in that cycle; if W is held, the result and the error
  bit are captured like a TCM load's. ``err`` makes it a load access fault (``cause`` load access
  fault, ``tval`` the address).

With a slave that answers ``L`` cycles after the AR handshake, an AXI load stays ``L + 4`` cycles
in E2 when it does not wait for a store or a read credit.

AXI stores enter the buffer at commit like TCM stores (a faulting or predicated-off store does
not) and leave it when the BIU grants the head entry (the write is posted); their bus errors are
imprecise and are reported by the BIU, not by the LSU.

Store buffer
------------

``Cfg.sb_entries`` (4) entries, a FIFO of committed stores. Each entry holds the TCM, the word
offset, four byte enables and the 32-bit data in its byte lanes; an AXI-space entry is marked
and keeps the low 17 address bits in the offset field and bits 31 to 17 beside it. Stores
enter at W: a store instruction leaves W with ``commit_i`` and enters the buffer in that cycle's
clock edge; every
entry is therefore committed, and a flush or an interrupt entry (which never waits for the
buffer) discards nothing in it. Stores still in E2 or W are speculative and die on
``kill_e2_i`` or a trap at W like every other instruction.

Drain: the head entry is presented on the drain port of its TCM (ITCM stores are placed in their
half of the 64-bit line with eight byte enables), or for AXI space on ``biu_st_req_o``, and
leaves the buffer when granted. The buffer drains in order: an AXI store waiting for a write
credit holds the TCM stores behind it. The drain
uses bank cycles the core leaves free; when the buffer is full ``sb_full_o`` makes it first at its
bank (the LSU holds its E1 loads in that cycle). Sub-word stores are read-modify-writes in the
bank controller. The drain never delays a core access (the core port has priority and the
read-modify-write yields to core reads), and the occupancy of the buffer is a function of the
instruction stream and its bank use, so the stalls above are reproducible cycle for cycle; the
AXI slave's forced slots, and for programs that store to AXI space the master port's write
latency, are the only outside influences.

Store-to-load forwarding, in E2 for each loaded word: the lower and the upper word of the X or
single access, and of the Y half of the dual load (four lookup ports of the buffer, four compares
with the W store), each merged byte by byte with its own RAM word:
sources are the store in W (youngest), then the buffer entries from youngest to oldest. For each
byte lane the youngest source whose TCM, word offset and byte enable match supplies the byte
(TCM loads match only TCM entries; the same lookup with an AXI address finds the AXI entries
that make an AXI load wait);
lanes without a match take the RAM data. This merges partial overlaps byte by byte. The compares
use registered addresses only (E2 load address, W store, buffer entries), so the only late input
of the merge is the RAM data through a 2:1 byte mux. A load's merged word is computed in the
cycle its read data arrives and kept in a register while E2 is held, so drains and commits that
happen later cannot change it.

Why this is complete: a load reads the RAM in E1 (cycle ``t``; for a second read, the cycle of its
grant, and the upper word is merged with the buffer and the W store of the cycle after). A store
older than the load is, at ``t+1``, in W or in the buffer, or was written to the RAM before ``t``
(the core port owns the bank at ``t``, so no drain to that bank happens at ``t``). Entries drained
at ``t+1`` are still in the buffer in that cycle. Partial writes are visible through the bank
bypass.

Address generation (od_agu)
---------------------------

State: ``a``, ``m``, ``b``, ``l`` for eight address registers, the per-register end value
``e = b + l`` (recomputed whenever ``b`` or ``l`` is written) and the bit-reverse enables of
``odarmode``. All are reset to zero. These are the committed values, written at W
(pointer updates and ARWR with ``commit_i``, CSR writes from ``csr_wr_i``).

Pointer forwarding: E2 and W each hold up to two address-register writes (the dual load updates
``ar_x`` and ``ar_y``; ARWR writes one of a, m, b, l; pointer-updating accesses and ARADDI write
``a``), each with its index, field, value, and the new end value when ``b`` or ``l`` is
written. The E1 operand of each field is the youngest of E2, W and the committed value. It is
formed in two steps, as a register file is read in D and forwarded in E1:

* D reads the committed fields of the decoded registers (``ar`` and ``ar_y`` of the slot-0
  record, ``d_i``) with the write-through of the W records: an instruction that D issues sees
  the W write of the same cycle, because W advances whenever D issues and a W instruction that
  leaves without committing flushes D. D also compares the two indices with the records that
  are in W and E2 in the next cycle (the E2 records now, the writes of the E1 instruction now)
  and registers the four match bits per register with the view.
* E1 applies to the registered view only the W and then the E2 records whose match bits are
  set, so the index decode and compares of the eight registers are off the E1 path.

While E1 is held the register keeps the forwarded view and clears the match bits: every write
older than the held instruction is then in the view, the records only move towards W, and a
younger write cannot appear before it leaves E1. A write is forwarded only when its instruction
is valid, not predicated off (registered from ``e1_pred_off_i``) and not faulting, so
predicated-off, faulting and killed updates never reach a younger instruction. Back-to-back
accesses through one pointer issue every cycle. CSR writes need no forwarding (CSR instructions
are serializing: nothing issues while one is in E1, E2 or W).

The AGU's own D/E1 register (loaded when E1 advances) also holds the addressing fields of the
slot-0 record (operation, form, mode, indices, field, byte offset) and GPR operand A (the base
of the RV forms and ARWR, the index of IDXR) with its one-hot forwarding select; operand A is
forwarded in E1 by the AND-OR of ``od_core_ex`` over copies of its E2 result and W forwarding
registers, which ``od_agu`` loads from ``fwd_i`` with the same enables (the E1 results when E1
advances, the final E2 results and ``rd_y`` when E2 advances). Every E1 path of the unit
therefore starts at one of its own flops. ``req_i`` (the E1 request of ``od_core_ex``) gives
the valid bit of the E2 record; its other fields are compared with the copy by assertions, and
the E1 view with the committed registers overlaid by every W and E2 record of the cycle.

Pointer update ``upd(a, s)`` (``od_agu_upd``, two instances: X/single and Y):

* ``n = a + s``, with its carry ``c``;
* ``n - l``, ``n + l`` (3:2 carry-save then one adder each);
* ``n >= e``: ``y = a + s + ~e + 1`` (34 bits); ``n >= e`` is ``c ? y[33] : y[32]``;
* ``n >= b``: the same with ``b``;
* result: bit-reverse enabled: ``rev(rev(a) + rev(s))``; else ``s >= 0`` and ``n >= e``:
  ``n - l``; ``s < 0`` and ``n < b``: ``n + l``; else ``n``. For ``l = 0`` (linear) both
  corrections add or subtract zero, so the result is ``n`` without a separate test of ``l``.

All five sums and the reverse-carry sum are computed in parallel from the forwarded operands; the
result is a 4:1 AND-OR mux selected by the bit-reverse enable, the sign of ``s`` and the two
compare bits. This is the exact single-correction rule of the instruction-set page for any base
alignment and any length (sums modulo 2^32, unsigned compares).

Access address: RV forms ``base + offset``; POSTM/POSTI and the dual load ``a``; PREM/PREI
``upd(a, s)``; IDXR ``a + x[idx]``; IDXI ``a + off``. The linear sum ``n`` of the X instance
serves the RV and indexed forms (its ``a`` operand is then ``base`` or ``a``), so the address is
one 4:1 mux of ``a``, ``n`` and the update result.

Upper-halfword address ``A2`` (``addr_x2_o``, ``addr_y2_o``): two more ``od_agu_upd`` instances
with ``Bias`` = 2 compute ``upd(a, t + 2)`` from the same forwarded operands in parallel with the
first ones: ``t`` is the X step for PREM/PREI, the RV and indexed forms, and 0 for POSTM, POSTI
and the dual load (Y: always 0). Their sums take the constant 2 through one more half-adder row
before the carry-propagate adder (``a + t + 2``, ``a + t + 2 - l``, ``a + t + 2 + l``, and the
compares with ``e`` and ``b``), and the sign of the step ``t + 2`` is ``t[31]`` unless ``t`` is -1
or -2. For the RV and indexed forms and for bit-reversed registers the length operand is forced
to 0 (linear: ``A + 2``); for PREM/PREI with bit-reverse enabled ``A2`` is the reverse-carry sum
plus 2, the only incrementer after an adder (the bit-reversed path is shorter than the modulo
one by the carry-save level). ``A2``'s region is decoded per candidate and selected with it, as
for ``A``.

Critical path (pre-modify with modulo into the DTCM address; ``A2`` adds the half-adder row of
its bias, about 0.05 ns, and the per-bank 2:1 address multiplexer), at about 1.1 ns per 32-bit
add:
forwarding of the registered view by its match bits (0.2 ns), carry-save stage (0.1 ns), 34-bit add
(1.15 ns), correction select and address mux (0.2 ns), region decode done in parallel on each
candidate and selected with the same mux (0.05 ns after the select), bank-select mux in the
arbiter (0.15 ns), RAM address setup: about 1.9 ns of 2.5 ns. ``e = b + l`` is never on this
path: it is precomputed when ``b`` or ``l`` is written (an add in E1 for ARWR, into the E2
register, or in the W cycle of a CSR write, into the register file).

Upper-halfword address, measured with ``make synth-unit UNIT=od_agu CFG=npu`` (ASAP7 slow
corner, 2.5 ns, ports timed as registered, after synthesis): before the two ``Bias`` = 2 units
+1164 ps worst slack, 21,904 cells; with them +973 ps, 24,992 cells, the worst path now from the
E2 forwarding record through the access address ``addr_x_o`` (the extra load on the forwarded
operands), not through ``addr_x2_o``. ``make synth-unit UNIT=od_lsu CFG=npu`` before this change:
+1000 ps, 27,867 cells; after it +699 ps, 33,884 cells, the worst path from the E2 forwarding
record through the access and upper-halfword addresses, their regions and the 32-bit load's
misaligned check into the AGU's E2 cancel register (a fault term, not the DTCM address).

Sub-unit ports
--------------

``od_agu`` (parameters ``Cfg``, ``lsu_req_t``, ``agu_d_t``, ``agu_fwd_t``, ``csr_rd_req_t``,
``csr_rd_rsp_t``, ``csr_wr_t``): ``clk_i``, ``rst_ni``; the stage controls ``e1_adv_i``,
``e2_adv_i``, ``w_adv_i``, ``kill_e1_i``, ``kill_e2_i``, ``commit_i``; ``d_i``
(``od_dec_pkg::od_agu_d_t``: the slot-0 D record's addressing fields, offset and operand A with
its select), ``fwd_i`` (``od_dec_pkg::od_agu_fwd_t``: the E1 results of both slots entering E2,
the final E2 results of both slots and ``rd_y`` entering W); ``req_i``, ``e1_pred_off_i``,
``e1_fault_i`` (the E1 access faults: its writes are dropped); outputs ``addr_x_o``/``region_x_o`` (X half or single access),
``addr_y_o``/``region_y_o`` (Y half), ``rd_value_o`` (ARRD), ``e2_ar_we_o``, ``e2_ar_idx_o``,
``e2_ar_wdata_o`` (pointer updates of the E2 instruction for the retire record),
``e2_arwr_we_o``, ``e2_arwr_sel_o`` (an ARWR of ``m``, ``b`` or ``l`` in E2 and its field; its
register and value are ``e2_ar_idx_o[0]``/``e2_ar_wdata_o[0]``; also for the retire record and
carried by ``od_lsu_rsp_t`` as ``arwr_we``/``arwr_sel``); the CSR bus
``csr_rd_req_i``, ``csr_rd_rsp_o``, ``csr_wr_i``.

Timing: the register-port request comes from flops (the E2 address register and the store
register, with the valid from E2 state, the W and store-register valid bits and ``kill_e2_i``);
the offset decode ``irq_reg_mapped`` reads the E2 address register only, and the load data of
the port enters the existing E2 region multiplexer. Measured with
``make -f syn/syn.mk synth-unit UNIT=od_lsu`` (npu-control, ASAP7 slow corner, 2.5 ns, ports
timed as registered, after synthesis): worst slack +956 ps, 27,466 cells, on the AGU's pointer
forwarding (``u_agu.commit_wr``) through the address into the E2 register; the E1 address into
the Y and X DTCM core requests +971 and +989 ps; the E2 load data (store-buffer lookup and merge)
into ``rsp_o`` +1153 ps and into the hold register +1224 ps. No path of the core-local logic
(``u_periph``, the offset decode) is among the 20 worst. The same target on the LSU without the
core-local logic gave +1017 ps (27,258 cells; E1 address into the DTCM requests +1042 and +1061
ps, E2 data into ``rsp_o`` +1197 ps). The core-local logic adds no gate to these paths (the
decode and the port logic read E2 and W flops; the port data enters the existing region
multiplexer; a core-local load is kept out of the store-buffer lookup by its lookup key, not by
a gate on the lookup output), and four builds during this change, with the same E1 logic, gave
+930 to +1024 ps, so the 40 to 60 ps difference is within the variation between synthesis runs;
the figures do not resolve it more finely.

``od_agu_upd`` (parameters ``Cfg``, ``Bias`` = 0 or 2; combinational): ``a_i``, ``s_i``, ``b_i``,
``l_i``, ``e_i``, ``brev_i``; outputs ``cand_o[4]`` (``n = a + s + Bias``, ``n - l``, ``n + l``,
reverse-carry sum of ``a`` and ``s``) and the one-hot ``sel_o``. With ``Bias`` = 2 the step sign
is that of ``s + 2`` and the reverse-carry candidate is not used (``brev_i`` must be 0).

``od_agu`` adds the outputs ``addr_x2_o``/``region_x2_o`` and ``addr_y2_o``/``region_y2_o`` (the
upper-halfword addresses and their regions).

``od_lsu_dtcm`` (parameters ``Cfg``, ``dtcm_core_req_t``, ``dtcm_core_rsp_t``; instance
``u_dtcm``): E1 inputs ``x_rd_i``, ``y_rd_i`` (read the X / Y DTCM this cycle), ``x_lo_i``,
``x_hi_i``, ``y_lo_i``, ``y_hi_i`` (lower and upper addresses of each DTCM's access), ``x_ld32_i``,
``y_ld32_i``; outputs ``x_sec_o``, ``y_sec_o`` (a second read is needed, registered by ``od_lsu``
with E2); E2 inputs ``e2_sec_x_i``, ``e2_sec_y_i`` (the flags of the E2 load, not predicated off,
no E1 fault), ``e2_chg_i``, ``e2_x_hi_i``, ``e2_y_hi_i``, ``e2_x_lo_i``, ``e2_y_lo_i``; outputs
``sec_wait_o`` (E2 hold term), ``sec_data_o`` (the second read's data is on the port), the raw
words ``x_lo_o``, ``x_hi_o``, ``y_lo_o``, ``y_hi_o`` of this cycle; the ports
``{x,y}dtcm_core_req_o``, ``{x,y}dtcm_core_gnt_i``, ``{x,y}dtcm_core_rsp_i``.

``od_lsu_ext`` (parameters ``Cfg``, ``itcm_req_t``, ``itcm_rsp_t``, ``biu_ld_req_t``,
``biu_ld_rsp_t``; instance ``u_ext``): the data-side ITCM load and the AXI load of the sections
above: E2 inputs (the E2 access kinds, address, size, the overlap terms, the PMP denial of the
lower address and its registered copy, ``e2_done_i``, ``e2_chg_i``, ``kill_e2_i``), outputs
``itcm_wait_o``, ``ax_wait_o``, the data-cycle flags, the selected raw word and ``ax_err_o``; the
ITCM core port and the BIU load port.

``od_lsu_data`` (parameter ``Cfg``; instance ``u_data``): ``clk_i``, ``rst_ni`` (its registers hold
datapath values and have no reset; the reset only disables its assertions); the E2 record (region,
dual, 32-bit load, size, extension, the four addresses, first cycle, the second-read flags, capture
and done strobes), the read words of this cycle (X and Y DTCM lower and upper words, the ITCM, AXI
and register-port words), the W store (``w_st_i``, ``w_ext_i``, ``w_entry_i``); the four
store-buffer lookup keys out and their results in; ``rdata_x_o`` and ``rdata_y_o`` (held results
while E2 is held). ``od_lsu`` keeps the stage registers, the stalls, the W register and the
instances.

``od_lsu_fault`` (parameter ``Cfg``; combinational; instance ``u_fault``): the E1 checks (the
misaligned rule, the dual load's regions) from the AGU addresses and regions, giving ``fault``,
``fault_y``, ``cause``, ``tval`` for the E2 register; and the E2 priority of the registered E1
fault, the four PMP denials, the AXI bus error and the unmapped core-local offset, giving
``rsp_o``'s ``fault``, ``cause`` and ``tval``.

``od_lsu_periph`` (parameter ``reg_req_t``; instance ``u_periph``): ``clk_i``, ``rst_ni``; the
E2 load ``e2_pl_i`` (a core-local load in E2, not predicated off, no E1 fault), ``e2_done_i``,
``e2_chg_i`` (E2 takes another instruction or empties), ``kill_e2_i``, ``e2_addr_i``, outputs
``pl_wait_o`` (the E2 hold term, registered state) and ``pl_rsp_o`` (the response is on the
port); the W store ``w_pst_i`` (a core-local store in W), ``commit_i``, ``w_addr_i``, ``w_be_i``,
``w_wdata_i``, output ``busy_o`` (the store register is full, for FENCE); ``req_o`` to
``periph_req_o``. The response data goes straight into the E2 region multiplexer of ``od_lsu``.

``od_store_buffer`` (parameters ``Cfg``, ``itcm_req_t``, ``dtcm_req_t``, ``biu_st_req_t``):
``push_i`` with ``push_entry_i`` (``od_tcm_pkg::od_sb_entry_t``), ``push_ext_i`` (AXI space) and
``push_addr_hi_i`` (address bits 31 to 17), registered ``count_o``, ``full_o``, ``empty_o``; two
lookup ports ``lkup_tcm_i``/``lkup_addr_i``/``lkup_ext_i``/``lkup_addr_hi_i`` returning
``lkup_be_o``/``lkup_data_o``; the three drain ports ``{itcm,xdtcm,ydtcm}_drain_req_o`` and the
AXI drain port ``axi_drain_req_o`` with their grants.

Verification
------------

``dv/unit/agu`` is a self-checking test of ``od_agu`` against a sequential model written from the
instruction-set page (``dv/unit/agu/run.sh``: both shipped configurations, three seeds, 20 000
instructions each). The model computes the reverse-carry add bit-serially and the modulo rule with
64-bit compares, independently of the carry-save formulation above. The stream covers every mode,
the dual load, ARWR/ARRD/ARADDI, modulo buffers at any alignment and length (including buffers
that wrap at 2^32 and steps larger than the buffer), a directed FFT-order walk, predicated-off and
faulting accesses, traps at W with replay, E2 stalls, and serialized CSR reads and writes. The
bench presents each instruction to ``d_i`` in the cycle before E1 and delivers its GPR operand
through a randomly chosen forwarding source (the D value, an E1 result of either slot, a final
E2 result of either slot or ``rd_y``), the other sources carrying unrelated values.
The load-store unit as a whole is verified at the top level (AXI loads and stores once the test
bench's AXI slave agent answers the master port and the reference model's AXI data option is on);
the TCM arbitration and the BIU have their own testbenches, written from the TCM and BIU pages.
