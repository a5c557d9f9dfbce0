Interrupt controller
====================

This page is the specification and microarchitecture of ``rtl/irq``: the core-local interrupt
controller ``od_irq_ctrl`` with its per-source state (``od_irq_src``), its pipelined arbitration
(``od_irq_arb_tree``), its register block (``od_irq_regs``) and the machine timer with the
software interrupt (``od_mtimer``), and it is the register page of the core-local region.
``rtl/irq/irq.f`` lists the files; the unit's types and the register map constants are in
``rtl/irq/od_irq_pkg.sv``. The trap unit, which owns the current level and the threshold CSRs
and performs the entry and return sequences, is described on the trap page.

Summary
-------

* ``Cfg.irq_sources`` external sources (64 in npu-control, 16 in sensor-hub), asynchronous, each
  through one ``od_sync`` bit, then level or edge detection; five internal sources after them:
  imprecise bus error, machine timer, software interrupt, ECC corrected, ECC uncorrectable.
* Per source: enable, level or edge, 4-bit base priority, priority morphing (enable, direction,
  step interval in cycles, limit), pending, in service.
* Every cycle the controller presents one candidate (ID, effective priority) and the request
  ``irq_req_o``: the candidate is above the current level, above the threshold, and its class is
  enabled in ``mie``. The candidate follows a change of the sources two cycles later.
* Claim (entry) and complete (return) from the trap unit.
* A register port with one-cycle read latency for the core-local loads and stores of the LSU;
  the register map includes the starvation limit of the TCM arbiters (``TCMSTARVE``), which the
  controller passes to the arbiters.

Sources and IDs
---------------

Let ``N = Cfg.irq_sources``. IDs ``0 .. N-1`` are the external inputs ``irq_i[ID]``. The
internal sources follow: ``N`` is the imprecise bus error (``BERR``), ``N+1`` the machine timer
(``MTI``), ``N+2`` the software interrupt (``MSI``), ``N+3`` ECC corrected (``ECCCE``), ``N+4``
ECC uncorrectable (``ECCUE``). ``NSRC = N + 5`` sources in all: 69 in npu-control, 21 in
sensor-hub. IDs travel as ``irq_id_t`` (7 bits) on every port.

Each source belongs to a class used for the ``mie`` gating and ``mip``: external (IDs ``0`` to
``N``, the bus error included, and ``N+3``, ``N+4``, the ECC sources), timer (``N+1``), software
(``N+2``). ``mip.MEIP`` is the OR of the pending and enabled sources of the external class;
``mip.MTIP`` and ``mip.MSIP`` are the inputs of the timer and software sources (``mtip`` and the
``MSIP`` bit: their pending bits in level mode, the reset mode), whatever their ``CTRL.en``.

The *input* of a source in cycle ``t``, ``s(t)``, is the output of its ``od_sync`` bit for an
external source (two flops from ``irq_i``; reset value 0), the bus-error status bit, the timer's
``mtip``, the ``msip`` bit, or the ECC status bits ``ECCSTAT.CEP`` and ``ECCSTAT.UEP``
(``od_tcm_ecc``, doc/tcm.rst, ECC) for the internal ones. The ECC sources are level sources by
reset, like the bus error: the handler clears the status bit. Every latency on this page counts from the
first cycle in which ``s`` shows a request, which is the cycle in which the synchronized request
reaches the controller. From the pin of an external source there are two more cycles (the
synchronizer; up to one more of sampling uncertainty in silicon).

Per-source state
----------------

Configuration (control word ``CTRL`` and morph interval ``MINT``, registers below): ``en``,
``edge_trig``, ``prio`` (base priority, 0 to 15, higher is more urgent), ``men`` (morphing
enable), ``mdown`` (direction: 0 up, 1 down), ``mlim`` (limit), ``mint`` (16-bit interval,
0 means 65536). Priority 0 is the lowest: a source whose effective priority is 0 can never be
taken, since the current level is at least 0.

Pending, in cycle ``t``:

* level source: ``pending(t) = s(t)``;
* edge source: ``rise(t) = s(t) & !s(t-1)`` (``s(t-1)`` is 0 after reset); the edge latch
  ``epend`` is set by ``rise`` or by a software set (``PEND`` write) and cleared by a claim of the
  source or a software clear (``PCLR`` write); a rise or set in the cycle of a claim or clear
  wins, because it is a new event. ``pending(t) = epend(t) | rise(t)``: an edge is pending in
  the cycle it arrives. ``epend`` is held at 0 while the source is in level mode.

In service: ``ins`` is set at the end of a cycle with a claim of the source and cleared at the
end of a cycle with a complete of the source (a claim and a complete of one source in one cycle
leave it set).

Requesting: ``req(t) = pending(t) & en(t) & cls(t) & !ins(t)``, where ``cls`` is the ``mie`` bit
of the source's class (``meie_i``, ``mtie_i`` or ``msie_i``). A source in service does not
request, so it can neither preempt nor re-enter its own handler; it requests again from the
cycle after its complete.

Priority morphing. The source is *waiting* in every cycle in which it requests. A *restart*
happens at the end of a cycle in which the source does not wait, or ``men`` is 0, or the source
is claimed, or its ``CTRL`` or ``MINT`` word is written. After a restart the effective priority
``eff`` is the base priority. While the source keeps waiting without a restart, in the ``k``-th
cycle of waiting (``k = 0`` in the first, after a restart)::

   up   (mdown = 0):  eff = min(prio + floor(k / I), max(prio, mlim))
   down (mdown = 1):  eff = max(prio - floor(k / I), min(prio, mlim))

with ``I = mint`` (65536 when ``mint`` is 0). So the first step is visible ``I`` cycles after
the request started waiting, one level per ``I`` cycles, toward the limit and never past it; a
limit on the wrong side of the base priority means no movement. The effective priority returns
to the base priority in the cycle after the source is served (claimed) or stops requesting
(input gone, disabled, class masked, in service). Writing the control word or the interval
restarts the count.

Implementation: ``cnt`` (16 bits) and ``eff`` (4 bits) per source. On a restart both are
reloaded (``cnt = 0``, ``eff =`` the base priority, the written one in a cycle with a ``CTRL``
write); otherwise, while ``eff`` can still move (``eff < mlim`` up, ``eff > mlim`` down),
``cnt + 1 = mint`` (16-bit compare, so ``mint = 0`` matches at the wrap) steps ``eff`` by one
and clears ``cnt``, else ``cnt`` increments; at the limit ``cnt`` stays 0. One incrementer and
one equality compare per source and cycle; no division.

Arbitration and the candidate
-----------------------------

Sources are arbitrated in groups of eight consecutive IDs (group ``g`` holds IDs ``8g`` to
``8g+7``; 9 groups in npu-control, 3 in sensor-hub). The *group winner* of a cycle,
``G_g(t)``, is the requesting source of group ``g`` with the highest effective priority, the
lowest ID among equals; a group without a requesting source has none. The *winner* ``W(t)`` is
the same over all sources.

The candidate presented in cycle ``t`` (``cand_valid_o``, ``cand_id_o``, ``cand_prio_o``) is
chosen in two steps:

1. the group winners of cycle ``t-2``, ``G_g(t-2)``;
2. of those, the ones that still request in cycle ``t-1`` and are not *dropped* in cycle
   ``t-1`` compete with their effective priority of cycle ``t-1``; the candidate is the highest,
   the lowest ID among equals, and ``cand_prio_o`` is that priority. ``cand_valid_o`` is 0 when
   none is left. While ``cand_valid_o`` is 0, ``cand_id_o`` and ``cand_prio_o`` hold their last
   values (0 after reset) and mean nothing.

A source is dropped in a cycle in which it is claimed, its ``CTRL`` or ``MINT`` word is written,
or the ``PCLR`` word that holds its pending bit is written; for the internal sources also a write
of ``BERRST`` (bus error), of ``ECCSTAT`` (both ECC sources), of either half of ``MTIME`` or
``MTIMECMP`` (timer), or of ``MSIP``
(software). These are the events that can lower a source's request or priority at the end of the
cycle; dropping it for that one cycle means a claim or a write is never followed by a request
that the new state would not make.

Request: ``irq_req_o = cand_valid_o & (cand_prio_o > level_i) & (cand_prio_o > thresh_i) &``
the current ``mie`` bit of the candidate's class. ``level_i``, ``thresh_i`` and the ``mie`` bits
are registers of the trap unit, so a CSR write acts on ``irq_req_o`` in the cycle after the write
commits, like every other CSR.

Consequences, which the unit testbench checks:

* A source that starts requesting in cycle ``s`` is not the candidate in ``s`` or ``s+1``; when
  it is the winner in cycles ``s`` and ``s+1`` (and is not dropped in ``s+1``) it is the
  candidate in ``s+2``. So two cycles from the synchronized request to ``irq_req_o``, four from
  the pin. For the timer, ``mtip`` rises in the cycle after ``MTIME`` reaches ``MTIMECMP``; for
  the software interrupt, ``msip`` in the cycle after the write.
* The candidate of cycle ``t`` requested in cycle ``t-1``, was neither claimed nor lowered by a
  write in cycle ``t-1``, is not in service in cycle ``t``, and its priority is at most one
  cycle old (morphing moves it by at most one level per cycle).
* The candidate is the winner of cycle ``t-1`` whenever that source was also its group's winner
  in ``t-2`` and is not dropped in ``t-1``. When the old winner drops out, the next cycle's
  candidate is the best of the other group winners of two cycles earlier; a source that was
  hidden behind the dropped one in its own group is presented two cycles after it becomes its
  group's winner.

Pipeline
--------

Two register stages, each ending in flops:

=======  =============================================================================  ======
stage    logic                                                                          regs
=======  =============================================================================  ======
A        per source: ``req`` and ``eff`` from the source flops (a few gates: edge,      RA
         enables); per group of 8 the maximum priority and the lowest requesting index
         at that priority: the group winner's index
B        per group: the ``req``, drop and ``eff`` of the source ``8g + RA.index``       RB
         (8:1 multiplexers on the registered index); over the groups: maximum of
         the revalidated priorities, lowest group index at that priority
         (``od_arb_fixed``), ``ID = 8 * group + index``
output   ``RB`` compared with ``level_i``, ``thresh_i`` and the class ``mie`` bit       \-
=======  =============================================================================  ======

Maximum of a set (stages A and B): each entry's priority is decoded to a 16-bit thermometer
(bit ``p`` set when the entry requests and its priority is at least ``p``), the thermometers are
ORed, the top bit of the OR is the maximum; the entries equal to the maximum form a request
vector whose lowest set bit is found by ``od_arb_fixed`` (log-depth prefix). This is a constant
depth OR and compare, not a chain of compare-select nodes. RA holds per group a valid bit (reset)
and the 3-bit index (loaded when valid); RB holds the candidate: valid, ID and priority (all
reset, so the trap unit sees known values after reset).

Trap unit interface and handshakes
----------------------------------

=====================  ====  ================  ==================================================
port                   dir   type              meaning
=====================  ====  ================  ==================================================
``level_i``            in    ``irq_prio_t``    current level (``odlevel``), register
``thresh_i``           in    ``irq_prio_t``    threshold (``odthresh``), register
``msie_i``             in    ``logic``         ``mie.MSIE``: software class enable
``mtie_i``             in    ``logic``         ``mie.MTIE``: timer class enable
``meie_i``             in    ``logic``         ``mie.MEIE``: external class enable
``cand_valid_o``       out   ``logic``         a candidate is presented (registered)
``cand_id_o``          out   ``irq_id_t``      its ID (registered)
``cand_prio_o``        out   ``irq_prio_t``    its effective priority (registered)
``irq_req_o``          out   ``logic``         the candidate is taken if interrupts are enabled
``claim_i``            in    ``logic``         claim of ``claim_id_i`` this cycle (register)
``claim_id_i``         in    ``irq_id_t``      the ID whose handler is entered
``complete_i``         in    ``logic``         complete of ``complete_id_i`` (register)
``complete_id_i``      in    ``irq_id_t``      the ID whose handler returns
``msip_o``             out   ``logic``         ``mip.MSIP`` (registered)
``mtip_o``             out   ``logic``         ``mip.MTIP`` (registered)
``meip_o``             out   ``logic``         ``mip.MEIP`` (registered)
=====================  ====  ================  ==================================================

``irq_req_o`` is a few gate levels from flops (two 4-bit compares, the class select of the
registered ID, an AND): the trap unit can use it in the cycle it is presented to kill D and E1
(the take). ``claim_i`` and ``complete_i`` must come from registers of
the trap unit: they feed the drop of stage B and the state of every source.

Claim: at the end of the claim cycle the source becomes in service, its edge latch clears (unless
a new edge arrives in that cycle), and its morphing restarts (``eff`` returns to the base
priority). The claimed ID must be below ``NSRC`` and not in service (asserted). A claim of a
source that no longer requests is legal: a level source can drop its input during the entry.

Complete: at the end of the complete cycle the source leaves service; a pending source requests
again from the next cycle and reaches the candidate two cycles later. The ID must be in
service (asserted). The controller keeps no level: the trap unit restores ``odlevel`` from its
shadow stack in the same cycle.

``mip`` outputs: ``msip_o`` and ``mtip_o`` are the internal source inputs; ``meip_o`` is
registered: 1 in cycle ``t+1`` when in cycle ``t`` an external-class source is pending with
``en`` set (not gated by ``mie``, the level or the threshold, like ``mip``). With these,
``od_csr``'s ``irq_wake_o = (mip & mie) != 0`` wakes a WFI for any enabled pending source.

Entry, late arrival and tail-chaining (trap-unit protocol)
----------------------------------------------------------

The controller presents its best candidate every cycle and changes source state only on claim
and complete, so the trap unit drives the sequences:

1. Take, cycle ``c``: ``irq_req_o``, ``mstatus.MIE``, no exception, MRET or refetch at W, no
   entry in progress before its push (after the push, and after a tail chain, takes and late
   arrivals follow the rules of the trap page, doc/trap.rst, The trap sequencer). D and E1 are
   killed (a divide in E1 is cancelled and replayed later); E2 and W complete normally. The trap
   unit latches ``cand_id_o`` and ``cand_prio_o`` and registers a vector redirect to
   ``vtab + 4 * ID`` (``vtab`` a vector-table base CSR, aligned to 512 bytes so the address is
   ``{vtab[31:9], ID, 2'b00}``). The shadow-stack push follows when E2 and W have committed.
2. Late arrival, while the entry or chain is *provisional*: an entry from the cycle after its
   take until the handler's first instruction is in E2, a chain from its MRET until fetch has
   read the chained vector word (``vec_done``). When ``irq_req_o`` shows a different ID with
   ``cand_prio_o`` above the latched priority, the trap unit re-latches and issues a new vector
   redirect; after the push or the chain it also gives the shadow-stack entry, ``odlevel`` and
   ``mcause`` the new source. The source entered first stays pending and unclaimed.
3. Claim: in the cycle after the sequence stops being provisional, the trap unit asserts
   ``claim_i`` with the latched ID from a register. The push (the first cycle in which the
   instructions older than the interrupt point have left W and the vector word has been read)
   writes ``odlevel`` with the latched priority and ``mcause`` at its end, without a claim: from
   the next cycle the unclaimed entered source does not request (its priority is not above
   ``odlevel``) unless it morphs up, and it is not re-latched then (same ID). From the push on,
   ``irq_req_o`` means a late arrival or a preemption (nesting).
4. Return: the return pops the shadow stack, restores ``odlevel`` and asserts ``complete_i``
   with the ID of the entry (from the popped entry) from a register.
5. Tail-chaining: at the return, when ``cand_valid_o`` and ``cand_prio_o`` is above the level
   being returned to and the threshold (and its class is enabled), the trap unit completes the
   returning ID in the next cycle and enters the candidate directly (vector redirect, no pop and
   push). The compare is the trap unit's, with the popped level. The chained source is the newest
   best candidate until the chained vector word is read (late arrival into the chain, item 2);
   the final one is claimed in the cycle after that read.

Entry latency budget
--------------------

From the synchronized request (cycle 0, the first cycle of ``s``) of a source that is the winner
and above level and threshold, to its first handler instruction in D, with the fetch redirect
timing of the fetch page (a redirect valid in cycle ``r`` fetches in F1 in ``r``, F2 in
``r+1``, D in ``r+2``):

======  ===================================================================================
cycle   event
======  ===================================================================================
0       the request enters stage A (level input, or edge pending in its arrival cycle)
1       stage B: revalidation of the group winners, choice of the candidate
2       ``irq_req_o``; take: D and E1 killed, vector redirect registered, ID latched
3       redirect valid: F1 reads the ITCM line holding the vector
4       F2: the vector word is selected and registered as the handler address
5       F1 reads the handler's first line (registered redirect from the vector word)
6       F2: the line enters the fetch queue
7       the first handler instruction is in D
8..12   margin of five cycles, four of them for the cases the worst case names (below)
======  ===================================================================================

The controller's part is cycles 0 to 2; the pipeline's part (kill, vector fetch, handler fetch)
is cycles 2 to 7. The worst case of the requirement:

* a divide in flight in E1 is killed in cycle 2 and replayed after the return: no cycle;
* a MAC in E2 in cycle 2 moves to W and commits; the push waits for it, not the fetch: no cycle;
* a loop end: the recorded return PC is the loop start when the back edge was taken; fetch-side
  loop state is rebuilt on the redirect: no cycle;
* store-buffer drain: entry never waits for the buffer, but a full buffer drains first at its
  bank, so an ITCM store can take the ITCM bank in the vector read (cycle 3) and, after stores
  of E2 and W commit, again in the handler read (cycle 5): up to two cycles;
* a data-side ITCM load in E2 in cycle 2 holds the ITCM bank for its read: one cycle;
* the handler's first instruction is 32-bit and starts in the last halfword of a line: one
  cycle (handlers aligned to 8 bytes avoid it).

That is at most 11 cycles, one below the bound. A request whose cycle 2 falls during another
entry, a return, a tail chain or the first cycles of a handler is served in its cycle 2 as well
(late arrival, or a take in the other handler's first cycles), or in cycle 3 or 4 behind an MRET
in E2; the trap page lists those cases cycle by cycle (doc/trap.rst, Entry and return latency)
and their worst case, 12 cycles. Forced slots of the AXI slave or the debug
requester at the ITCM can take further ITCM cycles: one for full writes and reads, up to four in
a row for contending partial writes (TCM page); AXI traffic is an allowed source of variation, and an access to AXI space waiting in E2 is
outside the bound, as the architecture states. The trap and fetch pages must state the same
cycles for their part.

Register port
-------------

One port for all core-local loads and stores. Request ``od_reg_req_t`` (type parameter
``reg_req_t``): ``valid``, ``we``, ``addr`` (byte address; the controller uses the offset bits
within ``Cfg.periph_bytes``, bits [1:0] are ignored), ``be`` (byte enables of a write), ``wdata``.
Response ``od_reg_rsp_t`` (``reg_rsp_t``): ``valid``, ``rdata``, ``err``.

* Every request is accepted (no ready). At most one per cycle.
* The response is valid in the cycle after the request, for reads and writes: ``rdata`` is the
  32-bit register as it was in the request cycle (bytes not selected are still returned; the LSU
  extracts sub-words), ``err`` is 1 for an offset outside the register map (``rdata`` 0).
* A write takes effect at the end of its request cycle (only the bytes with ``be`` set); a read
  in the next cycle returns the new value. Writes to read-only bits are ignored. An unmapped
  write changes nothing.
* Reads have no side effects, so the LSU may read speculatively from E2.

``od_irq_pkg::irq_reg_mapped(Cfg, addr)`` is the same offset decode as a function, so the LSU can
decide a precise access fault from the address before it uses the port (it takes the register
map constants only).

Register map
------------

Offsets from ``Cfg.periph_base`` (``0x0004_0000``); all registers 32 bits; ``ID`` below
``NSRC``, ``w`` below ``NW = ceil(NSRC / 32)`` (3 in npu-control, 1 in sensor-hub). Bits not
listed read 0. Reset values are 0 unless stated. The region must be at least 16 KB (checked).

===============  ==========  ====  ============================================================
offset           name        acc   content
===============  ==========  ====  ============================================================
0x0000 + 4*ID    CTRL[ID]    RW    [0] ``en``; [1] ``edge_trig`` (1 edge, 0 level); [7:4] base
                                   priority; [8] ``men``; [9] ``mdown``; [15:12] ``mlim``;
                                   read-only status: [19:16] effective priority, [20] pending,
                                   [21] in service, [22] requesting. Any write restarts
                                   morphing.
0x0400 + 4*ID    MINT[ID]    RW    [15:0] morph step interval in cycles (0: 65536). Any write
                                   restarts morphing.
0x0800 + 4*w     PEND[w]     RW    read: bit ``i`` is pending of ID ``32w+i``; write: a 1 sets
                                   the edge latch of an edge source (ignored for level sources)
0x0880 + 4*w     PCLR[w]     RW    read: as PEND; write: a 1 clears the edge latch of an edge
                                   source (ignored for level sources)
0x0900 + 4*w     INSERV[w]   RO    bit ``i``: ID ``32w+i`` is in service
0x0C00           INFO        RO    [7:0] ``NSRC``; [15:8] ``N`` (ID of the bus-error source);
                                   [23:16] morph counter bits (16); [27:24] candidate latency (2)
0x0C04           CAND        RO    [0] candidate valid; [1] ``irq_req_o``; [7:4] candidate
                                   priority; [14:8] candidate ID (fields 0 when not valid)
0x1000           BERRST      RW    [0] bus error pending (write 1 clears); [1] overflow: another
                                   error while pending (write 1 clears)
0x1004           BERRADDR    RO    address of the first error since [0] was last clear
0x2000           MSIP        RW    [0] software interrupt pending
0x2008, 0x200C   MTIMECMP    RW    compare value, low and high word; reset all ones
0x2010, 0x2014   MTIME       RW    time, low and high word; +1 every core clock cycle
0x3000           TCMSTARVE   RW    [7:0] starvation limit of the TCM arbiters (all three take
                                   the write; reset 10; 0 disables forcing); reads the ITCM
                                   arbiter's current limit. The limit register is the
                                   arbiters' (``limit_q``): a write with ``be[0]`` drives
                                   ``tcm_limit_wr_o`` for one cycle, a read returns
                                   ``tcm_limit_i``
0x3100           ECCCTRL     RW    [0] ITCM, [1] X DTCM, [2] Y DTCM check enable; reset 0x7.
                                   Encoding is always on.
0x3104           ECCSTAT     RW    [0] ``CEP``: a corrected word was seen (input of ECCCE);
                                   [1] ``UEP``: a core partial store merged into an
                                   uncorrectable word (input of ECCUE); write 1 clears; an
                                   event wins over a clear of the same cycle
0x3108           ECCINIT     RW    write: a 1 in bit ``t`` starts the initialization engine of
                                   TCM ``t`` (0 ITCM, 1 X, 2 Y; ignored while it runs); read:
                                   [2:0] running, [10:8] done (set when that engine finishes,
                                   cleared when it starts)
0x3110 + 4*t     ECCCNT[t]   RW    TCM ``t`` (0..2): [15:0] corrected, [31:16] uncorrectable
                                   code words, each saturating at 0xFFFF; any write clears
                                   both
0x3120           ECCREC      RW    first error: [0] valid (write 1 clears), [1] uncorrectable,
                                   [3:2] TCM, [4] bank, [5] half of the ITCM line, [6] the
                                   read of a partial write (merge), [10:8] requester (0 core
                                   load, 1 fetch, 2 drain, 3 AXI slave, 4 debug), [22:16]
                                   syndrome; fields 0 while [0] is 0
0x3124           ECCRECOFF   RO    [16:0] byte offset in its TCM of the recorded 32-bit word
0x3130           ECCINJ      RW    [0] ``ARM`` (write 1 arms, 0 disarms; reads 1 until used),
                                   [2:1] TCM (3: none), [3] bank, [4] half (ITCM)
0x3134           ECCINJLO    RW    flip mask of the data bits [31:0] of the code word
0x3138           ECCINJHI    RW    [6:0] flip mask of the check bits
0x3200 + 4*k     IC*         --    k = 0 to 4: the instruction cache's ``ICINFO``, ``ICPERRCNT``,
                                   ``ICPREC``, ``ICPRECADDR``, ``ICINJ`` (doc/icache.rst, Register
                                   and CSR map); other offsets of 0x3200 to 0x32FF answer ``err``
===============  ==========  ====  ============================================================

Every other offset of the region answers with ``err`` (0x310C, 0x311C, 0x3128, 0x312C and
0x313C to 0x31FF included). The ECC registers (0x3100 to 0x313B) are those of ``od_tcm_ecc``
(doc/tcm.rst, ECC), instantiated in ``od_dsp_top``: it decodes the same register request and
answers ``ecc_rdata_i`` of ``od_irq_ctrl`` in the request cycle, as ``od_mtimer`` does inside
the controller; ``od_irq_regs`` decodes the ECC offsets itself (they are in
``irq_reg_mapped``), registers the answer and gives ``ecc_stat_wr`` (a write of ``ECCSTAT``,
which drops both ECC sources for that cycle). The instruction cache registers (0x3200 to 0x32FF)
are those of ``od_icache`` (``u_icache`` in ``od_dsp_top``), answered the same way: the cache
decodes its own offsets (``reg_mapped_o``, ``ic_mapped_i`` here, one more register select; an
offset of the block it does not map answers ``err``), ``od_irq_regs`` registers ``ic_rdata_i``,
and the cache takes the writes from the request itself. ``irq_reg_mapped`` lists them (0x3200
to 0x3210), so that the LSU raises no access fault for them.

Machine timer and software interrupt (od_mtimer)
------------------------------------------------

``MTIME`` counts core clock cycles (deterministic; 400 MHz). A write of one half replaces that
half; in that cycle the other half keeps its value when the low half is written and takes the
incremented value when the high half is written, so a carry out of a written low half is lost,
as for the counter CSRs. ``mtip`` is registered: ``mtip(t+1) = MTIME(t) >= MTIMECMP(t)``
(unsigned, 64 bits), forced to 0 in the cycle after a write of either half of ``MTIME`` or
``MTIMECMP``, so software that moves the compare value never sees the old state. ``msip`` is the
``MSIP`` bit. The timer and software sources are level sources by reset; their control words work
as for any source.

Bus-error capture
-----------------

``bus_err_i`` (a one-cycle pulse from the BIU per AXI write error response, ``u_biu.wr_err_o``) with
``bus_err_addr_i`` (``wr_err_addr_o``): the pending bit is set; the address is captured when the
pending bit was clear (or is cleared in the same cycle); a second error while pending sets the
overflow bit. A new error wins over a clear of the same cycle. The pending bit is the bus-error
source's input and the ``bus_err_o`` status output of the top level. This is the only capture of
write errors in the design: the BIU reports each error and keeps no sticky state of its own.

od_irq_ctrl ports
-----------------

Parameters: ``Cfg`` (uses ``irq_sources``, ``periph_bytes``); ``reg_req_t``, ``reg_rsp_t``
(defaults ``od_irq_pkg::od_reg_req_t``, ``od_reg_rsp_t``); ``limit_wr_t`` (default
``od_tcm_pkg::od_tcm_limit_wr_t``).

=====================  ====  ================================  ================================
port                   dir   type                              meaning
=====================  ====  ================================  ================================
``clk_i``, ``rst_ni``  in    ``logic``                         clock, asynchronous reset
``irq_i``              in    ``logic [Cfg.irq_sources-1:0]``   external sources, asynchronous
``bus_err_i``          in    ``logic``                         AXI write error (pulse, BIU)
``bus_err_addr_i``     in    ``word_t``                        its address
``bus_err_o``          out   ``logic``                         bus error pending (status)
``reg_req_i``          in    ``reg_req_t``                     register request (LSU)
``reg_rsp_o``          out   ``reg_rsp_t``                     response, the next cycle
trap unit ports        \-    \-                                see the table above
``tcm_limit_wr_o``     out   ``limit_wr_t``                    TCMSTARVE write (``we``,
                                                               ``limit``) to the limit
                                                               inputs of the TCM arbiters
``tcm_limit_i``        in    ``od_tcm_pkg::starve_cnt_t``      the ITCM arbiter's ``limit_o``
``ecc_rdata_i``        in    ``word_t``                        read data of the addressed ECC
                                                               register (``od_tcm_ecc``)
``ecc_ce_i``           in    ``logic``                         ``ECCSTAT.CEP``: input of N+3
``ecc_ue_i``           in    ``logic``                         ``ECCSTAT.UEP``: input of N+4
=====================  ====  ================================  ================================

Sub-modules: ``u_sync`` (``od_sync``, ``Width = N``), ``g_src[ID].u_src`` (``od_irq_src``),
``u_regs`` (``od_irq_regs``: decode, write strobes, read multiplexer, response register, bus-error
capture, the TCMSTARVE window), ``u_mtimer`` (``od_mtimer``), ``u_tree`` (``od_irq_arb_tree``,
stages A and B).

Timing
------

All outputs to the trap unit are flops except ``irq_req_o`` (two 4-bit compares, the class
select and an AND on flops). The register read path is the offset decode, the ``NSRC``:1
multiplexers of the ``CTRL`` and ``MINT`` words and the final multiplexer into the response
register; writes decode into per-source enables that only load registers. Per source, the morph
incrementer and equality compare (16 bits) end in ``cnt`` and ``eff``. The timer's 64-bit
incrementer and 64-bit compare each end in a register.

Measured with ``make -f syn/syn.mk synth-unit UNIT=od_irq_ctrl`` (ASAP7, slow corner, 2.5 ns,
ports timed as registered, after synthesis and before placement), npu-control, with the
``TCMSTARVE`` window: worst slack +1290 ps, stage B from the register request (the offset decode
of a write into the drop, the per-group revalidation multiplexers and the choice over the groups
into RB); the 64-bit ``MTIME`` incrementer +1309 ps; stage B from the source configuration flops
and stage A +1445 to +1525 ps; the morph counter and effective priority +1477 ps; the register
read path into the response register +1734 ps; ``irq_req_o`` and the other outputs more than
+2000 ps. 28,262 cells, 3,771 square micrometres. Sensor-hub was not rerun after the
``TCMSTARVE`` change (before it: worst slack +1433 ps, the ``MTIME`` incrementer, 9,124 cells).
Placement and routing were not run for this unit. At the top level the register request comes
from the load-store unit's registers; its valid also passes ``kill_e2_i`` (a load's request in
its first E2 cycle), which the unit figure above times as a register.

Assertions
----------

``od_irq_ctrl``: claimed and completed IDs below ``NSRC``; no claim of a source in service
(except together with its complete); no complete of a source not in service; ``irq_req_o`` only
with ``cand_valid_o``; the candidate never in service. ``od_irq_arb_tree``: the candidate equals
the two steps computed by plain searches in the assertion code (group winners, then the best of
them by the next cycle's state); the candidate ID below ``NSRC``; a valid candidate requested in
the previous cycle; the group grant one-hot.
``od_irq_src``: the effective priority between the base priority and the limit, and the base
priority after a cycle without a request; the edge latch set only after a rise or a set; no
request while in service. ``od_irq_regs``: register selects one-hot; the decode equal to
``irq_reg_mapped``; a response exactly in the cycle after each request and never otherwise; at
most one configuration word written per cycle. ``od_mtimer``: selects one-hot; ``mtip`` never
set in the cycle after a timer write.

Integration
-----------

The neighbours add the following; ``rtl/irq`` needs nothing else.

* ``od_pkg``: the register-port structs ``od_reg_req_t``/``od_reg_rsp_t`` may move there from
  ``od_irq_pkg`` (the type parameters keep the controller independent of where they live); a
  redirect cause for the vector fetch (``REDIR_VECTOR``).
* Trap unit: the ``odlevel``/``odthresh`` CSRs (``[3:0]``, reset 0) as registers driving
  ``level_i``/``thresh_i``; a vector-table base CSR; the ``mie`` bits to ``msie_i``/``mtie_i``/
  ``meie_i`` and ``msip_o``/``mtip_o``/``meip_o`` to ``od_csr``'s ``irq_*_i``; the take, late
  arrival, claim, return/complete and tail-chain steps above; ``mcause`` for an interrupt with
  bit 31 and a code that names the ID (for example ``16 + ID``, a code for platform use, which
  needs a 7-bit code field); the shadow-stack entry keeps the ID for the complete.
* ``od_core``: the interrupt kill of D and E1 only (``kill_e1``, the D bundle, the divider's
  cancel), the issue of the first handler instruction to the trap unit, and the PC of the oldest
  killed instruction (or the next fetch PC when D and E1 are empty) for ``mepc``.
* Fetch: ``REDIR_VECTOR``: F1 reads the vector line (ITCM), F2 selects the word by address bit 2
  and registers it as a redirect of the next cycle (the line is not written to the fetch queue).
* LSU (built; load-store unit page, Core-local accesses): core-local accesses through the
  register port, every request from LSU registers: loads from the E2 registers with one E2 hold
  cycle (data in the response), stores from a one-entry register loaded when the store leaves W
  with ``commit_i`` (not through the store buffer) and presented in the next cycle; that store
  takes the port before a load in E2, which then waits and so reads the stored value (a load also
  waits while a core-local store is in W). A precise access fault for unmapped offsets comes from
  ``irq_reg_mapped`` on the E2 address register.
* ``od_dsp_top`` (built; integration page): ``u_irq`` (``od_irq_ctrl``) with ``irq_i``,
  ``bus_err_o``, the LSU port and the trap signals through ``od_core``'s ports, the BIU's
  ``wr_err_o``/``wr_err_addr_o`` into ``bus_err_i``/``bus_err_addr_i``, ``tcm_limit_wr_o`` to the
  three TCM arbiters and ``tcm_limit_i`` from ``u_itcm_arb.limit_o``; ``rtl/irq/irq.f`` in
  ``rtl/od_dsp.f`` after ``rtl/common/common.f`` (it needs ``od_pkg`` and ``od_tcm_pkg``).

Unit testbench
--------------

``dv/unit/irq``; ``run.sh`` builds ``od_irq_tb`` with Verilator (``--binary --timing --assert``,
random initial state through ``--x-initial unique`` and ``+verilator+rand+reset+2``) in both
shipped configurations from the file lists of ``rtl/``, runs every test of ``+list`` in each and
ends with ``N passed, N failed``; it exits nonzero on any failure, a failed build included. Build
output goes to ``build/unittb/irq`` (``OD_UNIT_BUILD`` moves it). The classes (one per file):

* ``od_irq_model``: the cycle model of this page. The winner is a plain search over all sources;
  the effective priority is the closed form of the morphing rule from the count of waiting cycles
  since the last restart; the candidate follows the two steps of Arbitration and the candidate
  (group winners, then the best of them by the next cycle's state, with the drop rule); the
  register map, the timer, the software interrupt and the bus-error capture follow their
  sections.
* ``od_irq_trap_agent``: the trap unit's side of the protocol (take, late arrival, claim with the
  level written in the claim cycle, return with complete and level restore, tail chain with the
  compare against the restored level, a stack of ``Cfg.shadow_depth`` entries that refuses a take
  when full), plus, in one test, claims and completes outside the protocol.
* ``od_irq_stim``: pins (short pulses and long levels, a level dropped soon after its claim),
  register traffic (control words with every field, intervals 0, 1 to 6, mid-size and any,
  pending set and clear, reads of every register, unmapped offsets, partial byte enables, timer
  programming around ``MTIME``, ``MTIME`` writes near a carry, ``MSIP``, bus-error clears), bus
  errors, threshold, level and ``mie`` changes; directed latency trials; in ``nesting``, every
  4,000 cycles a nesting ladder (below).
* Nesting ladder: random traffic fills the stack only by chance (nested levels reach 15 within a
  few preemptions, and a refused take needs ``Cfg.shadow_depth`` entries below 15 and a request
  above the last), and a change of the random stream (two more sources) was enough to lose it in
  npu-control. The ladder builds it by construction: takes masked (``mstatus.MIE``) and random
  traffic stopped until the stack is empty; then every other source written with ``en = 0`` and
  ``depth + 1`` external level sources given the base priorities ``15 - depth`` to 15 without
  morphing; then, with ``MIE``, ``meie``, threshold and level 0 and the handlers held from
  returning, the pin of ladder source ``j`` rises when the stack holds ``j`` entries and no entry
  is in progress. Each preempts the one below, and the last requests above the full stack: the
  take is refused. Then the pins fall, returns resume and every source is programmed anew at
  random.
* ``od_irq_latency``: latency measurement (below); ``od_irq_test``: the per-cycle loop.

Checked every cycle against the model: ``cand_valid_o`` (and ID and priority when valid),
``irq_req_o``, ``msip_o``, ``mtip_o``, ``meip_o``, ``bus_err_o``, and the register response
(valid, ``err``, read data). In reset: every control output inactive. The design's assertions are
on. The first mismatch stops the test with the cycle, the field, both values and the inputs.

Latency: in the ``latency`` test each trial starts from a quiet controller (level and threshold
0), enables one source (external level or edge, bus error, timer, software) and raises its
request; the cycles from the first cycle the source's input shows the request to ``irq_req_o``
with that candidate must be 2, and 4 from an external pin. In every test, a source that starts
requesting in cycle ``s`` must not be the candidate in ``s`` and ``s+1``, and must be it in
``s+2`` when it was the winner in ``s`` and ``s+1`` and is not dropped; each time it is the
candidate in ``s+2`` is a measurement.

Tests (each 20,000 cycles, ``latency`` 12,000; named seeds, xorshift64* from the test and
configuration name): ``mixed``, ``edge_heavy``, ``level_heavy``, ``morph_up``, ``morph_down``,
``nesting`` (late arrivals, tail chains, a full stack), ``regs`` (heavy traffic, unmapped
offsets, partial byte enables), ``internal`` (timer, software interrupt, bus errors),
``raw_claims``, ``reset_traffic`` (reset pulses under traffic), ``latency``. Each test fails when
an event it was written for does not occur (claims, completes, latched edges, reads, dropped
candidates, measured runs, and per test morph steps up or down and cycles at the limit, late
arrivals, tail chains, refused takes, unmapped accesses, resets, timer compares, bus errors, raw
claims).

Results: 22 of 22 pass (both configurations; ``bash dv/unit/irq/run.sh``, 2026-12-19, with the
nesting ladder: four ladders per configuration, each ending in a refused take). Measured
latency: 2 cycles in every trial (122 to 124 per configuration) and every measurement in random
traffic (140 to 667 per test), 4 cycles from the pin. As a check of the testbench, 18 one-line
faults planted in copies of the RTL (interval off by one, claim not clearing the edge latch, no
restart on an interval write, in-service sources requesting, a limit compare off by one, no drop
in stage B, no priority compare in stage A or in stage B, a stale or wrong candidate priority,
``PCLR`` reading in-service bits, a bus-error clear winning over a new error, no ``mtip``
suppression, a lost ``MTIME`` carry, ``>=`` against the level, no timer drop, the wrong class
enable, ``meip`` ignoring the enable) are each caught by the reference model, with the design's
assertions off, in at least two of eight tests (run before the ECC sources and the ladder, not
repeated since).

Not covered: timing (see Timing); the trap unit, LSU and fetch sides of the integration; an
interrupt input that changes faster than the synchronizer (the testbench drives the pins
synchronously, so the two-cycle synchronizer latency is exact).
