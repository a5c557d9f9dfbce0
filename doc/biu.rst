Bus interface unit
==================

This page is the specification and microarchitecture of ``rtl/biu``: the bus interface unit
``od_biu``, the AXI4 master of the core complex, with its read side ``od_biu_rd`` and its write
side ``od_biu_wr``. ``rtl/biu/od_biu_pkg.sv`` holds the data-side structs, the AXI IDs and
attributes; ``rtl/biu/biu.f`` lists the files (the package first). The debug port's structs are
``od_dbg_pkg``'s, so ``rtl/debug/debug.f`` comes before ``rtl/biu/biu.f`` in ``rtl/od_dsp.f``.
The fetch side of the line-request interface is on the fetch page, the load-store side on the
load-store unit page.

Summary
-------

* AXI4 master, 64-bit data, 32-bit address, for every instruction fetch, load and store outside
  the TCMs and the core-local region (the memory map of the architecture page).
* Fetch line reads: single-beat 64-bit INCR reads, up to ``Cfg.axim_rd_outstanding`` (4 in
  npu-control, 2 in sensor-hub) in flight, answered in request order.
* Data loads: single-beat reads of the access size at the access address, one at a time; the
  pipeline holds the load in E2 until its response. A bus error is a precise load access fault.
* Stores: the store-buffer head for AXI space becomes a posted single-beat write with strobes;
  up to ``Cfg.axim_wr_outstanding`` writes (4 / 2) in flight. A bus error is imprecise: the BIU
  reports it with its address to the interrupt controller, which captures it (``BERRST``,
  ``BERRADDR``) and raises the bus-error source.
* Debug memory accesses (debug page, "BIU debug port"): single-beat reads and writes of a byte,
  halfword or word with their own ID, one at a time, after the core's requests; a write answers
  when its B has returned, and its error goes to the debugger only.
* Outstanding counts are credit counters, shared by the core's and the debugger's transactions
  of a direction. Every AXI valid and payload comes from a register; ``r_ready`` and ``b_ready``
  are always set.

Sources of timing variation: everything on this page depends on the latency and back-pressure of
the AXI slave. Code and data in the TCMs never wait for the BIU, with one exception that software
controls: a store buffer holding AXI stores that wait for write credits stays occupied longer.
The interrupt latency bound does not cover a load waiting on the AXI master: such a load is in
E2, and E2 always completes before an interrupt is taken.

AXI transactions
----------------

===============  =======  ==========  =====  =======================  ========  ========
transaction      channel  ID          len    size                     AxCACHE   AxPROT
===============  =======  ==========  =====  =======================  ========  ========
fetch line       AR       0 (fetch)   0      3 (64 bits), aligned     ``0010``  ``100``
data load        AR       1 (load)    0      access size (0, 1, 2)    ``0000``  ``000``
store            AW + W   2 (store)   0      from the byte enables    ``0000``  ``000``
debug read       AR       3 (debug)   0      access size (0, 1, 2)    ``0000``  ``001``
debug write      AW + W   3 (debug)   0      access size (0, 1, 2)    ``0000``  ``001``
===============  =======  ==========  =====  =======================  ========  ========

All bursts are INCR, ``lock`` and ``qos`` are 0. Data and debug accesses are device
non-bufferable, so the B response of a write comes from its destination and a write error reaches
the core or the debugger; fetch reads are normal non-cacheable. AxPROT is secure; the core's
transactions are unprivileged, data or instruction (the BIU does not see the privilege mode); the
debugger's are privileged data.

* Fetch: ``araddr = {line address, 000}``; the line is the R beat's 64 bits.
* Load: ``araddr`` is the byte address (naturally aligned: misaligned loads fault in the LSU
  before they reach the BIU), ``arsize`` the access size; the loaded bytes are in their byte
  lanes of the beat, and the LSU selects the word by address bit 2 as for an ITCM line.
* Store: a store-buffer entry holds a word address, four byte enables (one byte, an aligned
  halfword or the whole word) and the data in its lanes. ``awaddr`` is the word address plus the
  offset of the first enabled byte, ``awsize`` 0, 1 or 2 by the number of enabled bytes; the W
  beat carries the word in both halves of the data bus and the byte enables in the half that
  address bit 2 selects (``wstrb`` is exactly the addressed bytes); ``wlast`` is 1.

* Debug read or write: ``araddr``/``awaddr`` is the request's byte address (naturally aligned),
  the size its ``size``; the W beat carries ``wdata`` in both halves and ``be`` in the half that
  address bit 2 selects (``wstrb`` is exactly the addressed bytes). A read's response is the
  32-bit half of the R beat that address bit 2 selects, all four bytes as the slave returned
  them (the accessed bytes in their lanes).

Reads of the three kinds use different IDs, so the slave may answer them in any order and none
waits for another; each kind is in order by itself (one ID each). All stores use one ID, so their
B responses arrive in issue order: the BIU knows the address of every store B without storing an
ID. A debug write has the debug ID: its B may come before or after the B of a store, and the BIU
tells them apart by ``bid``.

Request ports
-------------

Fetch (line-request interface of the interfaces page): ``line_req_i`` with ``line_req_ready_o``;
``line_rsp_o`` (``valid``, ``data``, ``err``) in request order, valid only. ``line_req_i`` is
sampled only in a cycle where it is valid and ready, so the requester may change or withdraw it
before. The fetch unit issues a request only when its fetch queue has room for the line, so the
BIU never holds a response back. ``err`` (SLVERR or DECERR) makes the line a fault line: an
instruction access fault if an instruction from it would commit.

Loads (``od_biu_ld_req_t``, ``od_biu_ld_rsp_t``): ``ld_req_i`` (``valid``, ``addr``, ``size``)
from the LSU's E2 registers, held unchanged until ``ld_gnt_o``; ``ld_rsp_o`` (``valid``, the
64-bit ``data`` beat, ``err``) for one cycle. One load at a time: a second load is granted only
after the response of the first was delivered.

Stores (``od_biu_st_req_t``): ``st_req_i`` (``valid``, word ``addr[31:2]``, ``be``, ``data``) is
the store-buffer head while it is an AXI-space entry, held until ``st_gnt_o``. The grant is the
posting point: the entry leaves the store buffer in that cycle, and from the next cycle the
write is in the BIU (on AW/W, then waiting for B).

``ld_overlap_o``: set when a write in flight writes one of the bytes that ``ld_req_i.addr`` and
``ld_req_i.size`` name (``valid`` is not looked at). "In flight" is exact: from the cycle after
the store's grant up to and including the cycle of its B handshake. The LSU uses it, with its own
store-buffer lookup, to keep a load to AXI space from overtaking an older store to the same bytes
(AXI gives no order between the read and write channels).

``wr_idle_o``: no store in flight (granted and not answered), a register compare. FENCE and
FENCE.I wait for an empty store buffer and ``wr_idle_o``. A debug write is not a store of the
program and is not waited for.

Debug accesses (``od_dbg_pkg::od_dbg_biu_req_t``, ``od_dbg_biu_rsp_t``): ``dbg_req_i``
(``valid``, ``we``, byte ``addr``, ``size``, ``be``, ``wdata``) from the registers of
``od_dbg_access``, held unchanged until ``dbg_gnt_o`` (same cycle); ``dbg_rsp_o`` (``valid`` for
one cycle, ``err`` for SLVERR or DECERR, ``rdata``) once per grant, in order. See "Debug port"
below.

Arbitration of the read channel
-------------------------------

The AR stage takes one request per cycle. A load and a fetch request in the same cycle: the
load wins (fixed priority). Conditions, all from registers: a read credit is free, the AR stage
has room, and for the fetch request no load asks (``ld_req_i.valid`` and no load in flight).

Neither side can starve:

* A waiting load is granted in the first cycle with a free credit and AR room. Credits return,
  since a response is never refused (``r_ready`` is 1) and the fetch unit stops requesting at its
  own limit of ``Cfg.axim_rd_outstanding`` outstanding lines.
* A load occupies at most one credit, and the next load asks at the earliest in the second cycle
  after the previous load's response (its first E2 cycle decides the overlap, see the load-store
  unit page). In the cycle of a response and the cycle after it no load asks and the returned
  credit is free, so a waiting fetch request is taken; with two or more credits the fetch side
  always has a credit that no load holds.

Debug port
----------

The debugger's memory accesses outside the TCMs and the core-local region (debug page, "Memory
access") are a third requester of each channel. They are rare and not timed, so the port is kept
simple and is never allowed to slow the core beyond one slot per access, nor to starve.

* **One at a time.** ``od_biu`` holds ``dbg_busy`` from a grant to its response and grants no
  debug request while it is set. The debug unit has one access in flight anyway; the register
  makes the rule hold across a debug reset too (below).
* **Aging.** ``od_biu`` registers ``dbg_age``: the request was presented, with no debug access in
  flight, in the previous cycle and not granted. A debug request is granted only while
  ``dbg_age`` is set, so never in its first cycle, and every term of the grant is a register.
* **Priority.** Read channel: the load, then an aged debug read, then the fetch request. Write
  channel: an aged debug write, then the store-buffer head. In the first cycle of a debug
  request the core's requests of the same cycle take the channel (the debug request is served
  after them); from the second cycle it goes before a fetch or a store, never before a load.
* **Bound.** A debug read is granted in the first cycle, from its second one, in which a read
  credit and AR room are free and no load asks; loads cannot hold the channel (see Arbitration
  of the read channel), so it waits at most for one load and for a credit to return. A debug
  write is granted in the first cycle, from its second one, with a write credit and AW and W
  room. Neither waits for the other direction.
* **Cost to the core.** Each debug access takes one AR or AW/W slot and one credit for its
  round trip: a fetch line request or a store waits one cycle once per debug access, and while
  the debug access is in flight the core has one credit fewer in that direction. Loads are never
  delayed by it. The core's transactions keep their own IDs, so the debug transaction reorders
  none of them and none waits for its response.
* **Ordering.** Debug accesses are not ordered with the core's (debug page, "Memory access"): a
  debug read may pass a core store to the same bytes that is in flight on AXI, and a debug write
  and a core store to the same bytes in flight at the same time land in the slave's order. A
  debug access after a debug write sees it: the write answers at its B, and only then is the
  next debug request granted. A store that is still in the store buffer is not seen until it has
  drained. A debugger that needs an order halts the core first (a halted core has an empty
  pipeline; its store buffer drains in free cycles).
* **Errors.** A read's SLVERR or DECERR is ``dbg_rsp_o.err`` with the response; a write's is
  ``dbg_rsp_o.err`` one cycle after its B. Neither is a bus-error interrupt: the debug write's B
  does not touch the store table or ``wr_err_o``. ``od_dbg_access`` turns ``err`` into
  ``ERR_ACCESS``.

Resets. ``od_biu`` and ``od_dbg_access`` are reset by the core reset ``rst_ni``;
``od_dbg_access`` sees the debug reset only through a synchronizer, at clock edges (debug page,
"Resets").

* Core reset during a debug access: the BIU and ``od_dbg_access`` are reset together; the access
  is abandoned with the core's own transactions, ``od_dbg_exec`` answers it with ``ERR_RESET``.
  The AXI master port is in the core reset domain: as for the core's transactions in flight, the
  system resets the AXI interconnect and slaves of this port with the core (one ``ARESETn``), so
  no response of a transaction issued before the reset arrives after it.
* Debug reset alone during a debug access: neither the BIU nor ``od_dbg_access`` is reset.
  ``od_dbg_access`` keeps its request until the grant and waits for the response, as without the
  reset, and drops the result; the access completes on AXI (a write lands in memory). A new
  debug request can only follow that response, and ``dbg_busy`` would hold it back otherwise.

Credits
-------

Read credits: ``rd_cnt`` counts reads accepted at the three request ports whose R beat has not
been taken; a request is accepted only while ``rd_cnt < Cfg.axim_rd_outstanding``. The count rises
with the acceptance and falls with the R handshake; the freed credit is usable from the next
cycle. The reads waiting in the AR stage count, so the bus never carries more than the limit.

Write credits: ``crd`` counts the writes of both kinds granted and not answered; a write is
accepted only while ``crd < Cfg.axim_wr_outstanding``. The stores among them are a table of
``Cfg.axim_wr_outstanding`` entries (word address and byte enables of each store granted and not
answered), written at the tail on a store grant, freed at the head on a B handshake with the
store ID; its count ``cnt`` is ``crd`` or ``crd - 1`` (the one debug write). The table answers
``ld_overlap_o`` (a compare of every valid entry with the load's word address and byte enables),
gives ``wr_idle_o`` (``cnt`` 0) and the address of each store B response (the head).

Errors
------

Read errors (``rresp`` SLVERR or DECERR) are returned with the response: ``line_rsp_o.err`` or
``ld_rsp_o.err``, precise (instruction access fault when the faulting instruction would commit;
load access fault in E2 with ``mtval`` = the load address).

Write errors of stores (``bresp`` SLVERR or DECERR with the store ID) are imprecise: the store has
left the pipeline long ago. The BIU reports each one for one cycle on ``wr_err_o`` with
``wr_err_addr_o`` (the write's ``awaddr``) in the cycle after the B handshake; both are registers.
It keeps no sticky state: the one capture of the design is the interrupt controller's
(``u_irq.bus_err_i`` and ``bus_err_addr_i`` take the pulse and address; interrupt controller page,
Bus-error capture: pending, overflow and the first address in ``BERRST``/``BERRADDR``, cleared by
software, the pending bit being the bus-error source and the top level's ``bus_err_o``). So every
error is written once, into that capture, and software clears it in one place.

od_biu ports
------------

Parameters: ``Cfg`` (``od_pkg::od_cfg_t``; uses ``axim_rd_outstanding`` and
``axim_wr_outstanding``, each checked to be 1 to 8), ``axi_req_t``/``axi_rsp_t``
(``od_axi_pkg::mst_req_t``/``mst_rsp_t``; 64-bit data and 32-bit addresses checked, ID width at
least 2 bits), ``line_req_t``/``line_rsp_t`` (``od_pkg``), ``ld_req_t``, ``ld_rsp_t``,
``st_req_t`` (``od_biu_pkg``), ``dbg_req_t``/``dbg_rsp_t`` (``od_dbg_pkg::od_dbg_biu_req_t`` and
``od_dbg_biu_rsp_t``; ID width at least 2 bits for the debug ID 3).

=====================  ====  ================  =================================================
port                   dir   type              meaning
=====================  ====  ================  =================================================
``clk_i``              in    ``logic``         core and AXI clock
``rst_ni``             in    ``logic``         asynchronous reset, active low
``line_req_i``         in    ``line_req_t``    fetch line request (``valid``, ``addr``)
``line_req_ready_o``   out   ``logic``         the request is taken (registered state only)
``line_rsp_o``         out   ``line_rsp_t``    line (``valid``, ``data``, ``err``), in order
``ld_req_i``           in    ``ld_req_t``      AXI load from E2 (``valid``, ``addr``, ``size``)
``ld_gnt_o``           out   ``logic``         the load is taken (registered state only)
``ld_rsp_o``           out   ``ld_rsp_t``      load beat (``valid``, ``data``, ``err``)
``ld_overlap_o``       out   ``logic``         a write in flight writes a byte of ``ld_req_i``
``st_req_i``           in    ``st_req_t``      store-buffer head for AXI space
``st_gnt_o``           out   ``logic``         the store is taken and posted (registered state)
``wr_idle_o``          out   ``logic``         no store in flight (registered)
``wr_err_o``           out   ``logic``         one cycle per store write error response
``wr_err_addr_o``      out   ``logic [31:0]``  its address (with ``wr_err_o``)
``dbg_req_i``          in    ``dbg_req_t``     debug access, held until ``dbg_gnt_o``
``dbg_gnt_o``          out   ``logic``         the debug access is taken (registered state)
``dbg_rsp_o``          out   ``dbg_rsp_t``     one per grant: read word or write done, ``err``
``axi_req_o``          out   ``axi_req_t``     AW, W, AR, ``b_ready``, ``r_ready``
``axi_rsp_i``          in    ``axi_rsp_t``     ``aw_ready``, ``w_ready``, B, ``ar_ready``, R
=====================  ====  ================  =================================================

Microarchitecture
-----------------

``od_biu`` instantiates ``u_rd`` (``od_biu_rd``) and ``u_wr`` (``od_biu_wr``); each drives its
own channels of an ``axi_req_t`` and the top merges them.

``od_biu_rd``:

* Request select: the load's entry (kind, byte address, size), the debug read's or the fetch
  entry (line address, size 3), a 3:1 multiplexer in front of the AR stage, selected by the
  load's valid and the debug ask (registers) so that the late fetch request only enters the
  multiplexer's data side.
* AR stage: ``od_fifo`` of two entries (not fall-through). Its ``in_ready`` (not full) and
  ``out_valid`` (not empty) are registers, so the request side's ready and AR valid never depend on
  the other side's handshake of the same cycle, and with ``ar_ready`` high every cycle one read per
  cycle passes. ``arvalid`` and the AR payload are the FIFO head (a 2:1 multiplexer on the read
  pointer), the ID and attributes a select on its kind.
* R stage: ``r_ready`` = 1; the beat is registered (valid reset, data, error bit and "this is the
  load ID" and "this is the debug ID" written with an enable) and drives ``line_rsp_o``,
  ``ld_rsp_o`` or ``dbg_rsp_o`` in the next cycle; address bit 2 of the debug read, registered at
  its grant, selects the word of ``dbg_rsp_o.rdata``.
* ``rd_cnt`` (credit counter, reset) and ``ld_busy`` (a load granted and not yet answered).

``od_biu_wr``:

* A grant pushes the AW entry (debug bit, byte address and size: from the byte enables for a
  store, from the request for a debug write), the W entry (word and strobes) and, for a store,
  the table entry in the same cycle. AW and W have a two-entry FIFO each, so the
  slave may take them in either order and at different times.
* Write table: ``Cfg.axim_wr_outstanding`` entries of word address and byte enables with a valid
  bit each, head and tail pointers that wrap by compare (the count need not be a power of two)
  and the count. The overlap lookup compares every valid entry with the load in parallel.
* B: ``b_ready`` = 1; a handshake with the store ID frees the head; with an error the head's
  address and a pulse are registered (``wr_err_o``, ``wr_err_addr_o``), to the interrupt
  controller's capture. A handshake with the debug ID registers ``dbg_rsp_o`` (valid reset,
  error with an enable). Either frees a credit (``crd``).

``od_biu`` holds the two debug registers (``dbg_busy``, ``dbg_age``, both reset), gives each side
its ask (``dbg_req_i.valid & ~dbg_busy & dbg_age``, split by ``we``), ORs the two grants and
selects the response of the side that answers (never both in one cycle).

Reset: every valid, pointer, count and status bit is reset; FIFO storage and data registers are
written with an enable and not reset. In reset every AXI valid is low.

Latency and throughput
----------------------

``L`` is the slave's latency: from the AR handshake to the R handshake, or from the later of the
AW and W handshakes to the B handshake (at least 1).

* Request taken in cycle ``t`` (ready or grant): AR, or AW and W, valid from ``t + 1``.
* R in cycle ``t``: ``line_rsp_o`` or ``ld_rsp_o`` in ``t + 1``; the credit is free in ``t + 1``
  for the BIU's port (a load, a debug read, or a line request presented in that cycle). The core's
  fetch takes a credit freed by a fetch line no sooner than ``t + 2``.
* B in cycle ``t``: credit and table entry free in ``t + 1``, ``wr_err_o`` in ``t + 1``, the
  interrupt controller's capture registers (``BERRST``, ``BERRADDR``, ``bus_err_o``) in ``t + 2``.
* Throughput with a slave that is always ready: stores, and line requests presented at the
  port in every cycle, ``min(1, credits / (L + 2))`` per cycle (a credit comes back ``L + 2``
  cycles after it was taken): one per cycle in npu-control for ``L <= 2``; 2/3 per cycle in
  sensor-hub for ``L = 1``. Fetch by the core from AXI space is slower: ``4 / (L + 4)`` lines
  per cycle in npu-control, where the four-line fetch queue counts the lines in flight (0.80,
  0.50 and 0.25 at ``L`` = 1, 4 and 12), and ``2 / (L + 3)`` in sensor-hub, where a fetch line
  holds its credit ``L + 3`` cycles (0.50, 0.29 and 0.13). These fetch figures are of top-level
  runs with an always-ready slave; no test of ``make test`` measures them.
* A load granted at once: response ``L + 2`` cycles after the request. In the pipeline an AXI
  load stays ``L + 4`` cycles in E2 (one cycle for the overlap decision, then the request, the AR
  register and the R register).
* A store: posted at the grant; it holds a write credit for ``L + 2`` cycles or more.
* A debug read or write on an idle channel: presented in cycle ``t``, granted in ``t + 1``
  (aging), on AR or AW/W from ``t + 2``, response in ``t + 3 + L``: ``L + 3`` cycles.

Timing
------

Every AXI output is a flop or a 2:1 multiplexer of flops. Inputs from the bus end in registers
after at most a small counter update: ``ar_ready``, ``aw_ready`` and ``w_ready`` move FIFO read
pointers and counts, ``r_valid`` and ``b_valid`` update the credit counters and the write-table
head. ``line_req_ready_o``, ``ld_gnt_o`` and ``st_gnt_o`` are an AND of a few flops (request valid
from the LSU's or store buffer's registers, credit compare, FIFO room), so the fetch unit's F1
and the store buffer's pop only see them as enables. The late F1 request (``line_req_i``) goes
through the request select into the FIFO storage only. ``ld_overlap_o`` is
``Cfg.axim_wr_outstanding`` 30-bit compares on registered operands with an OR, which ends in the
LSU's request register. ``dbg_gnt_o`` is an AND of flops (``dbg_req_i`` from the state and
operation registers of ``od_dbg_access``, ``dbg_busy``, ``dbg_age``, the credit compare, FIFO
room, the load's valid) and ends in ``od_dbg_access``'s state register; ``dbg_rsp_o`` is a
register or a 2:1 word select of registers.

Measured with ``make -f syn/syn.mk synth-unit UNIT=od_biu`` (npu-control, ASAP7 slow corner,
2.5 ns, ports timed as registered, after synthesis): worst slack +1950 ps (the load-busy flag
through the request select into the AR FIFO storage), 2,857 cells. Sensor-hub was not
synthesized separately.

Assertions
----------

At the end of each module (``ifndef SYNTHESIS``): on the port, a raised ``arvalid``, ``awvalid``
or ``wvalid`` stays with its payload until taken, and ``r_ready``/``b_ready`` are 1;
``od_biu_rd``: credit count within the limit, no acceptance without a credit, R only with reads
outstanding, with a read ID and ``rlast``, one load at a time (no grant while a load is in
flight, a load response only for it), the load request held until granted, the three grants
exclusive, a debug read aligned to its size; ``od_biu_wr``: credit count within the limit, the
store count ``crd`` or ``crd - 1``, the table's valid bits, pointers and count agree, no grant
without a credit, the store and debug grants exclusive, a store B only with stores outstanding,
a debug B only with a debug write outstanding, B only with the two write IDs, store byte enables
a byte, halfword or word, the debug write's byte enables exactly its address and size, the store
request held until granted; ``od_biu``: no debug grant while one is in flight, a debug response
only for it, the two sides' debug grants and responses exclusive. The debug request's hold rule
is asserted in ``od_dbg_access``, not here.
``od_fifo`` adds its own FIFO assertions.

Integration
-----------

``od_dsp_top`` holds ``u_biu`` (``od_biu`` with ``axim_req_t``/``axim_rsp_t``): the line-request
port to ``od_core``'s ``line_req_o``/``line_req_ready_i``/``line_rsp_i``, the load and store ports
to ``od_core``'s BIU ports (passed through to ``od_lsu``), the AXI port to ``axim_req_o`` /
``axim_rsp_i``, and ``wr_err_o``/``wr_err_addr_o`` to ``u_irq.bus_err_i``/``bus_err_addr_i`` (the
top's ``bus_err_o`` is ``u_irq.bus_err_o``), and the debug port to ``u_dbg``'s BIU port
(``dbg_req_i``/``dbg_gnt_o``/``dbg_rsp_o`` with ``od_dbg_pkg``'s structs). ``rtl/biu/biu.f``
comes after ``rtl/debug/debug.f`` and before ``rtl/lsu/lsu.f`` in ``rtl/od_dsp.f`` (the LSU's type
parameters default to the ``od_biu_pkg`` structs).

Verification
------------

``dv/unit/biu``; ``run.sh`` builds ``od_biu_tb`` with Verilator (``--binary --timing --assert``,
random initial state through ``--x-initial unique`` and ``+verilator+rand+reset+2``) in four
configurations -- npu-control (4 reads, 4 writes), sensor-hub (2, 2) and two legal ones with
(1, 1) and (3, 3), the last with table pointers that wrap before a power of two -- runs every
test of ``+list`` in each and ends with ``N passed, N failed``; it exits nonzero on any failure,
a failed build included. Build output goes to ``build/unittb/biu`` (``OD_UNIT_BUILD`` moves it).
The classes (one per file), written from this page:

* ``od_biu_slave``: AXI4 slave memory model: random ready on AR, AW and W, random latency per
  transaction, read responses in order per ID and interleaved at random between the three read
  IDs, B in write order per ID and interleaved at random between the store and debug IDs; two
  error windows (SLVERR and DECERR, nothing written) and random SLVERR
  injection on reads and writes (an injected write error still writes); a write takes effect when
  its B is taken. It checks the master's protocol (valid and payload held until taken,
  single-beat INCR, IDs, sizes, alignment, attributes, strobes exactly the addressed bytes) and
  the transactions in flight on the bus against the credit limits.
* ``od_biu_fetch``: the fetch requester: at most the configured number of lines outstanding
  (unbounded in the throughput test), requests changed or withdrawn while not accepted, every
  response checked in order (address seen by the slave, ``err``, the line's data); no fetch
  request accepted while a load asks.
* ``od_biu_lsu``: a random program of loads, stores and FENCEs to a data window with a few hot
  words (overlaps), error windows and all sizes and offsets. Stores go through a model of the
  store buffer whose head drives ``st_req_i``; the program-order reference memory takes each
  store as it enters. A load waits, as the LSU does, until neither the buffer model nor
  ``ld_overlap_o`` shows an overlap (decided a cycle before its request), and its bytes are
  compared with the reference. Every cycle ``ld_overlap_o`` and ``wr_idle_o`` are compared with
  the exact in-flight rule above, and each AW/W pair with the granted store of the same order.
* ``od_biu_err_model``: the error report of the Errors section (pulse and address, one cycle
  after each B with an error), compared every cycle; the capture is the interrupt controller's
  and is checked by its testbench.
* ``od_biu_dbg``: the debug requester (``od_dbg_access``'s side): one random read or write at a
  time (byte, halfword, word; a window only it writes, the instruction window, the error
  windows), held until granted; abandoned at random with a hold of one to four cycles (a debug
  reset alone). It checks the Debug port section: no grant in the first cycle (counted from the
  cycle after an abandoned access's response), none while an abandoned access is on the bus, an
  aged read never passed by an accepted fetch request and an aged write never passed by a store
  grant, the AXI transaction the slave saw (address, size, data, strobes; ID and attributes are
  checked by the slave), ``dbg_rsp_o`` exactly in the cycle after each debug R or B and in no
  other cycle, its ``err`` from the slave's answer, and a read's bytes against its own reference
  memory. The response of an abandoned access is counted and dropped.
* ``od_biu_test``: the cycle loop, the read-credit check at the request ports (accepted and not
  answered on R at most ``Cfg.axim_rd_outstanding``), reset pulses under traffic, the drain at the
  end and the measurements.

Tests: ``mix_a``, ``mix_b``, ``backpressure`` (ready 15%), ``fetch_only``, ``data_only``,
``overlap_dense``, ``error_dense``, ``long_latency`` (20 to 80 cycles), ``reset_traffic``,
``debug_mix`` (dense debug traffic with dense core traffic), ``debug_abandon`` (debug resets
alone) (20,000 cycles each; every one of them but the measurements carries debug traffic), and
the measurements ``perf_fetch``, ``perf_store`` (rate with ``L = 1``, within 0.01 of
``min(1, credits / 3)``), ``perf_load`` (every load's latency exactly ``L + 2``) and
``perf_debug`` (every debug access's latency exactly ``L + 3`` on an idle bus). Each test names
the events it must produce (credits exhausted on both sides, loads waiting on an overlap in the
buffer and in flight, reordered read responses, W before AW and AW before W, each error kind,
resets; for the debug port: reads and writes with and without errors, an aged debug request
granted over a waiting fetch and over a waiting store, a debug read waiting behind a load, a
debug R passing core reads and a debug B passing store Bs, abandoned accesses, their responses
and a new request waiting for one) and fails without them; back-to-back write errors are
counted. Last run: 60 passed, 0 failed (15 tests in each of the four configurations).

Not covered here: ``od_dbg_access`` itself (its own testbench, ``dv/unit/debug``, has a model of
this port) and the debug path through ``od_dsp_top`` (top-level debug tests); the LSU side of the
protocol (the overlap decision, the E2 hold, the load access
fault) is verified with the pipeline at the top level, where the AXI slave agent answers the
master port; the AXI protocol beyond what a single-beat master uses (bursts, exclusive accesses);
timing.

Instruction cache fill port
---------------------------

The fetch port is shared by fetch's uncached line reads and the instruction cache's fill port
through ``od_icache_port`` in ``od_dsp_top`` (doc/icache.rst, Integration in od_dsp_top): with
the cache disabled every fetch read is the single beat above, with the first release's timing;
the cache issues line fills (``burst = 1``) and single reads of its own bypass path.

* Request ``od_pkg::od_line_req_t`` gains ``burst``: ``valid``, ``addr[31:3]``, ``burst``.
  ``burst = 0`` is the fetch line read of this page. ``burst = 1`` is a line fill: ``araddr = {addr, 000}`` (the
  critical fetch line), ``arlen = 3``, ``arsize = 3``, ``arburst = WRAP``, ``arcache = 1110``
  (write-through, read-allocate), ``arprot = 100``, ID 0.
* Response: ``line_rsp_o`` once per R beat (four for a burst), in issue order; ``err`` per beat.
* Credits: a burst takes one read credit for its four beats; ``rd_cnt`` falls with the R handshake
  that has ``rlast`` (the other beats of the burst do not free it). The credit rule, the priority of
  loads and debug reads and the starvation argument are unchanged (a burst holds its credit for
  ``L + 5`` cycles with back-to-back beats).
* Assertions: ``rlast`` only on the fourth beat of a burst and on every single read; every fetch
  beat has ID 0. The read-side properties (``dv/formal/biu/od_biu_rd_props.sv``) count a fetch
  read as outstanding until its ``rlast`` beat and require ``rlast`` on every load and debug beat;
  a fetch beat may come without it (a line fill).
