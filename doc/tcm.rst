Tightly coupled memories and bank arbitration
=============================================

This page is the microarchitecture of ``rtl/tcm``: the bank controller ``od_tcm_bank`` and the
per-TCM bank arbiter ``od_tcm_arb``. The AXI slave (``od_axi_slave``) and the debug unit are
requesters of the arbiter and are specified in their own pages. Types are in
``rtl/pkg/od_tcm_pkg.sv`` (requests and responses) and ``rtl/pkg/od_pkg.sv`` (configuration,
fetch port). ``rtl/tcm/tcm.f`` lists the files of the folder. Everything on this page is
normative for the arbitration testbench and its reference memory model.

Organisation
------------

Three TCMs, each of two banks, each bank one ``od_tcm_bank`` with its RAM wrapper ``u_ram``
(``od_ram_1p``: one port, no write mask, read data registered and held until the next read).

======  ============  ============  =====================  ============================
TCM     npu-control   sensor-hub    bank word              bank select, RAM word index
======  ============  ============  =====================  ============================
ITCM    64 KB         8 KB          64 bits (fetch line)   offset bit 3, offset[16:4]
X DTCM  64 KB         4 KB          32 bits                offset bit 2, offset[16:3]
Y DTCM  64 KB         4 KB          32 bits                offset bit 2, offset[16:3]
======  ============  ============  =====================  ============================

The offset is the byte address minus the region base (``Cfg.itcm_base`` and so on); the index
uses only the bits below the region size (npu-control: 4096 ITCM lines and 8192 DTCM words per
bank; sensor-hub: 512 lines and 512 words per bank). ITCM banks interleave on the 64-bit line
address, DTCM banks on the 32-bit word address, so sequential fetch and sequential data walks
alternate banks.

Each TCM has one arbiter ``od_tcm_arb`` that arbitrates its two banks independently every
cycle. ``od_dsp_top`` instantiates ``u_itcm_arb``, ``u_xdtcm_arb``, ``u_ydtcm_arb`` and the banks
``g_itcm[b].u_bank``, ``g_xdtcm[b].u_bank``, ``g_ydtcm[b].u_bank`` (b = 0, 1).

Requests and responses
----------------------

All requesters use the same structs (``od_tcm_pkg``): ``od_itcm_req_t``/``od_itcm_rsp_t`` (64-bit
data, 8 byte enables) on the ITCM and ``od_dtcm_req_t``/``od_dtcm_rsp_t`` (32-bit data, 4 byte
enables) on the X and Y DTCM. The arbiter and the bank take them as type parameters ``req_t`` and
``rsp_t``.

==========  ===============================================================================
field       meaning
==========  ===============================================================================
``valid``   request present this cycle
``we``      write; otherwise read
``addr``    byte offset inside the TCM (``TCM_AW`` = 17 bits); bits at and above the region
            size must be zero; bits below the bank word are ignored
``be``      byte enables of a write (ignored for reads, which return the whole word)
``wdata``   write data, byte lanes in place (lane ``i`` is ``wdata[8i+7:8i]``)
``rvalid``  (response) ``rdata`` holds the word of the read granted in the previous cycle
``rdata``   (response) read data; meaningful only with ``rvalid``
==========  ===============================================================================

Handshake: a requester presents ``valid`` with the fields; ``gnt`` (same cycle, combinational)
says the bank accepted it this cycle. A read returns ``rvalid`` with ``rdata`` on the requester's
response in the cycle after the grant (read latency one). A write has no response: it is
complete, for ordering purposes, at its grant. Drain, AXI-slave and debug requesters, once
``valid``, keep ``valid`` and every field unchanged until granted (asserted). Grants are late in
the cycle (they depend on the load-store unit's address): requesters use them only to advance
registered state.

Full and partial writes
-----------------------

A write whose byte enables are all set is written in its grant cycle (one bank cycle). Any
other write (core sub-word stores drained from the store buffer, AXI beats with partial strobes,
debug byte writes) is a read-modify-write in the bank controller:

* grant cycle ``t``: the RAM reads the word;
* cycle ``t+1`` (merge): the bank merges the enabled bytes into the RAM output. If no read is
  presented to the bank in this cycle, the merged word is written now and the bank is free again
  at ``t+2``;
* otherwise the merged word is kept in the bank (hold) and written in the first later cycle in
  which no read is presented.

While the bank holds an unwritten merged word its ``busy_o`` is set (registered: high from
``t+1`` up to and including the write cycle). The arbiter grants only core-class reads (core port,
fetch) to a busy bank; every other requester waits. A read of the same word issued while the
bank is busy returns the merged word (bypass), so a partial write is visible to every read
granted after it, exactly like a full write. A partial write therefore takes at least two bank
cycles; it never delays a core-class read.

SECDED preparation: the RAM word is ``DataW + CheckW`` bits (``od_tcm_pkg``: 32 + 7 = 39 bits for
a DTCM word, 64 + 8 = 72 bits for an ITCM line; the 39-bit width matches the ASAP7 2048x39
macro). The check bits are written as zero and not read in this release. Every RAM write is a
whole word (partial writes go through the merge), so the next release adds the Hsiao encoder in
front of the RAM write data and the decoder/corrector on the merge and read paths without
changing the bank protocol.

Requesters and priority
-----------------------

Per bank ``b`` of a TCM, in every cycle, the arbiter decides among these requests (a
requester that addresses both banks is decoded by its ``addr`` bank-select bit):

==========  ======================================================================================
requester   port and rules
==========  ======================================================================================
core        ``core_req_i``: reads only. DTCM: the load-store unit's E1 loads (one X and one Y word
            for the dual load); ITCM: the load-store unit's data-side ITCM load (presented from
            E2 registers). ``core_gnt_o`` depends on registered state only.
fetch       ``fetch_req_i`` (``od_itcm_fetch_req_t``, ITCM only; tie ``req`` low on a DTCM).
            ``fetch_rsp_o.gnt`` depends on registered state only.
drain       ``drain_req_i``: the store-buffer head, writes only, one request at a time, in
            program order. ``drain_first_i``: the store buffer is full (registered).
AXI slave   ``slv_req_i[b]``: one port per bank (the slave splits beats into per-bank word
            requests and queues them per bank, so it uses whichever bank the core leaves free).
            ``slv_req_i[b].addr`` must select bank ``b``.
debug       ``dbg_req_i``: one port for the TCM, reads and writes.
==========  ======================================================================================

Registered state and grants:

* ``force_q``: this cycle is a forced slave slot (below); ``force_o = force_q``.
* ``core_gnt_o = !force_q && !(drain_first_i && drain_req_i.valid)``.
* ``fetch_rsp_o.gnt = !force_q && !core_req_i.valid && !(drain_first_i && drain_req_i.valid)``
  (``core_req_i`` of the ITCM is a registered request of the load-store unit, reserved one cycle
  ahead, so the fetch grant is a function of registered state; the fetch loses the cycle on both
  banks). On a DTCM arbiter the fetch grant output is 0.

The *candidates* of bank ``b`` are its AXI-slave port and the debug port when the debug request
addresses ``b``: the requesters with a starvation guarantee (below). Selection for bank ``b``,
first match wins (``C``: core request to ``b`` with ``core_gnt_o``; ``F``: fetch request to ``b``
with the fetch grant; ``D``, ``S``, ``G``: drain, slave and debug requests to ``b``; ``busy``:
``bank_busy_i[b]``; ``FW``: the forced winner, ``SW``: the starving winner, and ``D*``, ``S*``,
``G*``: the requests not held back by the partial-write rule, all defined below):

1. ``C``: core read.
2. ``F``: fetch read.
3. ``force_q && FW``: the forced winner (slave or debug).
4. ``busy``: nothing else is granted; the bank writes its held merged word.
5. ``drain_first_i && D*``: drain.
6. ``SW``: the starving winner (slave or debug).
7. ``D*``: drain.
8. ``S*``: AXI slave.
9. ``G*``: debug.

* Forced winner: a candidate is *eligible* for the forced cycle when the bank is not busy, or when
  every candidate of the bank is a read (a busy bank serves reads, with the bypass of its held
  word, but must write the held word before it can take a write). Of the eligible candidates the
  slave wins, unless both are eligible and ``gprio_q[b]`` is set, then debug.
* Starving winner: a candidate whose wait counter has reached the limit; of two, the slave unless
  ``gprio_q[b]``.
* ``gprio_q[b]`` (reset 0): set at the end of a cycle in which both candidates of ``b`` request
  and the slave is granted, cleared when both request and debug is granted; so a contest of the
  two alternates.
* Partial-write rule: a candidate is *near* when it requests, ``L != 0`` and either its wait
  counter is at least ``L - 1`` or it was refused in a forced cycle (``lost``, below). A partial
  write (not every byte enable set) of the drain is not granted (``D*`` is 0) while a candidate of
  its bank is near; a partial write of the slave is held back while debug at that bank is near,
  and one of debug while the slave of the bank is near. Full writes and reads are never held
  back. The forced and starving winners are exempt.

``drain_gnt_o``, ``slv_gnt_o[b]`` and ``dbg_gnt_o`` are set when their request was selected at
its bank. A core request on a DTCM is never refused: the load-store unit presents it only when
``core_gnt_o`` is set (asserted in the arbiter); it holds its E1 load itself in forced cycles and
while the store buffer is full, so that the drain and the slave get the bank without any
combinational grant reaching the pipeline. A data-side ITCM request that is not granted stays
presented (the load waits in E2).

Starvation counters and forced slot
-----------------------------------

``limit_q`` (``STARVE_W`` = 8 bits, reset ``STARVE_LIMIT_RST`` = 10) is loaded from
``limit_wr_i.limit`` when ``limit_wr_i.we``; every arbiter receives the same write (the
``TCMSTARVE`` register of the core-local region, interrupt controller page), so all hold the same
limit ``L``. ``L = 0`` disables forcing, the starving priority and the partial-write rule.

* Per bank, ``wait_q[b]`` (reset 0): the cycles the slave request of bank ``b`` has waited; and
  ``dwait_q`` (reset 0) for the debug request. Next value: 0 when there is no request or it is
  granted; otherwise ``min(wait + 1, L)``.
* ``lost``: ``slost_q[b]`` and ``dlost_q`` (reset 0): the request was refused in a forced cycle;
  set at the end of a forced cycle that does not grant the request, kept until the request is
  granted.
* ``starve_o`` (combinational): ``L != 0`` and some slave or debug request is not granted this
  cycle and its ``wait + 1 >= L`` (this is at least its ``L``-th lost cycle).
* ``force_i``: the OR of ``starve_o`` of all three arbiters, formed in ``od_dsp_top`` (a unit
  testbench of one arbiter connects ``force_i = starve_o``).
* ``gap_q`` (8 bits, reset 255): cycles since the last forced cycle, saturating at 255. Next
  value: 0 when ``force_q``, else ``min(gap_q + 1, 255)``.
* ``force_q`` (reset 0), decided one cycle ahead: next value
  ``force_i && !force_q && L != 0 && gap_q + 1 >= L``.

Core side: forced cycles are at least ``L + 1`` cycles apart in all three arbiters alike (they
share ``force_i``; ``force_q`` and ``gap_q`` evolve identically), and only a forced cycle refuses
a core-class port for the sake of another requester (``core_gnt_o`` and the fetch grant are 0;
the load-store unit holds its E1 load, seen by ``od_core`` as the registered ``e1_hold``). So the
core loses at most one cycle in ``L + 1`` (one in eleven with ``L`` = 10), whatever the slave and
debug do.

Requester side. A forced cycle gives every bank one cycle for its candidates: every bank with an
eligible candidate serves its forced winner, ahead of the drain even when the buffer is full. A
slave or debug request that the core or the drain keeps from its bank is refused at most ``L``
times, raises ``starve_o`` in its ``L``-th cycle, and the next cycle is forced (any forced cycle
during the wait serves it as well). Hence, for every requester other than the core, reads, full
writes and partial writes alike:

* a request that loses no forced cycle is granted within ``L + 1`` cycles of being presented (at
  the latest in its eleventh cycle with ``L`` = 10);
* a request that loses ``k`` forced cycles is granted within ``(k + 1) (L + 1)`` cycles, since the
  next forced cycle follows ``L + 1`` cycles after a lost one.

A forced cycle is lost only in two cases, both because one bank cycle in ``L + 1`` is all that a
bank the core reads in every cycle can give:

* the bank holds a merged partial-write word in the forced cycle and a candidate of the bank is a
  write: the bank writes the held word then. A partial write takes two bank cycles (the read, then
  the merged write in a cycle without a read, which the core, reading every cycle, leaves only in
  forced cycles). The partial-write rule keeps other requesters from starting a partial write at the
  bank once a candidate is near, and a lost request stays near, so the bank is idle at the next
  forced cycle and the request loses at most one forced cycle this way: within ``2 (L + 1)``. The
  case arises when the bank accepted a partial write before the request became near (for a stream of
  partial writes from the slave into a bank that the core reads in every cycle, every request after
  the first: each needs two of the bank's forced cycles). No arbitration can do better: the
  sustained rate of partial writes into such a bank is one per two forced cycles, and a faster rate
  would need a second lost core cycle in ``L + 1``.
* the slave and debug both wait at the bank and the other one wins the forced cycle: the loser
  wins the next contest (``gprio_q``), after at most one more forced cycle in which a merged word
  of the winner's partial write is written; at most three lost forced cycles, within
  ``4 (L + 1)``.

A slave alone at a bank without partial writes ahead of it (reads, full writes, or a bank that
the core leaves a free cycle now and then) is therefore always served within ``L + 1``; the
unit testbench checks the bounds above per request and counts the lost forced cycles. The
architecture's design-review decision (the slave granted within the limit for every requester
other than the core, partial writes included, with at most one lost core cycle in ``L + 1``)
therefore holds except in the two cases above, where one bank cycle per ``L + 1`` cannot carry
the two bank cycles of a partial write or two requests; meeting it there would need a second
lost core cycle in ``L + 1``.

Ordering guarantees
-------------------

* A bank performs one access per cycle, in grant order. A write granted in cycle ``t``, full or
  partial, is seen by every read of the same bank granted in any cycle after ``t``, through any
  port; a read granted in cycle ``t`` sees every write granted before ``t``.
* Each port holds one request at a time, so a port's requests are served in its order. The drain
  is in program order (one head entry).
* Nothing is ordered across banks, across TCMs, or between different ports beyond grant order.
  Ordering between the core and the AXI slave or debug is software's concern; ordering between
  core loads and the store buffer is the load-store unit's (store-to-load forwarding).

Timing
------

The core request on a DTCM is the end of the AGU path: ``core_req_i.valid`` and its bank bit
select the RAM address and enable through one 2:1 mux level (core versus the registered or
early non-core requests, whose own priority is resolved in parallel). ``core_gnt_o``, the fetch
grant, ``force_o`` and ``bank_busy_i`` come from flops. ``starve_o`` and the grants depend on the
core request and end in flops (the wait counters, the lost and contest bits, ``force_q`` of
every arbiter, the requesters' queues). The near, starving, eligible and partial-write terms are
functions of flops and of the held requests (registered in their requesters), so they are
resolved in parallel with the core request. Read data passes the bank bypass mux and one
bank-select mux before the requester.

Measured with ``make -f syn/syn.mk synth-unit UNIT=od_tcm_arb`` (X DTCM arbiter, npu-control,
ASAP7 slow corner, 2.5 ns, ports timed as registered, after synthesis): worst slack +1653 ps, the
debug wait counter through the near, eligible and priority terms to the bank request; the core
request to the bank request (in to out) +1897 ps, so the core still passes one multiplexer level;
1,258 cells. The other two arbiters and sensor-hub were not synthesized separately.

od_tcm_arb
----------

Parameters: ``Cfg`` (``od_pkg::od_cfg_t``), ``Tcm`` (``od_tcm_pkg::od_tcm_e``: ``TCM_ITCM``,
``TCM_XDTCM``, ``TCM_YDTCM``), ``req_t`` and ``rsp_t`` (``od_itcm_req_t``/``od_itcm_rsp_t`` for the
ITCM, ``od_dtcm_req_t``/``od_dtcm_rsp_t`` for a DTCM). ``NB`` = ``od_tcm_pkg::TCM_NUM_BANKS`` = 2.

==================  ===  =======================  ================================================
port                dir  type                     meaning
==================  ===  =======================  ================================================
``clk_i``           in   ``logic``                clock
``rst_ni``          in   ``logic``                asynchronous reset, active low
``core_req_i``      in   ``req_t``                core read (LSU E1 load; ITCM: data-side load)
``core_gnt_o``      out  ``logic``                core request accepted (registered state)
``core_rsp_o``      out  ``rsp_t``                core read data, the cycle after the grant
``fetch_req_i``     in   ``od_itcm_fetch_req_t``  fetch line request (ITCM; tie 0 on a DTCM)
``fetch_rsp_o``     out  ``od_itcm_fetch_rsp_t``  ``gnt`` (registered state); ``rdata`` the
                                                  cycle after a granted request
``drain_req_i``     in   ``req_t``                store-buffer head (writes)
``drain_first_i``   in   ``logic``                store buffer full: drain before core
``drain_gnt_o``     out  ``logic``                drain request accepted
``slv_req_i``       in   ``req_t [NB-1:0]``       AXI-slave request per bank
``slv_gnt_o``       out  ``logic [NB-1:0]``       AXI-slave request accepted, per bank
``slv_rsp_o``       out  ``rsp_t [NB-1:0]``       AXI-slave read data, per bank
``dbg_req_i``       in   ``req_t``                debug request
``dbg_gnt_o``       out  ``logic``                debug request accepted
``dbg_rsp_o``       out  ``rsp_t``                debug read data
``bank_req_o``      out  ``req_t [NB-1:0]``       selected request per bank (to od_tcm_bank)
``bank_busy_i``     in   ``logic [NB-1:0]``       bank holds an unwritten merged word
``bank_rsp_i``      in   ``rsp_t [NB-1:0]``       bank read data
``starve_o``        out  ``logic``                a slave or debug request reached its limit
``force_i``         in   ``logic``                OR of ``starve_o`` of all arbiters
``force_o``         out  ``logic``                this cycle is a forced slot (``force_q``)
``limit_wr_i``      in   ``od_tcm_limit_wr_t``    write of the starvation limit
``limit_o``         out  ``starve_cnt_t``         current limit
``evt_conflict_o``  out  ``logic``                a request was refused this cycle
``evt_stolen_o``    out  ``logic``                forced slot this cycle (``force_q``)
==================  ===  =======================  ================================================

Types without a package prefix are ``od_pkg`` (fetch port) and ``od_tcm_pkg`` (limit).

Responses: a read granted to port ``p`` at bank ``b`` in cycle ``t`` sets ``rvalid`` of port
``p``'s response in cycle ``t+1`` with the bank's ``rdata``; ``rvalid`` of every other port is 0
in that cycle. ``evt_conflict_o`` (for the bank-conflict counter) is set in a cycle in which any
presented request (core, fetch, drain, slave, debug) is not granted. ``evt_stolen_o`` (for the
stolen-slot counter) is ``force_q``; the three arbiters show the same value, the top takes one.

Assertions: one-hot selection per bank; core request is a read; on a DTCM a core request has
``core_gnt_o``; drain, slave and debug requests stay stable until granted; slave requests select
their bank; a busy bank is given reads only, and to a candidate only in a forced cycle; a forced
cycle serves a candidate at every idle bank that has one; no drain partial write while a
candidate of its bank is near; forced cycles are never adjacent; offsets are inside the region.

od_tcm_bank
-----------

Parameters: ``Cfg``, ``Tcm``, ``req_t``, ``rsp_t`` (as for the arbiter). The RAM is
``od_ram_1p`` named ``u_ram`` with ``Depth`` = words per bank and ``Width`` = data plus check bits.

==============  ===  ==========  =================================================================
port            dir  type        meaning
==============  ===  ==========  =================================================================
``clk_i``       in   ``logic``   clock
``rst_ni``      in   ``logic``   asynchronous reset, active low
``req_i``       in   ``req_t``   request selected by the arbiter (bank bit of ``addr`` ignored)
``busy_o``      out  ``logic``   registered: a merged partial-write word is not yet written
``rsp_o``       out  ``rsp_t``   ``rvalid``/``rdata`` the cycle after a read
==============  ===  ==========  =================================================================

States: ``IDLE``; ``MERGE`` (the cycle after a partial write's read: the RAM output is merged and
written unless a read is presented, else captured); ``HOLD`` (merged word captured, written in
the first cycle without a request). ``busy_o`` is set in ``MERGE`` and ``HOLD``. A request to a
busy bank must be a read (asserted). A read of the held word's index while busy returns the merged
word. Control state is reset; the merge register and data are written with enables.

Top-level connection
--------------------

``od_dsp_top`` connects, per TCM: ``g_*[b].u_bank.req_i = bank_req_o[b]``, ``bank_busy_i[b] =
busy_o``, ``bank_rsp_i[b] = rsp_o``; ``force_i`` of every arbiter is
``u_itcm_arb.starve_o | u_xdtcm_arb.starve_o | u_ydtcm_arb.starve_o``; ``limit_wr_i`` is the same
for all three (the ``TCMSTARVE`` write of ``u_irq``, which reads back ``u_itcm_arb.limit_o``);
the load-store unit's
``tcm_force_i`` is ``u_xdtcm_arb.force_o`` (all three are equal); ``drain_first_i`` of all three is
the load-store unit's ``sb_full_o``. Until the debug unit is at the top level, the debug request
ports are tied to ``'0``.
