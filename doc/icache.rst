Instruction cache
=================

This page is the specification and microarchitecture of ``rtl/icache``: the instruction cache
``od_icache`` with its arrays (``od_icache_arrays``), its line-fill buffers and bus side
(``od_icache_fill``), its request queue and lookup control (``od_icache_ctrl``) and its registers
(``od_icache_regs``), and ``od_icache_port``, which shares the BIU's fetch port between the cache
and fetch's uncached reads in ``od_dsp_top``. ``rtl/icache/icache.f`` lists the files. The cache sits between the fetch
unit's line-request interface (doc/fetch.rst) and the fetch port of the BIU (doc/biu.rst); ITCM
fetches never reach it. Types are in ``rtl/pkg/od_pkg.sv``.

The cache runs in ``od_dsp_top`` in both shipped configurations (section Integration in
od_dsp_top). Its reset state is disabled (``odicctl.EN`` = 0): every fetch outside the ITCM is then
an uncached read with the first release's timing. What is not built is listed in section
Integration in od_dsp_top and in doc/known_issues.rst (Features not built).

Summary
-------

* Two ways, 32-byte lines (four 64-bit fetch lines, one AXI burst): 16 KB in npu-control, 4 KB in
  sensor-hub (``Cfg.icache_bytes``, ``Cfg.icache_ways``, checked at elaboration).
* A hit has the ITCM's timing: the request of F1 reads the tags and both ways' data in F1, the way
  is selected in F2 and the line is written to the fetch queue at the end of F2, one 64-bit line
  per cycle. A request at the last halfword of a fetch line reads the line pair (that line and the
  next) in the same cycle: the data arrays are interleaved by fetch line and the tag arrays by set,
  so the 3-cycle mispredict penalty and the 0-bubble predicted-taken branch hold on hits.
* A miss issues one wrapping 4-beat AXI burst, critical beat first. Fetch is served from the
  line-fill buffer as the beats arrive; the line is written into its way when it is complete. The
  cost of a miss is ``L + 3`` cycles over a hit (``L``: the slave's AR-to-first-R latency).
* Two line-fill buffers: a redirect away from a miss does not wait for its burst; the next miss
  issues at once (within the BIU's read credits) and the old line still fills.
* Next-line prefetch of one line under a control bit (``odicctl.PFEN``), decided with its
  demand miss into the second buffer; a miss that follows before one of the two lines is complete
  and written waits for a buffer.
* Replacement: one LRU bit per set among the ways the allocation mask allows and the lock mask
  does not lock. A locked way is never replaced and survives FENCE.I and invalidate-all.
* Maintenance through machine CSRs 0x7C8 to 0x7CD: control (enable, prefetch, parity check,
  allocation and lock masks), invalidate all unlocked lines, invalidate the line of an address,
  prefetch the line of an address (non-blocking), the non-cacheable window (base, mask).
* Parity per 32 data bits and per tag; a parity error on a lookup is a miss (the line is
  invalidated and fetched again), counted, recorded and reported to the ECC status as a corrected
  event; injectable.
* A refill beat with an error response makes its fetch line a fault line; the line is not
  allocated; an instruction from it takes a precise instruction access fault at commit.
* Debug: tag and data inspection through the APB without changing any cache state; a debug write
  through the BIU invalidates the matching line.
* Events: hits, misses, miss cycles and prefetches (``mhpmcounter10`` to ``mhpmcounter13``).
* Reset state: disabled (``odicctl.EN`` = 0). In ``od_dsp_top`` a fetch with the cache disabled
  or in the non-cacheable window does not enter the unit: fetch sends it to the BIU as an
  uncached single-beat read with the first release's timing (section Integration in od_dsp_top).

Organization and address split
------------------------------

``Sets = icache_bytes / (2 * 32)``; ``IdxW = log2(Sets)``; ``TagW = 27 - IdxW``.

==============  =========  =====  ==============  =============  ===============  =============
configuration   size       sets   tag             set index      fetch line       halfword
==============  =========  =====  ==============  =============  ===============  =============
npu-control     16 KB      256    ``[31:13]`` 19  ``[12:5]`` 8   ``[4:3]``        ``[2:1]``
sensor-hub      4 KB       64     ``[31:11]`` 21  ``[10:5]`` 6   ``[4:3]``        ``[2:1]``
==============  =========  =====  ==============  =============  ===============  =============

``Cfg.icache_bytes`` must be a power of two from 2 KB to 64 KB and ``Cfg.icache_ways`` 2
(``od_cfg_check`` and ``od_icache`` check both). The line size (32 bytes) and the fetch-line
width (64 bits) are fixed.

Arrays
------

All arrays are one-port synchronous RAMs behind ``od_ram_1p`` (doc/common.rst): the wrapper keeps
an array of at most 4,096 bits in flops and maps a larger one onto ASAP7 macros (with
``OD_ASAP7_MACROS``). Valid and LRU bits are flops (reset), so that invalidate-all takes one cycle.

* Tag arrays: four, one per way and *set bank* (bit 0 of the set index). Word: ``{parity, tag}``,
  ``Sets/2`` words of ``TagW + 1`` bits: 128 x 20 (2,560 bits, flops) in npu-control, 32 x 22 (704
  bits, flops) in sensor-hub. A lookup reads both set banks: the bank of the request's set reads
  that set, the other bank reads the next set (``set + 1``), so the tags of the next line come with
  every lookup (line pairs that cross a line, next-line prefetch).
* Data arrays: four, one per way and *data bank* (address bit 3: even and odd fetch lines). Word:
  ``{p1, p0, data[63:0]}`` (``pk`` the parity of 32-bit word ``k``), ``2 * Sets`` words of 66
  bits, address ``{set, addr[4]}``: 512 x 66 (33,792 bits, macros) in npu-control, 128 x 66
  (8,448 bits, macros) in sensor-hub. A fetch line and its successor are always in different
  data banks; when the fetch line is the last of its line (``addr[4:3] = 3``) the successor is
  fetch line 0 of the next set, which the even bank reads at ``{set + 1, 0}``.
* Valid: ``2 * Sets`` flops (way, set), reset 0. LRU: ``Sets`` flops, reset 0: ``lru[s]`` is the
  way to replace next when both ways are candidates.

The macro each data array maps onto is the wrapper's choice (smallest footprint); the figure
is in doc/timing.rst (``make synth-unit UNIT=od_icache``).

Parity: ``p = ^bits`` (even parity: the stored bits and ``p`` XOR to 0), over the 32 bits of
each data word and over the ``TagW`` tag bits (valid bits are flops and are not covered). It is
written with every fill and checked on every lookup while ``odicctl.PCHK`` is set (reset 1).

Interfaces
----------

Fetch side (the line-request interface of doc/fetch.rst, with the pair and kill of this
release), ``od_pkg::od_ic_req_t`` and ``od_ic_rsp_t``:

=====================  ====  ==================  =================================================
port                   dir   type                meaning
=====================  ====  ==================  =================================================
``req_i``              in    ``od_ic_req_t``     F1 request: ``valid``, line ``addr[31:3]``,
                                                 ``pair`` (the next fetch line as well)
``req_ready_o``        out   ``logic``           always 1 (the queue has room for every request
                                                 fetch may have outstanding; a register)
``kill_i``             in    ``logic``           fetch's ``kill_f2``: every request accepted
                                                 before this cycle is discarded (no response
                                                 after this cycle); a request of this cycle
                                                 is kept
``rsp_o``              out   ``od_ic_rsp_t``     in request order: ``valid``, ``data``, ``err``,
                                                 and for a pair ``data2``, ``err2``; one per
                                                 request, at least one cycle after it
=====================  ====  ==================  =================================================

BIU side (the fetch port of doc/biu.rst), ``od_pkg::od_line_req_t`` (with its ``burst`` bit) and ``od_line_rsp_t``:

=====================  ====  ==================  =================================================
``fill_req_o``         out   ``od_line_req_t``   ``valid``, ``addr[31:3]`` (the critical fetch
                                                 line), ``burst`` (1: 4-beat wrapping line fill;
                                                 0: one 64-bit beat); a function of registers
                                                 and of ``kill_i`` (``valid`` of a single read);
                                                 a burst is held until taken; a single read not
                                                 yet taken may give the port to a burst in any
                                                 cycle and is shown again after it, and is
                                                 withdrawn only in a kill cycle, as the
                                                 line-request interface allows
``fill_ready_i``       in    ``logic``           the BIU takes the request (registered state)
``fill_rsp_i``         in    ``od_line_rsp_t``   one per beat, in issue order: ``valid``,
                                                 ``data``, ``err`` (SLVERR or DECERR)
=====================  ====  ==================  =================================================

Other ports: ``fencei_i`` (a FENCE.I commits; pulse), ``csr_rd_i``/``csr_rd_o`` and ``csr_wr_i``
(the CSR bus of ``od_pkg``, machine CSRs 0x7C8 to 0x7CD), ``reg_req_i`` with
``reg_mapped_o`` and ``reg_rdata_o`` (core-local registers 0x3200 to 0x32FF: the interrupt
controller's register request; ``reg_req_i.addr`` is the full address, ``Cfg.periph_base`` +
0x3200 + offset; the decode and the read data are combinational in the request's cycle and
registered by ``od_irq_regs``), ``dbg_rd_i``/``dbg_rd_o`` (inspection), ``dbg_wr_i`` with
``dbg_wr_cl_i`` (the BIU grants a debug write in this cycle, its line), ``perr_o`` (one cycle per
parity event, to ``od_tcm_ecc``; section Parity errors), ``evt_o`` (hit, miss, miss cycle,
prefetch; one bit each per cycle), ``route_en_o`` and ``route_nc_o`` (``odicctl.EN`` and the
non-cacheable window, registers, for fetch's class of a line). ``dbg_rd_i`` drives the slot
select and the RAM address in its own cycle: it comes from registers at its source. ``dbg_wr_i``
and ``dbg_wr_cl_i`` only enter a register of the unit, the debug-write *command*
(``dbg_inval_q``, ``dbg_inval_cl_q``): a write granted in cycle ``g`` is the command of ``g + 1``,
which drives the slot select, the RAM address and the fill buffers' line compares in its cycle
(section Debug). No path runs from a port of the unit to ``rsp_o``, ``evt_o`` or ``perr_o``
through the debug write.

Request queue and lookup
------------------------

Every accepted request enters the *request queue* (``Cfg.axim_rd_outstanding`` entries: fetch
never has more cached requests in it) and leaves it with its response, in order; a kill removes
every request accepted before it in the kill cycle. An entry holds the line address, the pair
bit, its class and its state:

* class *bypass* (the cache is disabled, or the address is in the non-cacheable window) or
  *cached*, decided at acceptance (section Non-cacheable window and bypass) and stored with the
  entry;
* state ``NEW`` (needs a lookup), ``LOOK`` (its lookup was read this cycle's previous cycle: the
  result is on the RAM outputs), ``WAIT`` (a part is in a fill buffer, beats pending), bypass
  ``ISSUED`` (its single reads are on the bus).

One lookup per cycle (stage L1, the RAM read, in the cycle of the request for a new request;
stage L2, the compare, in the next). The L1 read slot goes, in priority order, to:

1. a debug inspection read, a fill write of a complete fill buffer that has waited eight cycles
   (below), a maintenance operation (invalidate line by a CSR write, then by a debug write, then
   the prefetch probe), in this order: each takes the slot in the cycle its command arrives,
   one that finds the slot taken waits for the next cycle;
2. the entry that can answer in the next cycle: the queue head when it is ``NEW``, else the entry
   after the head when the head answers in this cycle (from a fill buffer, a bypass beat, or
   ``LOOK``, which is assumed to hit); a new request of this cycle when the queue is empty or
   holds only a head that answers in this cycle;
3. a fill write of a complete fill buffer.

An entry that lost its slot stays ``NEW``; one whose lookup result finds it not at the head is
``NEW`` again. The L1 address is a multiplexer with registered selects: the request address of
fetch's F1 (late, like the ITCM's), or a registered address.

Head evaluation (every cycle, combinational on registered state, the RAM outputs and the arriving
beat). A *part* is a fetch line of the head (one, or two for a pair). A part is *available* when
a fill buffer holds its line and its beat (or the beat arrives in this cycle), or when the head is
``LOOK`` and the part hits (valid way, tag equal, tag parity good, data parity good). The head
answers when all its parts are available (a cached pair may take one part from a fill buffer and
the other from the arrays). Otherwise, for a head ``LOOK``:

* the first part (line ``L`` before ``L + 1``) that is in no fill buffer and misses is a *miss*: a
  fill buffer is allocated when one is free and the fill request is registered (``burst``,
  critical fetch line = the part); at most one miss per cycle;
* the head becomes ``WAIT`` when every part that is not available is in a fill buffer (the one just
  allocated included) and no part is to come from the arrays; otherwise it is ``NEW`` and looks up
  again in the next cycle (a pair with one part in the arrays and one waiting for a beat looks up
  every cycle until both are available in the same cycle).

A head ``WAIT`` needs no lookup: it answers when the beats of its parts have arrived.

Hit timing: a request accepted in cycle ``t`` with the queue empty reads in ``t`` and answers in
``t + 1`` (fetch's F2), and a stream of hits answers one line per cycle. A lookup slot taken by
priority 1 costs the request one cycle.

Response data: a 3:1 multiplexer per part (way 0 array, way 1 array, fill buffer) and the
arriving beat; ``err`` is the fill buffer's fault bit of that beat (0 from the arrays).

LRU: every response from the arrays sets ``lru[s]`` of each hitting part's set to the other way.

Miss sequence
-------------

Cycle by cycle, ``L`` the slave's latency from the AR handshake to the R handshake of the first
beat, the BIU idle with a credit free, ``ar_ready`` high:

==========  ===============================================================================
cycle       event
==========  ===============================================================================
0           F1: fetch's request accepted, L1 read (the queue is empty)
1           L2: miss; fill buffer allocated; fill request registered (``burst``, critical line)
2           ``fill_req_o`` valid, taken by the BIU (``fill_ready_i``)
3           AR valid and taken (the BIU's AR stage)
3 + L       R handshake of the critical beat
4 + L       the BIU's R register: ``fill_rsp_i``; the beat is written into the fill buffer and
            answers the head in the same cycle: the line is written to the fetch queue
5 + L ...   the other three beats, one per cycle when the slave sends them back to back; a
            request waiting for one of them answers in the cycle it arrives
==========  ===============================================================================

A hit's line is written in cycle 1, a miss's in cycle ``4 + L``: the fixed part of the miss cost is
3 cycles, **miss cost = L + 3 cycles**. With a busy bus the cost grows by the wait for a read
credit and for earlier beats of the same ID (every fetch-port read uses ID 0 and is answered in
order). The figure is measured by the top-level cache tests of doc/testplan.rst (run state:
doc/known_issues.rst).

Line-fill buffers
-----------------

Two fill buffers (``NumLfb = 2`` in both configurations). Each holds: busy, line address
``[31:5]``, four beat-valid bits, four fault bits, four 64-bit words, ``noalloc`` and
``prefetch``. Beats are written in their fetch-line position: beat ``j`` of a burst with
critical line ``c`` is fetch line ``(c + j) mod 4``.

* Bus order: an *issue FIFO* of ``Cfg.axim_rd_outstanding`` entries records every fill request the
  BIU took (burst with its buffer, or a single beat with its live bit). Beats go to the FIFO head;
  a burst's entry pops after its fourth beat, a single's after its beat.
* A buffer is *complete* after its fourth beat. A complete buffer without ``noalloc`` and without a
  fault bit is written into the arrays: two write cycles, each taking the L1 slot of the arrays
  (priority 3, in a cycle no lookup needs; raised to priority 1 after eight cycles of waiting, so
  a stream of lookups cannot hold a buffer forever): the first writes fetch lines 0
  and 1 (both data banks) and the tag, and clears the victim's valid bit; the second writes fetch
  lines 2 and 3, sets the valid bit and ``lru[s]`` to the other way. The victim is chosen at the
  first write (below). A buffer with ``noalloc`` or a fault bit is not written.
* A buffer is freed when it is complete, written (or not to be written) and it holds no part of the
  queue head. While it lives, requests for its line are answered from it.
* A redirect (``kill_i``) empties the queue; the fill buffers keep filling and are written as
  above. A new miss takes the other buffer; with both busy it waits for one to be freed.
* Invalidate-all, FENCE.I, and an invalidate of the line (maintenance or debug write) set
  ``noalloc`` in the buffers they cover, so a fill that started before them never writes old
  code after them. A buffer with ``noalloc`` no longer answers lookups either (it is
  freed when complete); a request for its line misses and takes another buffer, and a head that
  waited on it looks up again. An invalidate of the line acts on a buffer from the cycle its
  command arrives until its compare cycle, whatever takes the L1 slot first: a buffer holding
  the line answers nothing in those cycles and gets ``noalloc`` at the end of the first of them,
  and a buffer allocated for the line in those cycles gets it in the next.

Next-line prefetch
------------------

With ``odicctl.PFEN`` set, a demand miss of line ``X`` (a burst issued for a cached part) also
issues a burst for line ``X + 1`` (critical fetch line 0, ``prefetch`` set) in the next cycle when
all of these hold: ``X + 1`` missed in the same lookup (the other set bank's tags; a tag whose
parity fails counts as missing only with ``odicctl.PCHK`` set, and its line is cleared: section
Parity errors), no fill buffer holds it, a second buffer is free, ``X + 1`` is in the same 4 KB
page as ``X``, is not in the non-cacheable window, a way is a candidate, and no ``odicpf``
prefetch is pending (below). A prefetch answers no request: its line is written into the arrays
when complete. It is counted as a prefetch event when its burst is registered.

The decision is made in the miss's L2 cycle only, from that lookup's tags and registered state;
a prefetch whose conditions do not all hold then is not issued later. With two fill buffers,
"no fill buffer holds ``X + 1``, a second buffer is free" is "no fill buffer is busy" in that
cycle (a buffer freed in that cycle is still busy, as for the demand miss): the demand miss takes
buffer 0 and the prefetch buffer 1, both in that cycle, so no later request can take the
prefetch's buffer, and a request for ``X + 1`` finds it in its buffer and does not miss. The
burst is registered in the cycle the BIU takes the demand burst (the fill request holds one
burst, held until taken: Interfaces): in the next cycle when the BIU takes the demand burst
there, as in the miss sequence (``fill_req_o`` valid with the prefetch two cycles after the
miss's L2 cycle), else in the cycle it does, so the prefetch burst follows the demand burst
directly and no other request comes between them.

``odicpf`` and the next-line prefetch: a next-line prefetch is not decided while an ``odicpf`` is
pending, from ``w + 1`` (its command register, section Maintenance operations) until its burst is
taken by the BIU or its probe found nothing to do (the span in which ``odicctl.PFBUSY`` reads 1
for it): the explicit prefetch keeps its claim on the second buffer and is not delayed by a
speculative one. Conversely an ``odicpf`` whose probe compares after a next-line prefetch was
decided is done when a fill buffer holds its line (``X`` or ``X + 1``); otherwise it waits for a
free buffer as any ``odicpf`` does (section Maintenance operations) and its burst follows the
next-line burst. An ``odicpf`` never replaces a next-line prefetch (its buffer is allocated at
the decision). ``odicctl.PFBUSY`` also reads 1 from the cycle after the decision of a next-line
prefetch until the BIU takes its burst.

Replacement and locking
-----------------------

``odicctl.ALLOC`` (allocation mask, reset ``11``) and ``odicctl.LOCK`` (lock mask, reset ``00``).
The candidates of a fill are ``ALLOC & ~LOCK``:

* none: the line is not allocated (it is used from its fill buffer only);
* one way: that way;
* both: an invalid way of the set (way 0 first), else ``lru[s]``.

A locked way is never replaced, and invalidate-all and FENCE.I leave its lines valid. Hits in a
locked way are normal hits. Locking procedure: set ``ALLOC`` to the way to fill, run or prefetch
the code, wait until ``odicctl.PFBUSY`` and ``odicctl.FILLBUSY`` read 0 (no prefetch pending, no
fill buffer busy), then set that way's bit in ``LOCK`` and clear it in ``ALLOC``. The victim is
chosen at the fill write, so a fill still in flight when a way is locked goes to a candidate of
the new masks.

Maintenance operations and their order with fetch
-------------------------------------------------

Maintenance is done through machine CSRs, not custom instructions: CSR writes are already
serializing, reach every unit through the CSR write broadcast at W, need no decoder change, and
are reachable from the debugger's CSR window. Every committed write of ``odicctl``, ``odicinva``,
``odicinvl``, ``odicpf``, ``odicncb`` and ``odicncm`` refetches the next instruction (as a PMP
write does, doc/trap.rst): the younger instructions were fetched under the old cache state. CSR
instructions are base-ISA instructions and are not predicated; software that needs a conditional
maintenance operation branches around it (the brief's preferred route: machine CSRs).

The write is broadcast in cycle ``w`` (leaving W); the command register is set in ``w + 1``; the
refetch redirect reaches F1 in ``w + 1``.

* **Invalidate all unlocked** (``odicinva`` write; FENCE.I): in ``w + 1`` every valid bit of an
  unlocked way is cleared and every busy fill buffer gets ``noalloc``; a lookup read in ``w + 1``
  compares in ``w + 2`` against the cleared bits.
* **Invalidate the line of an address** (``odicinvl`` write, the value is the byte address): the
  L1 slot of ``w + 1`` reads both ways' tags of the set (priority 1; the refetched request looks
  up in ``w + 2``; both one cycle later for a debug read or a waiting fill write that takes
  ``w + 1`` first); in ``w + 2`` the valid bit of every way whose tag matches is cleared, locked
  ways included (the operation names the line explicitly). A fill buffer holding the line
  answers no request from ``w + 1`` and gets ``noalloc`` at the end of ``w + 1``, when the read
  is delayed as well (section Line-fill buffers).
* **Prefetch the line of an address** (``odicpf`` write): the probe reads the tags like an
  invalidate (``w + 1``); in ``w + 2`` a line that hits (valid, tag equal and, with
  ``odicctl.PCHK`` set, tag parity good: the tag compare of a lookup; a line whose tag parity fails
  is cleared, section Parity errors), or that a fill buffer holds, is done; otherwise, with a
  candidate way, a burst (critical fetch line = the address's) is registered in ``w + 2`` like a
  demand miss when a fill buffer is free (``fill_req_o`` valid in ``w + 3``), else as soon as one
  is free, without holding fetch. ``odicctl.PFBUSY`` reads 1 from the write until the burst is
  taken by the BIU or the probe found nothing to do. A second ``odicpf`` write while ``PFBUSY``
  replaces the pending address: the address of a prefetch that waits for a fill buffer. A prefetch
  burst already on ``fill_req_o`` is held until taken (Interfaces); a second address then follows
  it.

No fetch request is answered from state older than an operation: the operation's array access
takes the slot before the refetched request's lookup, the queue is emptied by the refetch, and a
fill buffer, which answers without a lookup slot, stops answering for the line of an invalidate
from the cycle its command arrives (``w + 1``), whatever takes the slot first.

Non-cacheable window and bypass
-------------------------------

``odicncb`` ``[31:5]`` base, ``[0]`` window enable (reset 0); ``odicncm`` ``[31:5]`` mask, a 1
compares that bit (reset 0). An address ``a`` is non-cacheable when
``odicncb[0] & (((a ^ odicncb) & odicncm & 0xFFFF_FFE0) == 0)``. A request is *bypass* when it is
non-cacheable or ``odicctl.EN`` is 0; the class is decided when the request is accepted, from its
address and the registers of that cycle (fetch's F1 compare on the same registers), and stored
with the entry. A later write of ``odicctl``, ``odicncb`` or ``odicncm`` does not change the class
of a queued entry: a CSR instruction's write refetches and so empties the queue, and a debugger's
write while the core is halted leaves the queued entries as they were accepted (the resume
redirect then empties the queue).

In ``od_dsp_top`` a bypass line does not reach the unit: fetch makes the same compare in F1 and
sends the line to the BIU directly (section Integration in od_dsp_top), with the first release's
timing. The unit's own bypass path below serves a request accepted while its class is bypass: in
the unit bench only. At the top level fetch sends the unit only lines that its F1 compare classes
as cached, and the unit classes them in the same cycle on the same registers, so no bypass entry
reaches its queue.

A bypass request is read from the BIU as one single-beat read per part (``burst = 0``) and answered
when its beats have arrived; its data never enters the arrays or a fill buffer. Bypass reads are
issued in request order as long as every older entry of the queue is bypass, so a stream of bypass
fetches keeps several reads in flight: the single read is taken by the BIU in the L2 cycle
(``t + 1``), one cycle later than fetch's direct uncached read (request to line write: ``L + 3``
cycles instead of ``L + 2``). Bypass reads the BIU took before a kill are answered by the BIU and
dropped.

Parity errors
-------------

A part whose hitting way has a tag parity error or a data parity error in either 32-bit word is a
miss: the valid bit of that way's line is cleared in the L2 cycle (locked ways included), the head
looks up again and the line is fetched from AXI into a candidate way (so a line of a locked way
with a parity error is refetched into an unlocked way, or used from its buffer when none is a
candidate). A tag parity error in a way that does not match clears that line too. The prefetch
tests apply the same rule to the tags they read while ``odicctl.PCHK`` is set: the ``odicpf`` probe
clears every valid line of the probed set whose tag parity fails in its compare cycle (``w + 2``,
whatever it decides), and the next-line test clears every such line of the set of ``X + 1`` when it
decides the prefetch (in the miss's L2 cycle); each is an event. A copy whose tag parity fails is
thus gone before the prefetched line is written (the victim is chosen at the fill write), and no
line is valid in two ways whatever ``PCHK`` does later. Each event (one per line and cycle; a
lookup has up to four lines: two of its set, and two of the next set for a pair across a line or a
next-line prefetch; a probe has up to two):

* pulses ``perr_o`` for one cycle: ``od_tcm_ecc`` sets ``ECCSTAT.CEP`` (the ECCCE interrupt source,
  doc/tcm.rst) as for a corrected TCM word. With several events in one cycle, the first pulses
  in that cycle and each further one in one of the next cycles, so ``perr_o`` is high as many
  cycles as there are events;
* increments ``ICPERRCNT`` (saturating 16 bits; all the events of a cycle in that cycle);
* is recorded in ``ICPREC``/``ICPRECADDR`` when the record is clear (of several events in one
  cycle: part ``A``'s before part ``B``'s, then the next line's, way 0 before way 1).

Injection: ``ICINJ.ARM`` arms a one-shot error: the next line written into the arrays is written
with the selected parity bit inverted (the tag's, or that of word ``ICINJ.WORD`` of fetch line
``ICINJ.LINE``); ``ARM`` clears with that write.

Refill errors
-------------

A beat with SLVERR or DECERR sets the fault bit of its fetch line in the fill buffer; the data is
kept as received. A request for that fetch line is answered with ``err`` (fetch writes a fault
line: an instruction from it takes a precise instruction access fault at commit, doc/trap.rst);
the other fetch lines of the buffer are answered normally. The line is not allocated. A bypass
beat's error is answered with ``err`` the same way.

PMP
---

Fetch checks every fetch address against the PMP as in the first release (doc/fetch.rst, doc/pmp.rst),
whether the line comes from the arrays, a fill buffer or a bypass read; a denied word is a fault
word of the queue write. A line fill reads the whole 32-byte line and a prefetch reads a line no
instruction asked for: words of a cacheable line that the PMP denies are read from the bus (never
executed). Memory with read side effects belongs in the non-cacheable window.

Debug
-----

Inspection (debug APB window 0x3400 to 0x3414, doc/debug.rst): the debugger writes ``IC_SEL`` (way,
set, fetch line) and reads ``IC_TAG``, ``IC_DLO``, ``IC_DHI``, ``IC_DPAR``. Each read of one of
these is one inspection read of the cache (``dbg_rd_i``, from registers of the debug window): the
L1 slot of the read's cycle (first of priority 1: a fetch lookup in that cycle moves one cycle
later), both RAM words read at the selected position, the answer registered two cycles later
(valid, LRU and the lock mask as they are in the cycle after the read). Reads in consecutive
cycles are answered in consecutive cycles, each with its own position. No valid, LRU, fill or
counter state changes.

Debug write: a debug memory write through the BIU invalidates the line of its address: the BIU
grant (``dbg_wr_i`` with the line, cycle ``g``) is registered as the command, which arrives in
``g + 1``, and the cache performs *invalidate the line of an address* (locked ways included); a
fill buffer holding the line answers nothing from the cycle the command arrives and gets
``noalloc`` (section Line-fill buffers). Its tag read takes the L1 slot in the cycle the command
arrives, one cycle later for each priority-1 operation before it (Request queue and lookup); a fetch request accepted in
the cycle of that read or later sees the invalidation. Debug writes are not ordered with fetch
(doc/debug.rst); a debugger that patches cached code halts the core first.

Event counters
--------------

=================  ========================  ===========================================================
counter            event                     definition
=================  ========================  ===========================================================
``mhpmcounter10``  ``HPM_IC_HIT``            a cached request answered from the arrays (a pair counts
                                             once)
``mhpmcounter11``  ``HPM_IC_MISS``           a demand burst issued (one per missing part)
``mhpmcounter12``  ``HPM_IC_MISS_CYCLE``     a cycle in which the queue head is cached and waits for a
                                             fill buffer beat
``mhpmcounter13``  ``HPM_IC_PREFETCH``       a prefetch burst issued (next-line or ``odicpf``)
=================  ========================  ===========================================================

``mcounteren`` and ``mcountinhibit`` have a bit for each of these counters (bits [13:10], as
for ``mhpmcounter3`` to ``9``): an inhibited counter holds, and a user read of ``hpmcounter10``
to ``13`` is illegal while its ``mcounteren`` bit is 0.
``mhpmevent10`` to ``13`` read 10 to 13 and ignore writes, as ``mhpmevent3`` to ``9`` do.

Register and CSR map
--------------------

Machine CSRs (MRW; illegal in user mode by their number):

=========  ==========  =====  =======  ====================================================
number     name        acc    reset    content
=========  ==========  =====  =======  ====================================================
0x7C8      odicctl     MRW    0x34     [0] EN; [1] PFEN next-line prefetch; [2] PCHK parity
                                       check; [5:4] ALLOC allocation mask; [9:8] LOCK lock
                                       mask; [16] PFBUSY (read only); [17] FILLBUSY (read
                                       only: a fill buffer is busy)
0x7C9      odicinva    MW     -        a write invalidates all unlocked lines; reads 0
0x7CA      odicinvl    MW     -        a write invalidates the line of the byte address
                                       written; reads 0
0x7CB      odicpf      MW     -        a write prefetches the line of the byte address
                                       written; reads 0
0x7CC      odicncb     MRW    0        [31:5] non-cacheable base, [0] window enable
0x7CD      odicncm     MRW    0        [31:5] non-cacheable mask (1: compared)
=========  ==========  =====  =======  ====================================================

0x7CE and 0x7CF are reserved (illegal). Core-local registers (offsets from ``Cfg.periph_base``,
32 bits; every other offset of 0x3200 to 0x32FF answers with ``err``):

=========  ============  =====  ========================================================
offset     name          acc    content (reset 0 unless stated)
=========  ============  =====  ========================================================
0x3200     ICINFO        RO     [15:0] sets, [19:16] ways, [27:24] log2 line bytes (5)
0x3204     ICPERRCNT     RW     [15:0] parity events, saturating; any write clears
0x3208     ICPREC        RW     [0] valid (write 1 clears), [1] tag (1) or data (0),
                                [2] way
0x320C     ICPRECADDR    RO     [31:5] line address of the recorded event
0x3210     ICINJ         RW     [0] ARM (reads 1 until used), [1] TAG (1: tag parity,
                                0: data), [2] WORD, [4:3] LINE
=========  ============  =====  ========================================================

Debug APB window (doc/debug.rst):

=========  ==========  ==========  ===================================================
offset     name        access      content
=========  ==========  ==========  ===================================================
0x3400     IC_SEL      RW, core    [0] way, [2:1] fetch line, [15:4] set (bits at and
                                   above log2(Sets) + 4 read 0); reset 0
0x3404     IC_TAG      R, core     [31:5] line address, [4] stored tag parity, [3] tag
                                   parity error, [2] the way is locked, [1] ``lru`` of
                                   the set, [0] valid
0x3408     IC_DLO      R, core     data [31:0] of the selected fetch line
0x340C     IC_DHI      R, core     data [63:32]
0x3410     IC_DPAR     R, core     [1:0] stored parity of words 1..0, [3:2] parity error
0x3414     IC_INFO     R, core     ICINFO
=========  ==========  ==========  ===================================================

Integration in od_dsp_top
-------------------------

``od_dsp_top`` instantiates ``od_icache`` as ``u_icache`` and ``od_icache_port`` as
``u_icache_port`` beside ``od_core``; the list below is the whole of the wiring.

* **Class of a fetch.** Fetch (doc/fetch.rst, Source of the line) classes every F1 line of AXI
  space as *uncached* when ``odicctl.EN`` is 0 or the line is in the non-cacheable window (the
  compare of section Non-cacheable window and bypass, on ``f1_addr`` in F1, with the registers
  ``od_icache`` gives on ``route_en_o`` and ``route_nc_o``), else as *cached*. An uncached line is requested on fetch's
  ``line_req_o`` and goes to the BIU's fetch port through ``od_icache_port``: the same single-beat
  read, taken in the same cycle and answered with the same latency as in the first release; it
  never enters the unit. A cached line is requested on fetch's ``ic_req_o`` (the unit's
  ``req_i``, always accepted) and answered on ``rsp_o``. ``ic_req_o.pair`` is 0 in this tree:
  cached lines are never paired (below).
* **Order at fetch.** Fetch makes an AXI-space request of one class only while no request of the
  other class is live (as an ITCM line waits for every live AXI-space line), so the responses of
  the two paths never overtake each other. A redirect (``kill_f2``, the unit's ``kill_i``)
  discards the cached requests in the unit, which answers none of them after that cycle; the
  responses of killed uncached requests still arrive from the BIU and fetch drops them by
  counting as in the first release. Each class has its own limit of
  ``Cfg.axim_rd_outstanding``, on a count of what holds that class back, kept in registers:
  uncached reads outstanding, live or to be dropped (each holds a BIU read credit until its
  response comes), and cached requests in the unit's queue (a killed one leaves the queue in the
  kill cycle). A cached request thus never waits for the responses of dropped uncached reads.
* **The BIU's fetch port** (``od_icache_port``). It holds ``own_q`` (whose reads are outstanding:
  fetch or the unit; reset fetch) and ``beats_q`` (R beats still to come for them: a single read
  counts 1, a burst 4; a response counts down). When ``beats_q`` is 0 the port is free: the
  unit's ``fill_req_o`` is passed to the BIU when it is valid, else fetch's uncached request.
  While ``beats_q`` is not 0 only the owner's requests are passed; the unit's ``fill_req_o``
  waiting for the port holds fetch's uncached requests (the unit goes first when the port is
  free). The select is a function of ``own_q``, ``beats_q`` and ``fill_req_o.valid``, which
  is a register for a burst and, for a single read of the unit's bypass path (the unit bench
  only: no bypass entry reaches the queue at the top level), a function of the queue's
  registers and ``kill_i``; ``own_q`` takes the requester of every taken request; every
  response goes to ``own_q``. The unit requests nothing while ``odicctl.EN`` is 0, no fill
  buffer is busy and no prefetch is pending (``odicctl.FILLBUSY`` and ``PFBUSY`` read 0: from
  reset until the cache is enabled, and after ``EN`` goes from 1 to 0 once the fills in flight
  and a waiting prefetch are done) and no ``odicpf`` is written; fetch's uncached reads then have
  the first release's timing in every cycle. Otherwise an uncached read waits only while reads of
  the unit are outstanding or requested.
* **Cached timing at fetch.** A hit is written to the fetch queue at the end of F2, as an ITCM
  line; a miss ``L + 3`` cycles later (section Miss sequence). An ITCM line after a live cached
  line waits for its answer (one cycle after a hit), as after any AXI-space line.
* **CSRs.** ``od_icache`` is the eighth owner of ``od_csr``'s read merge: ``od_core`` gives its E1
  CSR read request (instructions and the debugger's CSR window alike) on ``ic_csr_rd_o`` and
  takes the unit's answer on ``ic_csr_rd_i``; ``ic_csr_wr_o`` is the W write broadcast. A
  committed CSR instruction that writes 0x7C8 to 0x7CD refetches its successor (``od_core_wb``,
  as a PMP write; section Maintenance operations). 0x7CE and 0x7CF have no owner and are
  illegal; every number is illegal in user mode (machine range).
* **FENCE.I.** ``fencei_i`` is ``od_core``'s ``ic_fencei_o``: the cycle a FENCE.I commits in W
  (``w``); the unlocked lines are invalid from ``w + 1`` (as an ``odicinva`` write) and the
  FENCE.I refetch reaches F1 in ``w + 1``.
* **Core-local registers.** ``reg_req_i`` is the interrupt controller's register request; the
  cache decodes its own registers (``reg_mapped_o``, the offsets of the map below) and
  ``od_irq_regs`` takes that decode as one more register select (``ic_mapped_i``), registers
  ``reg_rdata_o`` with the other registers' responses (one cycle, as every core-local register)
  and answers ``err`` for every other offset of 0x3200 to 0x32FF. The cache takes writes from the
  request itself.
* **Parity report.** ``perr_o`` goes to ``od_tcm_ecc`` (``ic_perr_i``): each cycle with
  ``perr_o`` sets ``ECCSTAT.CEP`` (the ECCCE interrupt source) in the next cycle, as a corrected
  TCM word does; it changes neither the TCM counters nor the TCM error record (the cache has its
  own, ``ICPERRCNT`` and ``ICPREC``).
* **Events.** ``evt_o`` enters ``od_core`` (``ic_evt_i``) and is registered with the other event
  pulses (``od_core_cs``); ``od_csr`` counts it as ``mhpmcounter10`` (hit), ``11`` (miss),
  ``12`` (miss cycle) and ``13`` (prefetch), one per cycle, the counter changing at the end of the
  cycle after its event.
* **Debug write.** A BIU debug write (``od_dbg``'s BIU port, ``we`` set) granted by the BIU in
  cycle ``g`` is ``dbg_wr_i`` in ``g`` with ``dbg_wr_cl_i = addr[31:5]`` (the grant and the
  request's address, combinational in ``od_dsp_top``); the unit registers it as its command of
  ``g + 1``. ``dbg_rd_i`` comes from registers of ``od_dbg_access``.
* **Debug inspection.** ``od_dbg`` (core-clock side, ``od_dbg_access``) holds ``IC_SEL`` and
  drives ``dbg_rd_i`` for one cycle per APB read of ``IC_TAG``, ``IC_DLO``, ``IC_DHI`` or
  ``IC_DPAR`` and takes the answer from ``dbg_rd_o`` (doc/debug.rst, the window 0x3400 to
  0x3414).
* **Not built** (each in doc/known_issues.rst): fetch's line pairs for cached lines (a cached
  32-bit instruction at the last halfword of a fetch line waits for the next line: a redirect to
  it costs one cycle more than the figures of the summary; the pair path of the unit is unused);
  the loop buffer's allocation of cached lines (section Loop buffer).

Interrupt bound
---------------

The interrupt entry bound of 12 cycles and the return bound of 8 (doc/trap.rst) hold for a handler
whose first lines are in the ITCM, or in a locked way of the cache and valid without a parity
error, with no maintenance operation or debug inspection read in progress (each takes a lookup
slot). The vector table is always in the ITCM. A handler in an unlocked way, uncached or
non-cacheable may miss: its entry then takes the miss cost (``L + 3`` cycles or more) beyond the
bound. A redirect (the handler redirect of the vector read) empties the request queue, so
misses of the interrupted code do not delay the handler's lookups; their fills take a slot only
when no lookup needs it, except a fill that has waited eight cycles, which can move two of the
handler's lookups by one cycle each. Uncached reads of the interrupted code that the redirect
dropped still hold the BIU's fetch port until their responses come, but the handler's cached
requests count only the unit's queue (section Integration in od_dsp_top, Order at fetch) and a
hit needs no bus access, so they do not wait for them. The entry bound therefore holds, without
further condition, when the interrupted code also runs from the ITCM, a locked way or uncached
(none of them starts a fill: a prefetch is issued only with a demand miss). The return bound
holds for a return to code in the ITCM or in a locked way (valid, no parity error). A return to
uncached or non-cacheable code is outside it: its first line is a single read on AXI with the
first release's uncached timing (written ``L + 2`` cycles after its F1 request, where an ITCM
line is written one cycle after it), behind any reads still outstanding on the BIU's fetch port
(answered in order); such a return takes at least ``L + 1`` cycles more than the same return to
the ITCM, and no bound independent of the slave holds there.
In this tree cached lines are not paired
(section Integration in od_dsp_top): a handler in a locked way whose first instruction is a
32-bit instruction in the last halfword of a fetch line enters one cycle later than the same
handler in the ITCM. A handler uncached or non-cacheable also waits for the BIU's fetch port
while reads of the cache are outstanding there (od_icache_port).

Loop buffer
-----------

The loop buffer stays in front of the cache (doc/loop_buffer.rst): fetch looks it up before any
source, and a loop running from it issues no cache request. In this tree it allocates ITCM lines
only (the first release's rule): a cached line is never allocated, so a loop in cached code is
fetched from the cache on every pass (hits: one line per cycle, the ITCM's rate) and loop-buffer
locking does not apply to it (doc/known_issues.rst).

Timing
------

L1: the F1 address through the L1 address multiplexer into the RAM address (as the ITCM's). L2:
the RAM outputs through the tag compare (``TagW`` bits), the parity trees (33 and ``TagW + 1``
bits) and the 3:1 way and buffer multiplexer to ``rsp_o``; fetch's consistency check follows in
the same cycle (as for an ITCM line after its bank's ECC correction). The miss decision, the
fill request and every state update are registered. Measured by ``make synth-unit UNIT=od_icache
CFG=npu`` (doc/timing.rst).

Assertions
----------

At the end of each module: at most one way hits a part; a response only for the queue head; the
queue count within its depth; no fill request while none may be issued; a burst request held
until taken; a debug read served in its cycle; beats only with an issue-FIFO entry; a fill buffer
written only when complete and without ``noalloc`` or fault; a locked way never chosen as a
victim; the two write cycles of a buffer in order; debug inspection leaves valid and LRU
unchanged; the probe's parity events never in a cycle of a head lookup.

Verification
------------

The unit bench and the top-level cache tests are written from this page by another engineer
(doc/testplan.rst). Run state: see doc/known_issues.rst.
