Bus interface unit
==================

This page is the specification and microarchitecture of ``rtl/biu``: the bus interface unit
``od_biu``, the AXI4 master of the core complex, with its read side ``od_biu_rd`` and its write
side ``od_biu_wr``. ``rtl/biu/od_biu_pkg.sv`` holds the data-side structs, the AXI IDs and
attributes; ``rtl/biu/biu.f`` lists the files (the package first). The fetch side of the
line-request interface is on the fetch page, the load-store side on the load-store unit page.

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
* Outstanding counts are credit counters. Every AXI valid and payload comes from a register;
  ``r_ready`` and ``b_ready`` are always set.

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
===============  =======  ==========  =====  =======================  ========  ========

All bursts are INCR, ``lock`` and ``qos`` are 0. Data accesses are device non-bufferable, so the
B response of a store comes from its destination and a write error reaches the core; fetch reads
are normal non-cacheable. AxPROT is unprivileged, secure, data or instruction (the BIU does not
see the privilege mode).

* Fetch: ``araddr = {line address, 000}``; the line is the R beat's 64 bits.
* Load: ``araddr`` is the byte address (naturally aligned: misaligned loads fault in the LSU
  before they reach the BIU), ``arsize`` the access size; the loaded bytes are in their byte
  lanes of the beat, and the LSU selects the word by address bit 2 as for an ITCM line.
* Store: a store-buffer entry holds a word address, four byte enables (one byte, an aligned
  halfword or the whole word) and the data in its lanes. ``awaddr`` is the word address plus the
  offset of the first enabled byte, ``awsize`` 0, 1 or 2 by the number of enabled bytes; the W
  beat carries the word in both halves of the data bus and the byte enables in the half that
  address bit 2 selects (``wstrb`` is exactly the addressed bytes); ``wlast`` is 1.

Reads of the two kinds use different IDs, so the slave may answer them in either order and
neither waits for the other; each kind is in order by itself (one ID each). All writes use one
ID, so their B responses arrive in issue order: the BIU knows the address of every B without
storing an ID.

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

``wr_idle_o``: no write in flight (granted and not answered), a register compare. FENCE and
FENCE.I wait for an empty store buffer and ``wr_idle_o``.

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

Credits
-------

Read credits: ``rd_cnt`` counts reads accepted at the two request ports whose R beat has not been
taken; a request is accepted only while ``rd_cnt < Cfg.axim_rd_outstanding``. The count rises
with the acceptance and falls with the R handshake; the freed credit is usable from the next
cycle. The reads waiting in the AR stage count, so the bus never carries more than the limit.

Write credits: a table of ``Cfg.axim_wr_outstanding`` entries (word address and byte enables of
each write granted and not answered), written at the tail on a grant, freed at the head on a B
handshake; its count is the credit counter. The same table answers ``ld_overlap_o`` (a compare of
every valid entry with the load's word address and byte enables), gives ``wr_idle_o`` (count 0)
and the address of each B response (the head).

Errors
------

Read errors (``rresp`` SLVERR or DECERR) are returned with the response: ``line_rsp_o.err`` or
``ld_rsp_o.err``, precise (instruction access fault when the faulting instruction would commit;
load access fault in E2 with ``mtval`` = the load address).

Write errors (``bresp`` SLVERR or DECERR) are imprecise: the store has left the pipeline long
ago. The BIU reports each one for one cycle on ``wr_err_o`` with ``wr_err_addr_o`` (the write's
``awaddr``) in the cycle after the B handshake; both are registers. It keeps no sticky state:
the one capture of the design is the interrupt controller's (``u_irq.bus_err_i`` and
``bus_err_addr_i`` take the pulse and address; interrupt controller page, Bus-error capture:
pending, overflow and the first address in ``BERRST``/``BERRADDR``, cleared by software, the
pending bit being the bus-error source and the top level's ``bus_err_o``). So every error is
written once, into that capture, and software clears it in one place.

od_biu ports
------------

Parameters: ``Cfg`` (``od_pkg::od_cfg_t``; uses ``axim_rd_outstanding`` and
``axim_wr_outstanding``, each checked to be 1 to 8), ``axi_req_t``/``axi_rsp_t``
(``od_axi_pkg::mst_req_t``/``mst_rsp_t``; 64-bit data and 32-bit addresses checked, ID width at
least 2 bits), ``line_req_t``/``line_rsp_t`` (``od_pkg``), ``ld_req_t``, ``ld_rsp_t``,
``st_req_t`` (``od_biu_pkg``).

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
``wr_idle_o``          out   ``logic``         no write in flight (registered)
``wr_err_o``           out   ``logic``         one cycle per write error response
``wr_err_addr_o``      out   ``logic [31:0]``  its address (with ``wr_err_o``)
``axi_req_o``          out   ``axi_req_t``     AW, W, AR, ``b_ready``, ``r_ready``
``axi_rsp_i``          in    ``axi_rsp_t``     ``aw_ready``, ``w_ready``, B, ``ar_ready``, R
=====================  ====  ================  =================================================

Microarchitecture
-----------------

``od_biu`` instantiates ``u_rd`` (``od_biu_rd``) and ``u_wr`` (``od_biu_wr``); each drives its
own channels of an ``axi_req_t`` and the top merges them.

``od_biu_rd``:

* Request select: the load's entry (load bit, byte address, size) or the fetch entry (line
  address, size 3), a 2:1 multiplexer in front of the AR stage.
* AR stage: ``od_fifo`` of two entries (not fall-through). Its ``in_ready`` (not full) and
  ``out_valid`` (not empty) are registers, so the request side's ready and AR valid never depend on
  the other side's handshake of the same cycle, and with ``ar_ready`` high every cycle one read per
  cycle passes. ``arvalid`` and the AR payload are the FIFO head (a 2:1 multiplexer on the read
  pointer), the ID and attributes a 2:1 select on its load bit.
* R stage: ``r_ready`` = 1; the beat is registered (valid reset, data, error bit and "this is the
  load ID" written with an enable) and drives ``line_rsp_o`` or ``ld_rsp_o`` in the next cycle.
* ``rd_cnt`` (credit counter, reset) and ``ld_busy`` (a load granted and not yet answered).

``od_biu_wr``:

* A grant pushes the AW entry (byte address and size from the byte enables), the W entry (word
  and strobes) and the table entry in the same cycle. AW and W have a two-entry FIFO each, so the
  slave may take them in either order and at different times.
* Write table: ``Cfg.axim_wr_outstanding`` entries of word address and byte enables with a valid
  bit each, head and tail pointers that wrap by compare (the count need not be a power of two)
  and the count. The overlap lookup compares every valid entry with the load in parallel.
* B: ``b_ready`` = 1; a handshake frees the head; with an error the head's address and a pulse are
  registered (``wr_err_o``, ``wr_err_addr_o``), to the interrupt controller's capture.

Reset: every valid, pointer, count and status bit is reset; FIFO storage and data registers are
written with an enable and not reset. In reset every AXI valid is low.

Latency and throughput
----------------------

``L`` is the slave's latency: from the AR handshake to the R handshake, or from the later of the
AW and W handshakes to the B handshake (at least 1).

* Request taken in cycle ``t`` (ready or grant): AR, or AW and W, valid from ``t + 1``.
* R in cycle ``t``: ``line_rsp_o`` or ``ld_rsp_o`` in ``t + 1``; the credit is free in ``t + 1``.
* B in cycle ``t``: credit and table entry free in ``t + 1``, ``wr_err_o`` in ``t + 1``, the
  interrupt controller's capture registers (``BERRST``, ``BERRADDR``, ``bus_err_o``) in ``t + 2``.
* Throughput with a slave that is always ready: ``min(1, credits / (L + 2))`` fetch lines or
  stores per cycle (a credit comes back ``L + 2`` cycles after it was taken): one per cycle in
  npu-control for ``L <= 2``; 2/3 per cycle in sensor-hub for ``L = 1``.
* A load granted at once: response ``L + 2`` cycles after the request. In the pipeline an AXI
  load stays ``L + 4`` cycles in E2 (one cycle for the overlap decision, then the request, the AR
  register and the R register).
* A store: posted at the grant; it holds a write credit for ``L + 2`` cycles or more.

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
LSU's request register.

Assertions
----------

At the end of each module (``ifndef SYNTHESIS``): on the port, a raised ``arvalid``, ``awvalid``
or ``wvalid`` stays with its payload until taken, and ``r_ready``/``b_ready`` are 1;
``od_biu_rd``: credit count within the limit, no acceptance without a credit, R only with reads
outstanding, with a read ID and ``rlast``, one load at a time (no grant while a load is in
flight, a load response only for it), the load request held until granted, the two grants
exclusive; ``od_biu_wr``: credit count within the limit, the table's valid bits, pointers and
count agree, no grant without a credit, B only with writes outstanding and with the write ID,
store byte enables a byte, halfword or word, the store request held until granted. ``od_fifo``
adds its own FIFO assertions.

Integration
-----------

``od_dsp_top`` holds ``u_biu`` (``od_biu`` with ``axim_req_t``/``axim_rsp_t``): the line-request
port to ``od_core``'s ``line_req_o``/``line_req_ready_i``/``line_rsp_i``, the load and store ports
to ``od_core``'s BIU ports (passed through to ``od_lsu``), the AXI port to ``axim_req_o`` /
``axim_rsp_i``, and ``wr_err_o``/``wr_err_addr_o`` to ``u_irq.bus_err_i``/``bus_err_addr_i`` (the
top's ``bus_err_o`` is ``u_irq.bus_err_o``). ``rtl/biu/biu.f`` comes before ``rtl/lsu/lsu.f`` in
``rtl/od_dsp.f`` (the LSU's type parameters default to the ``od_biu_pkg`` structs).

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
  transaction, read responses in order per ID and interleaved at random between the two read
  IDs, B in write order; two error windows (SLVERR and DECERR, nothing written) and random SLVERR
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
* ``od_biu_test``: the cycle loop, the read-credit check at the request ports (accepted and not
  answered on R at most ``Cfg.axim_rd_outstanding``), reset pulses under traffic, the drain at the
  end and the measurements.

Tests: ``mix_a``, ``mix_b``, ``backpressure`` (ready 15%), ``fetch_only``, ``data_only``,
``overlap_dense``, ``error_dense``, ``long_latency`` (20 to 80 cycles), ``reset_traffic`` (20,000
cycles each), and the measurements ``perf_fetch``, ``perf_store`` (rate with ``L = 1``, within
0.01 of ``min(1, credits / 3)``) and ``perf_load`` (every load's latency exactly ``L + 2``). Each
test names the events it must produce (credits exhausted on both sides, loads waiting on an
overlap in the buffer and in flight, reordered read responses, W before AW and AW before W, each
error kind, resets) and fails without them; back-to-back write errors are counted.

Not covered here: the LSU side of the protocol (the overlap decision, the E2 hold, the load access
fault) is verified with the pipeline at the top level, where the AXI slave agent answers the
master port; the AXI protocol beyond what a single-beat master uses (bursts, exclusive accesses);
timing.
