AXI4 slave
==========

This page is the specification and microarchitecture of ``od_axi_slave`` (``rtl/tcm``), the
AXI4 slave port through which the system reads and writes the ITCM, the X DTCM and the Y DTCM.
It is a requester of the three TCM arbiters (``od_tcm_arb``, see the TCM page ``doc/tcm.rst``)
on their per-bank slave ports. Files, in ``rtl/tcm/tcm.f`` order:

=========================  =====================================================================
file                       content
=========================  =====================================================================
``od_axi_slave_pkg.sv``    internal structs (address request, beat, bank-lane words), depths
``od_axi_slave_ax.sv``     AR or AW request queue: FIFO behind the outstanding-burst limit
``od_axi_slave_burst.sv``  decode and legality of one AW or AR request, beat generation
``od_axi_slave_port.sv``   the slave ports of one TCM: read and write lane heads to the banks
``od_axi_slave_rd.sv``     read path: AR queue, read lanes, descriptors, data buffers, R
``od_axi_slave_wr.sv``     write path: AW queue, W FIFO, write lanes, B tracking
``od_axi_slave.sv``        top: both paths and the three ports
=========================  =====================================================================

Features
--------

* AXI4, 64-bit data, 32-bit address; the ID width is that of the ``axi_req_t`` struct
  (``od_axi_pkg::slv_req_t``: 4 bits; declare another with ``OD_AXI_TYPEDEF``).
* INCR bursts of 1 to 256 beats, WRAP bursts of 2, 4, 8 or 16 beats, FIXED bursts of 1 to 16
  beats; transfer sizes of 1, 2, 4 and 8 bytes; unaligned INCR and FIXED start addresses; write
  strobes (any pattern, including none).
* Independent read and write paths, each accepting up to ``Cfg.axis_outstanding`` bursts
  (npu-control 4, sensor-hub 2) from AR (AW) to the last R beat (B), with any mix of IDs.
* Responses in request order per direction: R beats in AR order, B in AW order. This is in
  order per ID as AXI4 requires, and also in order across IDs.
* Address map: the slave decodes the core's TCM regions (``Cfg.itcm_base``, ``Cfg.xdtcm_base``,
  ``Cfg.ydtcm_base`` with their sizes, through ``od_pkg::addr_region``). Anything else, the
  core-local peripheral region included, is out of range.
* SLVERR on every beat of a burst that is out of range or illegal (below); such a burst reads
  no bank and writes nothing; all its W beats are still taken.
* ECC (doc/tcm.rst, ECC): a read beat that reads an uncorrectable word answers SLVERR (that beat
  only, data as read); a write burst whose partial-strobe word met an uncorrectable base word
  (that word is not written) answers SLVERR, its B sent at the earliest in the cycle after the
  merge of its last partial word. A corrected word costs nothing.
* Exclusive accesses (``lock``) are normal accesses answered OKAY (exclusives not supported, as
  AXI4 allows); an exclusive write is performed. ``cache``, ``prot`` and ``qos`` are ignored.
* The slave never waits for the core pipeline or the AXI master port: its only dependencies are
  bank grants (bounded by the starvation counter) and the AXI master's own W data and R/B ready.

Illegal bursts (SLVERR, nothing written):

* ``size`` above 3 (wider than the 64-bit bus);
* ``burst`` = 3 (reserved);
* WRAP with ``len`` not 1, 3, 7 or 15, or with a start address not aligned to the size;
* FIXED with ``len`` above 15;
* INCR crossing a 4 KB boundary;
* any byte of the burst outside the three TCMs, or the bytes of a burst in two TCMs (only an
  INCR burst into a TCM smaller than 4 KB can leave it without crossing 4 KB).

A beat's byte lanes follow AXI4: from the beat address up to the end of its size-aligned
container (for an unaligned first INCR beat and every FIXED beat: fewer lanes than the size).
Write strobes outside the beat's byte lanes are ignored. R data outside the beat's byte lanes
is not specified to the master: the bank word that holds the lanes is returned whole, and the
32-bit half of a narrow DTCM beat whose word is not read is zero.

Parameters and ports
--------------------

==============  ===================================  ============================================
parameter       default                              meaning
==============  ===================================  ============================================
``Cfg``         ``od_pkg::OD_CFG_NPU_CONTROL``       configuration (regions, ``axis_outstanding``)
``axi_req_t``   ``od_axi_pkg::slv_req_t``            AXI4 request channels struct
``axi_rsp_t``   ``od_axi_pkg::slv_rsp_t``            AXI4 response channels struct
``itcm_req_t``  ``od_tcm_pkg::od_itcm_req_t``        ITCM bank request (64-bit word)
``itcm_rsp_t``  ``od_tcm_pkg::od_itcm_rsp_t``        ITCM bank response
``dtcm_req_t``  ``od_tcm_pkg::od_dtcm_req_t``        X/Y DTCM bank request (32-bit word)
``dtcm_rsp_t``  ``od_tcm_pkg::od_dtcm_rsp_t``        X/Y DTCM bank response
==============  ===================================  ============================================

``NB`` = ``od_tcm_pkg::TCM_NUM_BANKS`` = 2. Checked at elaboration: ``od_cfg_check(Cfg)``,
``axis_outstanding`` 1 to 8, 64-bit AXI data and 32-bit addresses, the bank struct widths.

===============  ===  =====================  ====================================================
port             dir  type                   meaning
===============  ===  =====================  ====================================================
``clk_i``        in   ``logic``              core and AXI clock
``rst_ni``       in   ``logic``              asynchronous reset, active low
``axi_req_i``    in   ``axi_req_t``          AW, W, AR, ``b_ready``, ``r_ready``
``axi_rsp_o``    out  ``axi_rsp_t``          ``aw_ready``, ``w_ready``, B, ``ar_ready``, R
``itcm_req_o``   out  ``itcm_req_t [NB]``    to ``u_itcm_arb.slv_req_i``
``itcm_gnt_i``   in   ``logic [NB]``         from ``u_itcm_arb.slv_gnt_o``
``itcm_rsp_i``   in   ``itcm_rsp_t [NB]``    from ``u_itcm_arb.slv_rsp_o``
``xdtcm_req_o``  out  ``dtcm_req_t [NB]``    to ``u_xdtcm_arb.slv_req_i``
``xdtcm_gnt_i``  in   ``logic [NB]``         from ``u_xdtcm_arb.slv_gnt_o``
``xdtcm_rsp_i``  in   ``dtcm_rsp_t [NB]``    from ``u_xdtcm_arb.slv_rsp_o``
``ydtcm_req_o``  out  ``dtcm_req_t [NB]``    to ``u_ydtcm_arb.slv_req_i``
``ydtcm_gnt_i``  in   ``logic [NB]``         from ``u_ydtcm_arb.slv_gnt_o``
``ydtcm_rsp_i``  in   ``dtcm_rsp_t [NB]``    from ``u_ydtcm_arb.slv_rsp_o``
===============  ===  =====================  ====================================================

Top-level connection
--------------------

``od_dsp_top`` instantiates ``u_axi_slave`` on the core reset and connects each TCM's slave
ports by name (the X and Y DTCM each need their own request, grant and response arrays)::

  od_axi_slave #(
      .Cfg       (Cfg),
      .axi_req_t (axis_req_t),
      .axi_rsp_t (axis_rsp_t),
      .itcm_req_t(itcm_req_t),
      .itcm_rsp_t(itcm_rsp_t),
      .dtcm_req_t(dtcm_req_t),
      .dtcm_rsp_t(dtcm_rsp_t)
  ) u_axi_slave (
      .clk_i      (clk_i),
      .rst_ni     (rst_core_n),
      .axi_req_i  (axis_req_i),
      .axi_rsp_o  (axis_rsp_o),
      .itcm_req_o (itcm_slv_req),   // u_itcm_arb.slv_req_i
      .itcm_gnt_i (itcm_slv_gnt),   // u_itcm_arb.slv_gnt_o
      .itcm_rsp_i (itcm_slv_rsp),   // u_itcm_arb.slv_rsp_o
      .xdtcm_req_o(xdtcm_slv_req),  // u_xdtcm_arb.slv_req_i
      .xdtcm_gnt_i(xdtcm_slv_gnt),  // u_xdtcm_arb.slv_gnt_o
      .xdtcm_rsp_i(xdtcm_slv_rsp),  // u_xdtcm_arb.slv_rsp_o
      .ydtcm_req_o(ydtcm_slv_req),  // u_ydtcm_arb.slv_req_i
      .ydtcm_gnt_i(ydtcm_slv_gnt),  // u_ydtcm_arb.slv_gnt_o
      .ydtcm_rsp_i(ydtcm_slv_rsp)   // u_ydtcm_arb.slv_rsp_o
  );

with ``itcm_slv_*`` of types ``itcm_req_t [NB-1:0]``, ``logic [NB-1:0]``, ``itcm_rsp_t
[NB-1:0]`` and the DTCM ones of ``dtcm_req_t``/``dtcm_rsp_t``. Nothing else is needed: the
starvation counter, the forced slot and the limit register are the arbiters'.

Structure
---------

::

   AW -> [AW FIFO 2] -> od_axi_slave_burst -> beat -+
   W  -> [W FIFO 2] ------------------------------->+-> split -> [wr lane 0: 2] --+
                                                    |            [wr lane 1: 2] --+
   B  <- [B entries: axis_outstanding, pending word counts per lane] <- grants    |
                                                                                  v
   AR -> [AR FIFO 2] -> od_axi_slave_burst -> beat -> split -> [rd lane 0: 2] -> od_axi_slave_port
                                        |                      [rd lane 1: 2] ->  x3 (ITCM, X, Y)
                                        +-> [R descriptors 4]                     |  slv_req/gnt
   R  <- assemble <- [rd data lane 0: 4] <--------------- slv_rsp (one cycle) ----+
                     [rd data lane 1: 4]

Bank lanes. The 64-bit beat is split into bank words. Lane ``b`` of a DTCM is bank ``b``: the
low word of the 8-byte-aligned beat (offset bit 2 = 0) is bank 0, the high word bank 1. An ITCM
bank word is a whole 64-bit line, so an ITCM beat is one word of bank ``addr[3]``, queued in
that lane. Each path has one queue per lane whose entries carry their TCM; the queue head is
presented at the slave port of that TCM's bank ``b``. Bursts are processed in order and each
burst lies in one TCM, so one queue per lane (rather than per TCM and lane) keeps every bank's
words in burst order and costs nothing while bursts alternate TCMs: the head moves to the next
TCM's port in the cycle after its grant.

Request queues (od_axi_slave_ax)
--------------------------------

Both paths take their address requests through the same cell, one instance each (``u_ar`` in
the read path, ``u_aw`` in the write path): a FIFO of ``AX_DEPTH`` = 2 entries (ID and address
fields) and a counter of the bursts of that direction that are accepted and not yet answered.
``ax_ready`` is ``FIFO not full AND count below Cfg.axis_outstanding``, both registers. The count
rises with every accepted request and falls with every ``burst_done`` (the last R beat taken, or
B taken); both in one cycle leave it unchanged. The FIFO head goes to ``od_axi_slave_burst``.
Assertions: the count never exceeds the limit; no burst is answered with none outstanding; the
AXI master holds a presented request unchanged until it is taken.

Decode and beat generation (od_axi_slave_burst)
-----------------------------------------------

The request at the head of the AW or AR FIFO is decoded from registers (the FIFO storage):
region (``od_pkg::addr_region``), TCM offset (address AND size - 1), legality. For INCR the
aligned start plus ``len << size`` (13 bits) gives the 4 KB carry (bit 12) and the last beat's
page offset; for a TCM below 4 KB the offset bits between the TCM size and 4 KB must equal the
start's. The decoded burst is loaded when no burst is in progress or the last beat is taken,
so consecutive bursts follow without a gap.

Per beat, from registers only: byte lanes from ``addr[2:0]`` and the size; the next address is
``(addr AND NOT mask) OR (inc AND mask)`` with ``inc`` = the size-aligned address plus the
size (12 bits) and ``mask`` fixed at the load: all ones for INCR (the page offset advances),
``(len << size) OR (size - 1)`` for WRAP (the wrap block; its length is a power of two), zero
for FIXED. There is no divide or modulo. Bits 16:12 of the offset do not change inside a burst.

Write path (od_axi_slave_wr)
----------------------------

* AW enters its queue (``od_axi_slave_ax``) while fewer than ``Cfg.axis_outstanding`` write
  bursts are between AW and B (``aw_ready`` = FIFO not full AND count below the limit, both
  registers). W enters its own
  FIFO independently (``w_ready`` = not full), so W may arrive before its AW and the W data of
  the next burst is taken while earlier bursts drain.
* A beat moves (W FIFO pop, burst advance) when its W data is there and every lane it needs has
  room (a registered "not full"). Byte enables are ``WSTRB AND lanes``; a lane receives a word
  only if some of its enables are set. Both words of a full DTCM beat enter their lanes in the
  same cycle and then drain independently. An err burst moves one W beat per cycle and queues
  nothing. WLAST is not used for control (the burst length is); an assertion checks it.
* A word with all four (DTCM) or eight (ITCM) enables set is a full write in the bank; any
  other is a read-modify-write in the bank (``doc/tcm.rst``), which keeps the bank busy one or
  more cycles more.
* B tracking. When the last beat moves, a B entry is written with the ID, the error flag and,
  per lane, the number of words queued in that lane after this cycle (its own and all older
  ones: the lane is in order). Every grant of a lane decrements every nonzero count of that
  lane. B is presented for the oldest entry once both its counts are zero: every word of the
  burst (and of all older bursts) has been granted, and a write is complete at its grant. The
  entries form a circular buffer of ``axis_outstanding`` entries; it cannot overflow because
  a burst is counted as outstanding from AW to B. B follows the last grant by one cycle.

Read path (od_axi_slave_rd)
---------------------------

* AR enters its queue (``od_axi_slave_ax``) under the same outstanding limit (from AR to the
  last R beat).
* A beat needs the words holding its byte lanes: a full DTCM beat both lanes, a narrow one the
  lane of its word; an ITCM beat lane ``addr[3]``. It moves when each needed lane's request
  queue has room and an R descriptor (ID, last, error, needed lanes, ITCM flag) is free; an err
  beat needs only the descriptor.
* Credits. A beat takes at most one word per lane, and each lane's data buffer has as many
  words (four) as there are descriptors, so a free descriptor is a credit for one word in each
  lane: a bank read is only requested when its data has a place (asserted), and R back-pressure
  stops new bank requests, never a bank or the arbiter.
* Read data. Each lane presents one request at a time, and its response comes exactly one cycle
  after the grant (asserted), from whichever TCM the request went to; data therefore enters the
  lane's buffer in request order. The R beat of the oldest descriptor is valid when every word
  it needs is buffered (``r_valid`` from registers); R pops the descriptor and those words.

Bank ports (od_axi_slave_port)
------------------------------

One instance per TCM. At bank ``b`` the candidates are the heads of read lane ``b`` and write
lane ``b`` when their entries address this TCM. With one candidate it is presented; with both,
``own_wr_q[b]`` decides, and it changes only after a grant (to the other lane) or to hold the
lane that is presented and not granted. So a presented request stays presented with every field
unchanged until its grant (the arbiter's rule for slave ports, asserted on both sides), reads
and writes into one bank alternate one grant each, and neither starves. The request is built
from registers (lane FIFO heads and ``own_wr_q``) only. The grant, late in the cycle (it depends
on the core's AGU address), only advances registered state: the lane FIFO read pointers and
counts, ``own_wr_q``, the B counts.

Ordering
--------

* Within a direction everything is in request order: R beats in AR order, B in AW order, and
  each bank's words in burst order. IDs do not reorder anything.
* Between reads and writes there is no order (AXI4 gives none): a read that overlaps a write
  whose B has not been received may see old or new data per byte. A read issued after the B of
  a write sees it (the write was granted before B; a read granted later sees every earlier
  grant).
* Between the slave and the core there is no order beyond bank grant order (``doc/tcm.rst``).

Throughput and latency
----------------------

* Both banks free: one beat per cycle per direction into any TCM, including across back-to-back
  bursts (the next burst loads with the last beat). Reads and writes into the same TCM share
  its bank cycles, one grant each.
* With the core taking one bank in a cycle, the other bank's lane proceeds. The FIR reads one
  Y DTCM word per cycle on alternating banks, so each bank is free every other cycle, in
  alternate cycles: each lane gets one grant every two cycles, 0.5 full beats per cycle, and
  the slave never waits its starvation limit, so no cycle is forced and the core loses none.
  This needs the write lanes two deep: a full beat moves when both lanes have room, which at
  the steady state alternates; the beat moves every second cycle.
* A bank the core takes every cycle serves the slave in forced slots only: one word per eleven
  cycles with the reset limit of 10, and the core loses one cycle in eleven (9.1 %). A word with
  partial strobes is a read-modify-write in the bank and needs a second bank cycle for its merged
  write (the bank's write-back buffer, TCM page): each word is still granted within ``L + 1``,
  and such a stream costs the core two cycles in eleven, four when a debug partial write contends
  at the same bank (TCM page, Starvation counters and forced slot; ``axi_starve``).
* Latency with free banks: AW (its W data waiting) to the first bank write request 3 cycles;
  the grant of a burst's last word to B 1 cycle; AR to the first bank read request 3 cycles,
  to the first R beat 5 cycles.

Depths (``od_axi_slave_pkg``): AW, AR and W FIFOs 2 (one transfer per cycle with registered
ready); lane queues 2 (one word per cycle; see the FIR case above); descriptors and read data
4 per lane: the read credit loop is four cycles long (request queued, granted, data buffered,
R taken, free again), so four keep one beat per cycle with R always ready.

Timing
------

``aw_ready``, ``w_ready``, ``ar_ready``, ``b_valid`` and ``r_valid`` are functions of registers;
every AXI handshake decision is registered. The decode (region compare and a 13-bit add) runs
from the FIFO registers into the burst registers; a beat's lane split, room checks and next
address (a 12-bit add) run from registers in parallel. Bank requests are lane FIFO heads
through one select per port, so they are early in the cycle, and the arbiter puts the core's
late request after them. Grants end in the FIFO pointers, ``own_wr_q`` and the B counts (a
2-bit decrement). Read data goes from the bank response into the lane buffers, R data from the
buffer heads through one select.

Reset
-----

Control state (FIFO pointers and counts, burst valid, outstanding counts, B pointers, owner
bits) is reset; storage is written with enables and not reset. Reset drops every burst in
flight. Writes cut off by a reset may be partly done; a partial write granted shortly before
reset may be lost in its bank (``doc/tcm.rst``).

The slave runs on the synchronized core reset, which is released two or more cycles after the
system reset that the AXI master follows. A register set in the first cycle after that release
(``run_q``) gates ``aw_ready``, ``w_ready`` and ``ar_ready`` and masks the three valid inputs
before the paths, so no handshake completes while the slave is still in reset: a request that
the master presents in the first cycle after the system reset waits, with its ready low, until
the slave runs (the ``ecc_boot`` test issues its reads one cycle after ``rst_ni`` rises).

Assertions
----------

At the end of each module (``ifndef SYNTHESIS``): the AXI master's valid/ready rules on AW, W
and AR; B and R held until taken; WLAST matches the burst length; outstanding counts within the
limit; B buffer never overflows; read data only with buffer room and exactly one cycle after its
grant; lane pops only of valid heads, by at most one TCM; per port, one lane presented at a time,
requests held until granted and addressing their bank, grants only of requests, DTCM enables
only in the word; per beat, a legal beat has byte lanes and lies inside its TCM. ``od_fifo``
adds its own FIFO assertions.

Verification
------------

Unit testbench ``dv/unit/axi_slave`` (``run.sh``; Verilator, assertions on, random initial
state): ``od_axi_slave`` with the three real ``od_tcm_arb`` and six ``od_tcm_bank`` wired as in
``od_dsp_top``, ``force_i`` the OR of the three ``starve_o``; core-class traffic on the core and
fetch ports (X and Y DTCM loads presented only with ``core_gnt_o``, as the load-store unit does;
ITCM line fetches); drain and debug ports idle. Three builds: npu-control, sensor-hub, and a
small legal configuration (ITCM 2 KB, X DTCM 1 KB, Y DTCM 2 KB, three outstanding bursts) in
which INCR bursts can leave a TCM without crossing 4 KB and the B buffer size is not a power of
two.

* Master (class): random bursts of every type, size, length (INCR up to 256), alignment, strobe
  pattern (full, partial, none, strobes outside the lanes), ID pattern (random, all one ID, two
  IDs), exclusive, illegal and out-of-range bursts; random valid delays on AW, W and AR (W may
  lead AW), random back-pressure on B and R; random values on every channel without valid.
* Reference: AXI4 beat addresses and byte lanes by the specification's formulas (division and
  modulo in the model), the legality rules above, a byte memory of the three TCMs. A write is
  applied when its B arrives; reads never overlap a write in flight, so each read byte has one
  expected value.
* Checked: every B and R (ID, response, RLAST, data on the beat's byte lanes), order (R in AR
  order, B in AW order, which implies per-ID order), B only after the last W beat and only
  after every bank word up to that burst has been granted at the slave ports (counted per
  lane), at most ``axis_outstanding`` bursts accepted per direction, no hang; the core's load
  and fetch data (a window the master never writes); at the end every RAM word through the
  wrapper backdoor (check bits zero).
* Reset pulses under traffic (``rand_reset``): bytes of writes in flight and of writes answered
  in the last 64 cycles become unknown in the reference until written again.
* Performance (measured over 5,500 cycles after a 500-cycle warm-up, back-to-back 16-beat INCR
  64-bit bursts, or 256 where it fits): FIR case (Y DTCM core stream on alternating banks)
  writes and reads each at least 0.5 beats per cycle, both together at least 0.5, core lost
  cycles at most 10 %; free banks (Y DTCM and ITCM, each direction) at least 0.95 beats per
  cycle; the core on one Y bank every cycle (forced slots): core lost cycles at most 10 %,
  at least 0.09 beats per cycle (one word per eleven cycles).

Measured (all three builds): FIR case 0.500 beats per cycle writing (16- and 256-beat bursts)
and reading, 0.25 + 0.25 with both, no core cycle lost, no forced slot; free banks 1.000 beats
per cycle in both directions into Y DTCM and ITCM; core on one bank: 0.091 beats per cycle,
9.09 % core cycles lost (500 forced slots in 5,500 cycles).

Not covered by the unit testbench: the drain and debug requesters together with the slave (the
arbiter's own testbench covers their priority); limits other than the reset value; AXI master
protocol violations other than strobes outside the byte lanes (the slave asserts on them);
timing of the grant paths (synthesis).
