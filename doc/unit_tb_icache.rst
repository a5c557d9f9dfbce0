Instruction-cache unit testbench
================================

This page describes the unit testbench of the instruction cache ``od_icache``
(``dv/unit/icache``): what it stimulates, what it checks and what it does not. It is written from
doc/icache.rst (interfaces, request queue and lookup, miss sequence, line-fill buffers, next-line
prefetch, replacement and locking, maintenance and its order with fetch, non-cacheable window
and bypass, parity, refill errors, debug, events, register and CSR map), with doc/fetch.rst and
doc/biu.rst for the side of each port and ``od_pkg`` for the configuration. The expected values
come from the testbench's own model and from figures of the page; the RTL's port list and port
types are the only part of the design the testbench was written against (the types were
adjusted to the RTL's names when the unit arrived, see Port adaptation).

Running
-------

``dv/unit/icache/run.sh [TEST]`` builds the testbench with Verilator (``--binary --timing
--assert``, ``--x-assign unique --x-initial unique``) from ``rtl/pkg/pkg.f``,
``rtl/common/common.f``, ``rtl/irq/od_irq_pkg.sv`` and ``rtl/icache/icache.f``, once for
npu-control (256 sets, 19-bit tags, 4 reads in flight) and once with ``+define+OD_IC_SENSOR``
for sensor-hub (64 sets, 21-bit tags, 2 reads in flight); ``OD_IC_CFGS`` limits the
configurations, ``TEST`` the seed. Each seed runs with ``+verilator+rand+reset+2`` and a fixed
``+verilator+seed``, under a 600 s time-out; the script prints one line per seed (with the
``FIGURE`` lines of the seed) and ends with ``N passed, N failed``. ``+ic_verbose`` prints every
cycle's ports. A cycle watchdog in the top fails a seed still running after
``+ic_max_cycles`` cycles (default 200,000; the longest seed takes about 25,000).
``+ic_relax`` (a diagnosis aid, never used by run.sh) keeps serial requests three cycles away
from maintenance operations, so that a fault in the order of operations with fetch does not
hide the rest of a serial seed; ``+ic_watch=SET``
inspects that set after every serial fetch (also a diagnosis aid).
``make test`` runs the script with the other unit benches.

Structure
---------

Plain SystemVerilog classes, one per file, in ``od_ic_tb_pkg``; configuration, sizes derived as
the page defines them (``Sets``, ``IdxW``, ``TagW``), CSR numbers, register offsets and the
shared structs in ``od_ic_tb_types_pkg``; the ports as plain signals in ``od_ic_if``.

==========================  =====================================================================
file                        content
==========================  =====================================================================
``od_ic_rng.svh``           xorshift64* source seeded from the seed's name
``od_ic_cfg.svh``           the named seeds and their knobs
``od_ic_mem.svh``           memory image: a hash of the fetch-line address and a per-line version
                            (a version step is code rewritten through the master port); error
                            marks per fetch line
``od_ic_model.svh``         the cache model (below)
``od_ic_bus.svh``           the BIU fetch port and the AXI slave behind it (below)
``od_ic_sb.svh``            response scoreboard (order, data, err, latency of timed entries, kill)
``od_ic_env.svh``           drive and sample, port checks, the operations (fetch, CSR, register,
                            inspection, FENCE.I, debug-write invalidation, quiesce)
``od_ic_seq.svh``           footprint, control writes, hand-checked fetch, end-of-test checks
``od_ic_dir.svh``           directed scenarios
``od_ic_cyc.svh``           cycle-exact directed scenarios (order of operations with fetch,
                            inspection, odicpf, the fill port under kills, parity events, the
                            probes of a copy whose tag parity fails, the next-line prefetch's
                            fill-buffer conditions)
``od_ic_rand.svh``          serial and stress random sequences
``od_ic_test.svh``          one seed: reset, run, report
``od_ic_tb.sv``             top: port adaptation, ``od_icache`` instance, port assertions
==========================  =====================================================================

Inputs change one time unit after the rising edge and outputs are sampled two units later.

Model (``od_ic_model``): per way and set the tag, its stored parity, valid, a "written" flag
and four 64-bit fetch lines with their two stored word parities; ``lru`` per set; ``odicctl``
(EN, PFEN, PCHK, ALLOC, LOCK), ``odicncb``/``odicncm``, ``ICPERRCNT`` (saturating),
``ICPREC``/``ICPRECADDR``, ``ICINJ``; the fill buffers of the bursts the BIU took (beats,
fault bits, noalloc). A complete buffer without noalloc and without a fault is written with the
replacement rule of the page (candidates ``ALLOC & ~LOCK``: none, one way, or an invalid way,
way 0 first, else ``lru``), the injection applied and ``ARM`` cleared, valid set and ``lru`` set
to the other way. ``predict()`` gives, for a request looked up with nothing else in flight,
where each part comes from (arrays with its way, fill buffer, bypass read) and pushes the fill
requests that must follow in order (demand bursts with the part as critical fetch line, the
next-line prefetch with its six conditions, single reads); it applies the lookup's effects:
parity events (valid cleared, locked ways included, counter, record) and the LRU of every part
answered from the arrays. Maintenance: invalidate all unlocked (and noalloc in every buffer),
invalidate a line (locked included, noalloc in its buffer), the odicpf probe. The two probes
(``odicpf`` and the next-line prefetch) use the tag compare of a lookup: with ``PCHK`` set, a
valid way whose tag parity fails is absent. They clear lines as the page's Parity errors section
says: the ``odicpf`` probe clears every valid line of the probed set whose tag parity fails,
whatever its tag and whatever the probe decides; the next-line test clears every such line of
the set of ``X + 1`` only when it decides the prefetch; each cleared line is a tag parity event
(valid bit, ``perr_o``, ``ICPERRCNT``, record, way 0 before way 1, after the events of the
lookup's own parts), so the probe's fill leaves one copy of the line. The next-line test is made
only for a miss of part ``A``'s line (the lookup reads the tags of ``A``'s set and the next
one). Its two fill-buffer conditions: no buffer holds ``X + 1`` (a buffer of a burst the BIU
took, or a burst expected and not yet taken: the design allocates the buffer at the miss
decision) and a second buffer is free (the buffers busy before the lookup, counted the same
way, are at most ``NumLfb - 2``); a prefetch not decided with its miss is never expected later.
The model frees a buffer at its last beat, the design after the buffer's write, so a seed
keeps a decision with a busy buffer away from that window. Event counts are
kept as ranges where the page leaves them open (a pair with one part from the arrays counts as
a hit or not; a pair across a line whose second line would be both prefetched and missed).

Bus agent (``od_ic_bus``): takes a fill request when fewer than ``Cfg.axim_rd_outstanding``
reads are in flight and its ready draw allows; the first beat of a request taken in cycle
``c`` is on ``fill_rsp_i`` in ``c + 2 + L`` (AR in ``c + 1``, R in ``c + 1 + L``, the BIU's R
register), later beats back to back or after random gaps, requests answered in order, bursts
wrapping from the critical fetch line; SLVERR/DECERR (one ``err`` bit) from the error marks.
``L`` is at least 1 (AXI: R after the AR handshake) except in ``timing``, which uses 0 for the
page's figure. A sequence can hold back the beats after the first of every burst of a line
(``hold_line``) until it releases the line; later reads wait behind that burst (one ID, in
order).

Port adaptation: the register port of the RTL answers combinationally (``reg_mapped_o``,
``reg_rdata_o``, as doc/icache.rst, Interfaces, names them); the top registers it into an
``od_reg_rsp_t`` (valid, rdata, err = not mapped) one cycle later. The inspection
answer (``od_ic_dbg_rsp_t`` fields) is formatted into the words ``IC_TAG``, ``IC_DLO``,
``IC_DHI``, ``IC_DPAR`` of the register map; ``evt_o`` fields into hit, miss, miss cycle,
prefetch; ``dbg_wr_cl_i`` takes the line of the byte address. The bench drives a debug write
as its grant (``dbg_wr_i``) and applies the invalidation to its model in the next cycle, the
cycle the unit's command arrives (doc/icache.rst, Debug).

Stimulated
----------

Footprint: ``ntags`` tags over ``nsets`` consecutive sets of AXI space from a random first set
(32 sets at most, inside one 4 KB page of lines), so lines conflict. Every write of the six
CSRs and every FENCE.I is followed by fetch's kill in the next cycle (the refetch of the page),
CSR writes at least four cycles apart (serializing instructions); inspection reads three cycles
apart except where stated.

Directed seeds (hand expectations on top of the model):

* ``regs``: reset values (``odicctl`` 0x34), the owned CSR numbers (0x7C8 to 0x7CD hit, 0x7CE,
  0x7CF, 0x7C7 and 0x300 do not; command CSRs read 0), writable fields, ICINFO, every offset of
  0x3200 to 0x32FF (unmapped ones answer err), ICINJ write and read, writes to read-only ones.
* ``timing``: miss at ``L`` = 0 (response 4 cycles after the request: miss cost 3), hit (1
  cycle), the rest of the line, a 16-request stream of hits and an 8-request stream of pairs
  (one per cycle), miss at ``L`` = 7 (cost 10), a pair miss in one line (the second beat),
  bypass at ``L`` = 0 (3 cycles) with the cache disabled and in the window at ``L`` = 4 (7
  cycles), the prefetch request in the cycle after the demand's.
* ``replace``: the LRU sequence of four tags in one set worked out by hand (which way each fill
  replaces), ALLOC 01, 10 and 00, then 40 random fetches over two sets; inspections.
* ``lock``: the locking procedure, thrash of the unlocked way while the locked line hits,
  ALLOC 11 with LOCK 01, odicinva and FENCE.I keep the locked line, odicinvl clears it (the
  refetch in ``w + 1``) and it refills into way 1, a fill in flight when the way is locked goes
  to the new masks' candidate.
* ``maint``: odicinvl, odicinva and FENCE.I each with the refetched request in ``w + 1``, a
  debug-write invalidation, odicpf of an absent line (PFBUSY while the BIU does not take it,
  one burst with the address's critical fetch line) and of a present line (no burst), each of
  the four invalidations during a refill (noalloc: the line misses afterwards), code rewritten
  through the master port (the old code hits until odicinvl).
* ``redirect``: a redirect away from a miss (the next miss's request two cycles after it, the
  abandoned line still fills), a third miss with both buffers busy (not before a buffer is
  free), kills 2 to 9 cycles after a miss.
* ``ncwin``: the window over two lines (single reads, pairs as two, never allocated), a bypass
  stream (one single read per cycle up to the read credits), a bypass beat error, the disabled
  cache (lines stay valid for later).
* ``parity``: tag injection (inspection shows the error; the next lookup misses; one pulse,
  ICPERRCNT, ICPREC, ICPRECADDR; ARM clears), data injection at every word of every fetch line
  (only that fetch line misses), PCHK 0, a locked line with a parity error refetched into way 1.
* ``referr``: an error beat after the critical one, on the critical one, the second line of a
  pair across lines; the line is not allocated until the error is gone.
* ``prefetch``: next line absent, present, across a 4 KB page, non-cacheable, no candidate way,
  PFEN 0, odicpf.
* ``dbg``: inspection leaves LRU and valid unchanged (the next victim is the one LRU gives), a
  hit requested in the cycle of an inspection read (answered one cycle later), inspection reads
  back to back, every set of the footprint and random sets; the answer latency is checked
  strictly here (two cycles, the page's figure) and within six cycles elsewhere.

Cycle-exact directed seeds (``od_ic_cyc``; ``w`` is the cycle of a CSR write, ``t`` that of a
request or inspection read; each expectation is a cycle or a count of the page):

* ``invl_order``: a cached line A whose code is rewritten, ``odicinvl`` of A in ``w``, kill
  and a request of A in ``w + 1``: a miss answered with the new code, its fill request valid
  in ``w + 4`` (the probe takes the slot of ``w + 1``, the request looks up in ``w + 2``); a
  hit of another set requested in ``w + 1`` answers in ``w + 3``; after a kill alone in
  ``w + 1``, a hit requested in ``w + 2`` answers in ``w + 3``.
* ``dbg_timing``: inspection reads answered in ``t + 2`` (strict); a hit requested in the
  read's cycle answers in ``t + 2``, one requested in ``t + 1`` in ``t + 2``; in a stream of
  hits, the one requested with a read and every later one answer two cycles after their
  request. The reads inspect a set the hits do not use.
* ``pf_timing``: ``odicpf`` of an absent line, the BIU ready: ``PFBUSY`` reads 1 in ``w + 1``
  and ``w + 2``, the burst (the address's critical fetch line) is valid on ``fill_req_o`` in
  ``w + 3``; the line then hits.
* ``pf_busy``: ``odicpf`` with ``fill_ready_i`` low: ``PFBUSY`` reads 1 in every cycle up to
  ``w + 12``, and ``odicctl`` reads 0x00030035 (PFBUSY and FILLBUSY) while the burst waits on
  ``fill_req_o``; one burst once the BIU takes it. A second ``odicpf`` while the first burst
  waits on ``fill_req_o``: ``PFBUSY`` 1 in every cycle, the held burst is taken first, then
  the second address's. Then both fill buffers busy with demand bursts and two ``odicpf``
  writes: ``PFBUSY`` 1 after each, no burst while both buffers are busy, then one burst, for
  the second address (the pending one replaced: the first line still misses).
* ``byp_kill``: the cache disabled, the BIU not ready: a bypass single read of X, valid and
  held from ``t + 1``, a kill in ``t + 1`` to ``t + 8`` (with a request Y in the kill cycle for
  odd distances): ``fill_req_o`` is not valid in the kill cycle (a single read not yet taken is
  withdrawn in a kill cycle), X is never taken, Y's single read is valid from the cycle after the
  kill and is the only one taken, Y is answered with its data, X gets no response. The BIU
  ready: X taken in ``t + 1`` unless the kill is in ``t + 1``; a kill after the take drops X's
  beat (no response), Y is answered.
* ``dbg_b2b``: two lines in the two ways of set 200 (set 8 in sensor-hub), inspection reads
  in consecutive cycles (way 0 line 3 then way 1 line 0, the reverse, a whole set, eight
  mixed positions): every answer carries its own read's way and line.
* ``perr_two``: lines A and B filled into ways 0 and 1 of one set with ``ICINJ`` tag errors
  (``PCHK`` 0 while they fill), then ``PCHK`` 1 and a request of A: both lines cleared (A and
  then B miss), ``ICPERRCNT`` 2, ``perr_o`` high two cycles (one per event), ``ICPREC`` and
  ``ICPRECADDR`` the tag event of way 0 (A's: of several events in one cycle the page records
  way 0's first).
* ``pchk_probe``: ``PCHK`` 0, a line X with an inverted tag parity hits; ``odicpf`` of X
  issues no burst, and with ``PFEN`` a demand miss of the line before X issues no next-line
  prefetch; X keeps one copy (inspection of the set, and the design's ``a_one_way_a``).
* ``byp_kill_burst``: both fill buffers busy with demand bursts (bus latency 30), ``odicpf`` of
  P waits for a buffer (``PFBUSY`` 1); a single read of X (non-cacheable window) is on
  ``fill_req_o``, the BIU not ready. Two cases. Kill: a kill while both bursts still receive
  their beats: X is not on ``fill_req_o`` in the kill cycle; once a buffer is free P's burst is
  on ``fill_req_o`` (within 40 cycles of the last beat), ``PFBUSY`` 1; the first request the
  BIU takes is P's burst, X is never taken nor answered; the monitor counts one withdrawal.
  Hand-over: the same without a kill: P's burst, registered as soon as a buffer is free, takes
  the port from X; the BIU takes P's burst and then X's single read, and X is answered; the
  monitor counts one hand-over. Then P of each case, A and B hit, and X is read again.
* ``pchk_pf_dup``: ``odicctl`` 0x35, ``ICINJ`` arms a tag error, A (set 0x3A) misses and fills
  into way 0 with the inverted tag parity (inspection: way 0 only, tag parity error); ``odicpf``
  of A: one burst, then A in one way (inspection), ``ICPERRCNT`` 1 and ``ICPREC``/``ICPRECADDR``
  the tag event of way 0 of A; ``odicctl`` 0x31 (``PCHK`` clear) and a request of A: a hit, one
  copy; ``PCHK`` set again: a hit, one copy.
* ``pchk_nl_dup``: the same for the next-line prefetch: A filled into way 0 with the inverted
  tag parity (``PFEN`` 0), then ``odicctl`` 0x37 and a demand miss of X, the line before A: X's
  burst and the prefetch burst of A, then A in one way, ``ICPERRCNT`` 1 with A's tag event;
  ``PCHK`` clear and a request of A: a hit, one copy; ``PCHK`` set again: a hit, one copy.
* ``nlpf_busy``: ``PFEN`` set, bus latency 30, the BIU ready; an earlier demand miss of Y still
  filling (``Y + 1`` cached, so Y busies one buffer), then a demand miss of X with ``X + 1``
  absent, in two cases: X with the redirect away from Y (kill in X's cycle ``t``, Y's burst just
  taken), and X in the cycle after Y's critical beat answered Y (three beats of Y to come). In
  each, X's burst is valid in ``t + 2`` and is the only fill request taken; no burst for
  ``X + 1`` is on ``fill_req_o`` in any cycle up to 40 cycles after the cache is idle (so none
  when a buffer frees), no prefetch event; X and Y then hit and ``X + 1`` misses.
* ``nlpf_held``: the same bus; ``X + 1`` in a fill buffer, then a demand miss of X, in three
  cases: a demand miss of ``X + 1`` (``X + 2`` cached) and X with the redirect away from it; X
  in the cycle after ``X + 1``'s critical beat answered it; ``X + 1`` in a buffer by ``odicpf``
  (its burst taken). In each, X's burst (valid in ``t + 2``) is the only fill request taken
  after the set-up: no second burst for ``X + 1`` in any cycle up to 40 cycles after the cache
  is idle, no prefetch event; X and ``X + 1`` then hit.
* ``invl_lfb``: ``odicinvl`` of a line that a fill buffer holds in part. A miss of A whose
  critical beat has arrived (A answered) and whose other three beats the slave holds back; A's
  code rewritten through the master port; ``odicinvl`` of A in ``w``; kill and a request of A in
  ``w + 1``, with the slot of ``w + 1`` taken first by a debug inspection read (one case), or by
  the fill write of a complete buffer B that inspection reads of another set have kept from the
  slot since B's last beat, ``w + 1`` at 5 to 12 cycles after that beat (eight cases: from eight
  cycles of waiting the write has priority 1, ahead of the invalidate). Expected from the page
  (Maintenance operations: no request is answered from state older than the operation;
  Line-fill buffers: the buffer holding the line gets ``noalloc`` and answers no lookup): A is
  not answered while the old beats are held (12 cycles; its new burst can only be answered
  after them), then it is answered with the new code (the scoreboard compares with the
  rewritten memory), a burst for A was taken after ``w``, and A (and B) hit afterwards.
* ``nlpf_free``: both conditions hold (no buffer busy, ``X + 1`` absent), X at each critical
  fetch line 0 to 3, bus latency 0 and 30, the BIU ready: X's burst valid two cycles after the
  request and the burst for ``X + 1`` (critical fetch line 0) valid in the next cycle, one
  prefetch event; ``X + 1`` then hits.

Serial seeds (``serial_basic``, ``serial_pf``, ``serial_lock``, ``serial_err``, ``serial_inj``,
``serial_slow``, ``serial_nbp``; 800 to 1,500 operations): one operation at a time against the
exact model: fetches and pairs of the footprint, streams of 2 to 12 hits back to back, control
writes (EN, PFEN, PCHK, ALLOC, lock changes after the locking procedure), odicinva, odicinvl,
odicpf, FENCE.I, debug-write invalidations, window changes, inspections, code rewrites, parity
injections, refill errors; after a miss or a prefetch (also one inside a hit stream) the seed
waits for FILLBUSY and PFBUSY, so that no lookup meets a fill write still waiting for its slot
(the model writes a line at its last beat).

Stress seeds (``stress_basic``, ``stress_kill``, ``stress_fast``, ``stress_slow``,
``stress_err``, ``stress_wide``, ``stress_nbp``, ``stress_nbp_slow``; 20,000 cycles): requests
in most cycles (never more outstanding than ``axim_rd_outstanding``), kills, all the operations
at random cycles, injections, inspections, static memory image with error marks, bus latency 1
to 60, ready 25 to 100 %, beat gaps. ``*_nbp`` seeds request no bypass pairs (see
doc/known_issues.rst: the design stops on its own assertion there), so that the rest runs.

Checked
-------

* Every response: in request order, one per request, none for a request accepted before a kill
  after the kill cycle; ``data``/``err`` and for a pair ``data2``/``err2`` against the model's
  source (serial and directed: the model's way data, or the memory image for fill and bypass
  parts) or the memory image (stress).
* Serial and directed: every fill request the BIU takes is the model's next one (address and
  burst bit), none is missing at the next quiesce; a request whose parts all hit with an empty
  queue answers in one cycle (two when an inspection or maintenance operation takes its slot),
  as does one in a hit stream whose one entry before it is such a hit answering in the
  request's cycle (the page's slot rule; after an entry moved by an operation only the data
  is checked);
  a miss's fill request is valid two cycles after the request (three when an operation was in
  the cycle before), a bypass read's one cycle after; the response comes in the cycle of the
  last beat it needs (a pair with one part from the arrays: that cycle or the next, the page's
  NEW/LOOK rounds); inspection answers against the model (whole words once the way was written,
  valid, LRU and lock bits always); at the end the hit, miss and prefetch events within the
  model's ranges, one ``perr_o`` pulse per model parity event, ``ICPERRCNT``, ``ICPREC``,
  ``ICPRECADDR``, ``ICINJ``, ``ICINFO``, ``odicctl``, ``odicncb``, ``odicncm``.
* Always: ``req_ready_o`` is 1; a burst is held until taken; a single read not yet taken is held
  until taken, except that it may give the port to a burst in any cycle (outside a kill it is
  the next single read shown: bypass reads are issued in request order) and is withdrawn in a
  kill cycle (never for another single read: every request behind it is killed too); after a
  kill the model no longer requires the single reads of the killed requests (taken or never);
  no burst for a line whose burst is still
  receiving beats; at most two bursts receiving beats; register responses in
  the next cycle with err exactly for unmapped offsets; CSR hit exactly for 0x7C8 to 0x7CD;
  every inspection read answered, in order; the design's own assertions (``--assert``).

Results
-------

See doc/known_issues.rst (Instruction-cache unit bench) for the run of this tree: all 82 seeds
pass (41 in each configuration, ``invl_lfb`` included). The figures of ``timing`` (hit 1 cycle, miss cost 3 at ``L`` =
0 and 10 at ``L`` = 7, bypass 3 at ``L`` = 0 and 7 at ``L`` = 4, 16 hits in 16 cycles, 8 pairs in
8 cycles) are met, and every inspection answer comes two cycles after its read. In the stress
seeds single reads give the port to a waiting prefetch burst (the hand-over the monitor allows);
``byp_kill`` and ``byp_kill_burst`` fail (npu-control) on the unit with ``kill_i`` removed from
the ``valid`` of its single read.

Not covered
-----------

The cache inside ``od_dsp_top`` (not wired: the top-level cache tests of doc/testplan.rst are
written and not run); reset under traffic; ``ICPERRCNT`` saturation (65,535 events); the
next-line prefetch of a miss when no second fill buffer is free or a buffer holds ``X + 1``
outside the directed ``nlpf_busy`` and ``nlpf_held`` (the serial seeds wait for free buffers
after every miss; the stress seeds do not check the order of fill requests); a buffer with
``noalloc`` that holds ``X + 1`` (the page does not say whether it counts as holding it; with
two buffers it is busy, so no prefetch follows either way); the
escalation of a fill write after eight waiting cycles is not checked cycle by cycle (only its
consequence: the fill completes, FILLBUSY falls); the miss-cycle event is only checked to occur
with misses; kills in the L2 cycle of a miss (the page does not say whether the fill starts);
the hit/miss decisions in stress seeds (checked in the serial ones).
