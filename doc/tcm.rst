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
``rsp_t``. The core port of a DTCM carries one read per bank: ``od_dtcm_core_req_t`` is
``od_dtcm_req_t [TCM_NUM_BANKS]`` (request ``b`` reads bank ``b``; its ``addr`` must select bank
``b``) and ``od_dtcm_core_rsp_t`` is ``od_dtcm_rsp_t [TCM_NUM_BANKS]`` (response ``b`` from bank
``b``). The arbiter takes the core port types as ``core_req_t`` and ``core_rsp_t`` (default
``req_t`` and ``rsp_t``: one request, decoded by its bank-select bit, as the ITCM's data-side
load uses it).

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
says the bank accepted it this cycle. The debug port alone is arbitrated from a register of the
arbiter (Requesters and priority), so its ``gnt`` comes at the earliest in the cycle after the
request is first presented. A read returns ``rvalid`` with ``rdata`` on the requester's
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
* cycle ``t+1`` (merge): the bank merges the enabled bytes into that word. If no request is
  presented to the bank in this cycle, the merged word is written now (a fetch read that hit
  the loop buffer is a request: the RAM port stays idle in that cycle);
* otherwise the merged word goes into the bank's write-back buffer (``HoldN`` = 2 words), from
  which a word is written back in each later cycle that has no request and no merge.

A buffered word is never out of sight: a read of it returns the buffered word (bypass), a
partial write of it merges into the buffered word (and updates it in place), and a full write
of it replaces it (the buffered word is dropped). So a partial write is visible to every read
granted after it, exactly like a full write, and the buffer holds each word at most once.
``busy_o`` (registered) is set while a merged word is not yet in the RAM (a merge in progress or
a buffered word). While it is set the arbiter grants no drain, slave or debug request outside
forced cycles, so that the bank's first cycle without a core-class read writes a word back: the
buffer is drained before new work is taken. In a forced cycle the arbiter may give a busy bank
one more partial write, its second held word; it then keeps ``fill_q[b]`` (reset 0) until the
bank has had a cycle without any request (which writes one word back), and while ``busy`` and
``fill_q`` are both set (*full*) it gives the bank no partial write. So the bank never holds
more than ``HoldN`` = 2 merged words. A partial write therefore takes two bank cycles, the
second of which may come later; it never delays a core-class read.

Reset clears the merge and the buffer: merged words not yet written to the RAM when reset comes
are lost (a word of a partial write that was granted but not yet written may keep its old value;
the RAM itself is not reset).

Check bits: every RAM write is a whole word (partial writes go through the merge), so the
SECDED encoder sits in front of the RAM write data and the decoder on the RAM read data, and
the bank protocol above is unchanged (section ECC below).

Requesters and priority
-----------------------

Per bank ``b`` of a TCM, in every cycle, the arbiter decides among these requests (a
requester that addresses both banks is decoded by its ``addr`` bank-select bit):

==========  ======================================================================================
requester   port and rules
==========  ======================================================================================
core        ``core_req_i``: reads only. DTCM: the load-store unit's E1 loads, one request per
            bank, so one core request may hold both banks of the DTCM in a cycle (a 32-bit load
            at a halfword-aligned address reads its lower word in one bank and its upper word in
            the other; the dual load does so in each DTCM); also the second read of a load in
            E2 (load-store unit page). ITCM: the load-store unit's data-side ITCM load
            (presented from E2 registers), one request. ``core_gnt_o`` (one bit for the whole
            port) depends on registered state only.
fetch       ``fetch_req_i`` (``od_itcm_fetch_req_t``, ITCM only; tie ``req`` low on a DTCM).
            ``fetch_rsp_o.gnt`` depends on registered state only. A *pair* (``pair = 1``)
            reads line ``addr`` from its bank and line ``addr2`` (``addr + 1``, so the other
            bank) from the other bank, under the one grant.
drain       ``drain_req_i``: the store-buffer head, writes only, one request at a time, in
            program order. ``drain_first_i``: the store buffer is full (registered).
AXI slave   ``slv_req_i[b]``: one port per bank (the slave splits beats into per-bank word
            requests and queues them per bank, so it uses whichever bank the core leaves free).
            ``slv_req_i[b].addr`` must select bank ``b``.
debug       ``dbg_req_i``: one port for the TCM, reads and writes. The arbiter takes the
            request into its debug register (``dbg_valid_q`` and the fields) at the end of the
            cycle in which it is presented with the register empty, and arbitrates the
            register: a request presented in cycle ``P`` is a candidate from ``P + 1`` until
            its grant, at whose end the register is emptied (the next request, presented from
            the cycle after the grant, is taken in the same way). The port holds the request
            until the grant as every requester does (asserted: it equals the register).
            ``hold_i`` keeps the register empty. No path runs from ``dbg_req_i`` to an output.
==========  ======================================================================================

Registered state and grants:

* ``force_q``: this cycle is a forced slave slot (below); ``force_o = force_q``.
* ``core_gnt_o = !force_q && !(drain_first_i && drain_req_i.valid)``.
* ``fetch_rsp_o.gnt = !force_q && !core_req_i.valid && !(drain_first_i && drain_req_i.valid)``
  (``core_req_i`` of the ITCM is a registered request of the load-store unit, reserved one cycle
  ahead, so the fetch grant is a function of registered state; the fetch loses the cycle on both
  banks). On a DTCM arbiter the fetch grant output is 0. The grant covers a pair as a whole:
  a data-side ITCM load, an urgent drain or a forced cycle refuses a pair exactly as it refuses
  a single line, and fetch retries in the next cycle (a pair never gets one bank only).
* With the grant, fetch holds bank ``addr[0]`` for its line (``F`` below), and with ``pair`` also
  the other bank for line ``addr2``: in a pair cycle no other requester gets an ITCM bank (with
  a single line, the other bank serves the drain, the slave or debug).
* A loop-buffer hit (``lb_hit`` for ``addr``, ``lb_hit2`` for ``addr2``) changes no decision of
  the arbiter or of the bank controller: the bank is given the fetch read in ``bank_req_o`` as
  for a miss, and ``bank_lb_hit_o[b]`` only turns off the read of its RAM (the macro's chip
  enable; the bank gives no response). So every grant, wait counter, need and forced cycle, and
  every merge and write-back of the bank, falls in the same cycle whether the line came from the
  loop buffer or from the bank, but for a scrub: a hit reads no RAM word and makes none (Checked
  accesses, Scrub; the cycle this can cost: doc/loop_buffer.rst, Summary).
* ``fetch_rsp_o.rdata`` is the data of line ``addr``, ``fetch_rsp_o.rdata2`` that of ``addr2``,
  in the cycle after the grant (the bank of ``addr`` is registered with the grant).

The *candidates* of bank ``b`` are its AXI-slave port and the debug port when the debug request
addresses ``b``: the requesters with a starvation guarantee (below). Selection for bank ``b``,
first match wins (``C``: core request to ``b`` with ``core_gnt_o``; ``F``: fetch request to ``b``
with the fetch grant; ``D``, ``S``, ``G``: drain, slave and debug requests to ``b``; ``busy``:
``bank_busy_i[b]``; ``FW``: the forced winner, ``SW``: the starving winner, and ``D*``, ``S*``,
``G*``: the requests not held back by the partial-write rule, all defined below):

1. ``C``: core read (on a DTCM, core request ``b`` with ``core_gnt_o``; both banks can have
   ``C`` in the same cycle, and then no other requester of the DTCM is granted in that cycle).
2. ``F``: fetch read.
3. ``force_q && FW``: the forced winner (slave or debug).
4. ``busy``: nothing else is granted; the bank writes its held merged word.
5. ``drain_first_i && D*``: drain.
6. ``SW``: the starving winner (slave or debug).
7. ``D*``: drain.
8. ``S*``: AXI slave.
9. ``G*``: debug.

* Order: the *first* candidate of the bank is the one that has waited longer in the
  arbitration (``wait_q[b]`` against ``dwait_q``, which counts the debug request's cycles in the
  arbitration, not its presentation cycle); when both have waited equally, the slave unless
  ``gprio_q[b]``. The other one, if it requests, is the *second*.
* Forced winner: the first candidate, unless the bank is full and the first candidate is a
  partial write: then no candidate is granted and the bank writes a buffered word back in the
  forced cycle (rule 4; the core, fetch and drain are refused too). A busy bank that is not full
  serves any first candidate, a full one its read or full write.
* Starving winner: a candidate whose wait (above) has reached the limit; of two, the first.
* ``gprio_q[b]`` (reset 0): set at the end of a cycle in which both candidates of ``b`` request
  and the slave is granted, cleared when both request and debug is granted; so ties alternate.
* Need: the number of bank cycles that forced slots must give bank ``b`` up to and including a
  candidate's grant, if the core took every other cycle:

  - first candidate: ``1 + (full && it is a partial write)`` (its grant, after a write-back);
  - second candidate: the first one's need, plus 1 (its grant), plus 1 when it is a partial
    write and the bank is full at its turn (full already, or made full by the first one's
    partial write: the bank busy or a word already buffered, ``fill_q``, when the first
    candidate's partial write is granted).

  The need is 1 to 4 (``NeedMax`` = 4: a write-back, the first candidate's partial write, a
  write-back, the second candidate's partial write).
* Wait: ``wait_q[b]`` for the slave request; ``dwait_q + 1`` for the debug request (its
  presentation cycle, spent entering the debug register, counts as a waited cycle).
* Urgent: a candidate with ``wait + need >= L`` (``L != 0``); *near*: ``wait + need + 1 >= L``.
* Partial-write rule: a partial write that another requester starts at the bank may make the
  bank busy and add one to a partial-write candidate's need, so it is held back while a
  candidate could become late by it: the drain's partial write (``D*`` is 0) while a candidate
  of the bank is near; the second candidate's partial write while the first is near. The first
  candidate's own partial write only replaces a part of the second one's need and is never held
  back. Full writes and reads are never held back; the forced
  and starving winners are exempt.
* Scrub rule: a scrub (ECC, below) puts a held word into a bank that held nothing, so it makes
  the bank busy like the drain's partial write, and may add one to a candidate's need (the
  second candidate's write-back when the first one's partial write then fills the buffer; the
  first one's write-back when ``fill_q`` is still set). ``scrub_hold_o[b]``, the OR of the near
  terms of the candidates of bank ``b`` (registered inputs only), therefore holds the bank's
  scrubs back while a candidate of the bank is near.

``drain_gnt_o``, ``slv_gnt_o[b]`` and ``dbg_gnt_o`` are set when their request was selected at its
bank. A core request that holds both banks of a DTCM leaves the AXI slave no slot of that DTCM in
that cycle; the starvation guarantee is unchanged, since a forced cycle refuses ``core_gnt_o`` for
both banks at once (the load-store unit holds its E1 load), and the wait, need and urgency terms
already assume that the core takes every cycle it is granted. A core request on a DTCM is never
refused: the load-store unit presents it only when ``core_gnt_o`` is set (asserted in the arbiter);
it holds its E1 load itself in forced cycles and while the store buffer is full, so that the drain
and the slave get the bank without any combinational grant reaching the pipeline. A data-side ITCM
request that is not granted stays presented (the load waits in E2).

Starvation counters and forced slot
-----------------------------------

``limit_q`` (``STARVE_W`` = 8 bits, reset ``STARVE_LIMIT_RST`` = 10) is loaded from
``limit_wr_i.limit`` when ``limit_wr_i.we``; every arbiter receives the same write (the
``TCMSTARVE`` register of the core-local region, interrupt controller page), so all hold the same
limit ``L``. ``L = 0`` disables forcing, the starving priority and the partial-write rule.

* Per bank, ``wait_q[b]`` (reset 0): the cycles the slave request of bank ``b`` has waited; and
  ``dwait_q`` (reset 0) for the debug request in the debug register. Next value: 0 when there
  is no request or it is granted; otherwise ``min(wait + 1, L)``.
* ``starve_o`` (combinational): some urgent candidate is not granted this cycle.
* ``force_i``: the OR of ``starve_o`` of all three arbiters, formed in ``od_dsp_top`` (a unit
  testbench of one arbiter connects ``force_i`` = ``starve_o`` OR a stand-in for the other two).
* ``force_q`` (reset 0), decided one cycle ahead: next value ``force_i && L != 0``. Forced cycles
  therefore follow one another while a candidate anywhere is urgent and not yet granted (a
  *burst*); all three arbiters see the same ``force_i`` and hold the same ``force_q`` (asserted in
  ``od_dsp_top``, with the limit).

In a forced cycle ``core_gnt_o`` and the fetch grant are 0 (the load-store unit holds its E1
load, seen by ``od_core`` as the registered ``e1_hold``), and every bank gives the cycle to its
forced winner or to the write-back of a buffered word.

Requester side. Every forced cycle gives bank ``b`` one bank cycle, which it uses for the first
candidate's grant or for the write-back that stands before it; either way the need of every
candidate of the bank falls by one. So in a burst ``wait + need`` of a waiting candidate stays
constant, outside a burst it grows by at most one per cycle (by exactly one when the core takes the
bank), and the partial-write and scrub rules keep another requester's partial write and a scrub from
adding to it once the candidate is near. A request presented in cycle ``P`` therefore becomes
urgent, at the latest, in the cycle ``c`` with ``wait + need = L``; the cycles ``c + 1`` to ``c +
need`` are forced and the last one grants it: ``c + need = P + L``. This holds from the first
cycle in which ``wait + need <= L``: for a slave request, its presentation cycle (wait 0, need at
most ``NeedMax``); for a debug request, its first cycle in the arbitration ``P + 1`` (wait 1,
need at most ``NeedMax``), since its presentation cycle is spent entering the debug register.
Hence, for every requester other than the core, reads, full writes and partial writes alike, in
every case of the bank (a full write-back buffer from the drain's or an earlier candidate's
partial writes, the other candidate at the same bank, both):

* AXI slave: with ``L >= NeedMax`` (4; the reset value is 10), a request is granted within
  ``L + 1`` cycles of being presented, at the latest in its eleventh cycle with ``L`` = 10; with
  ``1 <= L < NeedMax``, within ``NeedMax + 1`` = 5 cycles;
* debug: with ``L >= NeedMax + 1`` (5), within ``L + 1`` cycles of being presented (the eleventh
  with ``L`` = 10), at the earliest in the cycle after its presentation; with ``1 <= L <=
  NeedMax``, within ``NeedMax + 2`` = 6 cycles (an urgent request in its first cycle in the
  arbitration, ``P + 1``, takes up to ``NeedMax`` forced cycles after it).

A new candidate never adds to an older one's need: it comes second (it has waited less in the
arbitration), and a tie is broken in the first cycle in the arbitration of both. The design's
assertions check the first bound of each (``a_slv_bound``, ``a_dbg_bound``), and the unit
testbench checks both per request.

Core side: what the guarantee costs. A forced cycle is taken only for a cycle that an urgent
candidate needs, so the core loses, in any ``L + 1`` cycles:

* at most one cycle while every candidate's need is 1: reads and full writes, partial writes
  into a bank whose write-back buffer is not full when the next partial write turns urgent, no
  two candidates at one bank. This is the architecture's one cycle in eleven;
* at most two when the slave (or debug) alone streams partial writes into a bank that the core
  reads in every cycle: each partial write takes two bank cycles (the read, then the merged
  write in a cycle without a request), and the core leaves such a bank no other cycle. Once the
  write-back buffer is full the bursts are two cycles long: a write-back, then the next grant.
  The second buffer word lets a write-back wait for a cycle the core leaves free (a loop's
  branch, a load of the other bank, a stall): free cycles write back before they serve new
  requests, so that with such cycles a partial write costs one forced cycle, as a full write;
* at most ``NeedMax`` = 4 in the worst case: the slave and debug both waiting at such a bank,
  both partial writes, with a full buffer (a burst of four: a write-back, the first grant, a
  write-back, the second grant).

With the reset limit that is 1, 2 or 4 core cycles in 11. Bursts of the three arbiters coincide
(they share ``force_i``), and a burst serves every bank's first candidate, so candidates of
other banks and TCMs ride on it instead of adding bursts of their own. The unit testbench
measures, at the reset limit, the longest burst and the most forced cycles in any eleven
cycles: 4 and 4 over all its seeds (``dv/unit/tcm/run.sh``); in its seed ``pw_stream`` (the slave
streams partial writes into the bank the core reads in every cycle) the core loses 0.182 of its
cycles (2 in 11) with every request granted within 11 cycles, and in ``pw_contest`` (debug
partial writes at the same bank as well) 0.363 (4 in 11). A lower share needs a lower rate of
partial writes into a busy bank, which is software's choice (full-word strobes on the AXI slave
and the debug port take one bank cycle).

At the top level, ``axi_starve`` (``make dv-test DV_TESTS=axi_starve``; the core reads one Y
DTCM bank in every cycle, the slave streams writes with partial strobes and reads into it) gives
in both configurations: longest wait 11 cycles with partial writes (186 requests in npu-control,
195 in sensor-hub met a forced cycle while their bank held a merged word), 309 forced cycles in
a window of about 3,590 cycles, the core losing 8.2 % of its cycles (figure 820 of 909 allowed);
11 cycles and 8.05 % with full strobes. The previous rules (one held word, forced cycles at
least ``L + 1`` apart) gave 22 cycles and 8.0 % there.

No arbitration can guarantee ``L + 1`` for partial writes with fewer lost core cycles: a stream
of partial writes, each granted within ``L + 1`` cycles of the previous one, needs two bank
cycles per ``L + 1`` cycles, and a bank the core reads in every cycle has no cycle to give but
forced ones.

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

ECC
---

With ``Cfg.ecc_en`` (set in both shipped configurations; checked at elaboration by
``od_tcm_bank``, ``od_tcm_ecc`` and ``od_cfg_check``) every 32-bit word of the three TCMs carries
a (39,32) single-error-correcting, double-error-detecting code of the Hsiao kind: each X and Y
DTCM bank word, and each 32-bit half of an ITCM line (the two halves are independent code
words). Encoder ``od_ecc_enc`` and decoder ``od_ecc_dec`` (``rtl/tcm``) sit in the bank
controller, so fetch, core loads (both halves of a dual load, both words of a halfword-aligned
32-bit load), the store-buffer drain, the AXI slave, debug and the read-modify-write merge all
pass the one checked path. With ``Cfg.ecc_en`` clear the check bits are written zero and never
read (the first-release behaviour); the rest of this section assumes it set.

Code
~~~~

A code word is ``{c[6:0], d[31:0]}`` (bit ``32+i`` is check bit ``c[i]``). Data bit ``j`` has the
7-bit column ``H[j]``: the ``j``-th value, counted from 0 in ascending numeric order, among the
7-bit values with exactly three bits set (the first 32 of the 35; ``0x64``, ``0x68`` and
``0x70`` are not used). Check bit ``i`` has the column with only bit ``i`` set::

    H[0..31] = 0x07 0x0B 0x0D 0x0E 0x13 0x15 0x16 0x19 0x1A 0x1C 0x23 0x25 0x26 0x29 0x2A 0x2C
               0x31 0x32 0x34 0x38 0x43 0x45 0x46 0x49 0x4A 0x4C 0x51 0x52 0x54 0x58 0x61 0x62

* Encoding: ``c[i]`` is the XOR of the ``d[j]`` whose ``H[j]`` has bit ``i`` set (15, 15, 14, 14,
  14, 12, 12 data bits for ``i`` = 0..6). The word 0 has the check bits 0.
* Syndrome of a read word ``{c', d'}``: ``s = c' XOR enc(d')`` (7 bits).
* Decoding: ``s = 0``: no error. ``s = H[j]``: data bit ``j`` is flipped back (corrected).
  ``s`` with exactly one bit set: a check bit is in error, the data is right (corrected). Any
  other ``s`` (even weight, the three unused weight-3 values, weight 5 or 7): uncorrectable;
  the data is passed on as read, flagged.
* Poison: ``c = enc(d) XOR 0x03``. It decodes as uncorrectable with syndrome ``0x03`` until the
  word is written again.

RAM word layout (``od_tcm_pkg``: ``ECC_CW_W`` = 39, ``DTCM_CHECK_W`` = 7, ``ITCM_CHECK_W`` = 14):
a DTCM bank word is one code word, 39 bits (one ``fakeram7_2048x39`` column in npu-control);
an ITCM line is ``{cw_hi, cw_lo}``, 78 bits, ``cw_lo = {c_lo, line[31:0]}`` in bits [38:0] and
``cw_hi = {c_hi, line[63:32]}`` in bits [77:39]. npu-control tiles an ITCM bank of 4096 x 78
onto 2 x 2 ``fakeram7_2048x39`` (one code word per column), sensor-hub onto 2 x 3
``fakeram7_256x32`` (96 bits, 18 tied low); synthesis removes no macro column
(``syn/*/macros.mk``).

Checked accesses
~~~~~~~~~~~~~~~~

A RAM read is checked when the TCM's check enable (``ECCCTRL``, reset on) is set. A read served
from the write-back buffer (bypass) is not checked: a buffered word was built by the bank and is
never in error. Per access, each code word read from the RAM is in one of three states: clean,
corrected, uncorrectable. With the check enable clear the data is passed on as read, nothing is
reported, and merges use the data as read; the encoder still writes valid check bits.

Reads (``rsp.rvalid``): ``rsp.rdata`` carries the corrected data in the cycle after the grant, as
without ECC: the decoder and corrector are in line on the RAM output (before the bypass
multiplexer), so **a corrected read costs no cycle** and an error-free read costs no cycle. The
response carries ``err`` (``od_dtcm_rsp_t.err``: 1 bit; ``od_itcm_rsp_t.err``: 2 bits, ``[k]`` for
the half ``k`` of the line): the code word is uncorrectable. The fetch port has ``err`` and
``err2`` (2 bits each, lines ``addr`` and ``addr2``). What each requester does with ``err``:

==================  ============================================================================
requester           uncorrectable word
==================  ============================================================================
core load           precise load access fault, ``mtval`` = the load's access address (of the
                    half for a dual load; the access address also when only the word of the
                    upper halfword is in error), in the priority of doc/lsu.rst after the PMP
                    denials and with the AXI bus error. Every word read for the load counts,
                    those whose bytes the store buffer forwards included. A data-side ITCM load
                    checks the half of the line that holds its word.
fetch               the 4-byte fetch word of the half is a fault word (``fl_fault_o``, zero
                    data), exactly like a PMP-denied word: an instruction with a parcel in it
                    takes an instruction access fault when it reaches W and would commit
                    (``mtval`` its PC); nothing happens on a wrong path. A fault word is never
                    kept in the loop buffer as valid code (doc/loop_buffer.rst: lines with a
                    fault word are not allocated).
AXI slave read      that beat only answers SLVERR (data as read); the other beats OKAY
debug read          the access ends with ``ERR_ECC`` (code 7, doc/debug.rst)
==================  ============================================================================

Partial writes. The merge builds the merged word from the write's bytes and the corrected base
word (from the write-back buffer when it holds the index, else the decoded RAM word), and the
encoder computes the check bits of the merged word. When the base RAM word is uncorrectable:

* drain (core partial store, imprecise): the merged word is written with poisoned check bits, so
  it stays uncorrectable; ``ECCSTAT.UEP`` is set, which raises the ECC-uncorrectable interrupt
  source (ID ``N+4``) when enabled. The store itself has committed long before;
* AXI slave: the word is not written (it stays as it was); the bank answers ``err`` on the
  slave response of the bank (``rvalid`` 0) in the merge cycle; the burst's B response is SLVERR
  and is sent at the earliest in the cycle after the merge of the burst's last partial word;
* debug: the word is not written; the access ends with ``ERR_ECC``.

Scrub. A read (any requester) whose RAM word was corrected, with no uncorrectable half, writes
the corrected word back through the bank's write-back buffer: in the response cycle the
corrected word enters the buffer as a held word when the bank holds nothing (no merge, no held
word), is presented no write in that cycle and its arbiter does not hold scrubs
(``scrub_hold_i``: a slave or debug candidate of the bank is near, scrub rule of the arbiter);
otherwise no scrub is made (the word is corrected again at its next read). A scrub word is a
held word like a merged one: ``busy_o`` is set until it is written in the bank's next cycle
without a request, reads of its index bypass to it, a partial write merges into it, a full write
drops it. A scrub never delays a core-class read, and it costs the drain, slave and debug at most
the one write-back cycle a held word costs; since the arbiter does not choose it, the scrub rule
keeps it from the cycles in which that write-back would make a candidate late (without the rule
``od_tcm_arb_dtcm_bound_sensor`` finds a debug partial write granted in its sixth cycle at
``L`` = 4, the only candidate of its bank: a scrub into the empty bank, made when its wait was 2
and its need 1, set ``busy`` while ``fill_q`` was still set, and its need became 2). The merge of
a partial write never scrubs separately: its merged word, encoded afresh, is the correction. A
fetch read that hit the loop buffer reads no RAM word, so it is neither checked nor scrubbed: a
corrected ITCM word is scrubbed by the first read that takes it from the RAM (a loop-buffer
miss, a data-side load, the AXI slave or debug).

Cost, for the interrupt-latency worst case (doc/trap.rst): a corrected access costs **0
cycles** for every requester; the scrub write-back of a corrected vector or handler line makes
the ITCM bank busy for one cycle, which can delay a store-buffer drain to that bank by one bank
cycle exactly like a held merged word (the drain variation the trap page already lists).

Interrupt vector read: the vector word is taken from the fetch line like any fetch word; an
uncorrectable vector word is used as read (no fault is defined for the implicit read); it is
counted and recorded (requester fetch) like every error. Software that cares checks ``ECCREC``
in the handlers it can reach.

Error reporting: ``od_tcm_ecc``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every bank reports, in the cycle its decoder sees it, each corrected or uncorrectable code word
(``evt_o``: corrected, uncorrectable, syndrome and half of the first failing half, RAM index,
requester, merge). Requester codes (``od_tcm_pkg::od_tcm_src_e``): 0 core load, 1 fetch, 2 drain,
3 AXI slave, 4 debug. Fetches on a wrong path and loads killed in E2 are reported too (the RAM
was read). ``od_tcm_ecc`` (one instance in ``od_dsp_top``) holds the core-local registers of the
ECC (offsets ``0x3100`` to ``0x31FF``, doc/irq.rst, Register map), the injection, the
initialization commands and the two interrupt source inputs:

* counters ``ECCCNT[t]`` per TCM ``t`` (0 ITCM, 1 X DTCM, 2 Y DTCM): corrected and uncorrectable
  code words, 16 bits each, saturating at ``0xFFFF``; a cycle adds the number of code words of
  that kind reported by the TCM's banks in that cycle (0 to 4 for the ITCM, 0 to 2 for a DTCM);
* ``ECCSTAT.CEP`` is set by every corrected word (input of source ``N+3``, ECCCE), and in the
  cycle after each instruction-cache parity event (``ic_perr_i``, doc/icache.rst, Parity errors),
  which changes no counter and no record here;
  ``ECCSTAT.UEP`` by an uncorrectable base word of a drain merge (input of source ``N+4``,
  ECCUE), the only uncorrectable error no requester is told of. Both are cleared by writing 1;
  an event wins over a clear in the same cycle;
* the record ``ECCREC``/``ECCRECOFF``: the first error after the record was clear, replaced once
  by a later uncorrectable error when it holds a corrected one. Of several errors in one cycle
  the record takes an uncorrectable one before a corrected one, then the lower TCM number, the
  lower bank, the lower half;
* injection: ``ECCINJ`` arms a one-shot error: at the next RAM write (any origin: full write,
  merged word, held-word write-back, scrub, initialization) of the selected bank of the selected
  TCM, the 39-bit code word of the selected half (ITCM; a DTCM word has one) is written XOR the
  39-bit mask ``{ECCINJHI[6:0], ECCINJLO}``, and ``ECCINJ.ARM`` clears at the end of that cycle.
  A mask with one bit set gives a corrected word, with two an uncorrectable one. Tests inject
  through these registers; the backdoor writes valid check bits only.

Initialization engine
~~~~~~~~~~~~~~~~~~~~~

One engine per TCM (in each ``od_tcm_bank``, both banks of a TCM in lockstep) writes the word 0
with its check bits (0) to every word of both banks, RAM index 0 upward, one word per bank and
cycle. It runs

* after reset release when the boot input ``ecc_init_i`` of ``od_dsp_top`` is 1, for all three
  TCMs. The input is a boot strap: a register of ``od_dsp_top`` without reset takes it in every
  clock cycle, in reset too, and the engines see the register, so the value that counts is the
  port's in the last cycle before the core reset is released (the reset synchronizer releases
  two clock cycles after ``rst_ni`` rises; the strap must be stable from before ``rst_ni`` rises
  to the first cycle after the release). The port has no path to logic other than that register;
* on a core-local command (``ECCINIT``: a write with bit ``t`` set starts TCM ``t``; ignored while
  that engine runs).

While an engine runs (``init_busy``), its TCM's arbiter grants nothing to anyone (core, fetch,
drain, AXI slave, debug): the requests wait (the load-store unit holds its E1 DTCM loads, its
``tcm_force_i`` is ORed with the X and Y DTCM engines' busy); the TCM's wait counters see no
request (they restart from 0, so the starvation bound counts from the end of the
initialization) and no forced cycle is raised for that TCM; the AXI slave keeps accepting AXI requests into its queues and never
waits on the AXI master port. The start drops the bank's merge and held words (they would be
overwritten by zero). Fixed time, ``W`` = words per bank (npu-control: ITCM 4096, X and Y DTCM
8192; sensor-hub: 512 each):

* after reset: the engine writes index ``k`` in cycle ``k`` (cycle 0 is the first cycle after the
  core reset release), and the TCM grants requests from cycle ``W`` on: 4096 / 8192 cycles in
  npu-control, 512 in sensor-hub. With ``ecc_init_i`` = 1 the first fetch from the ITCM is
  granted in cycle 4096 (512), so a program in the ITCM must be loaded through the AXI slave
  after that (or the core boots from AXI space);
* on a command written in cycle ``c`` (the register write acts at the end of ``c``): index ``k``
  in cycle ``c + 1 + k``, the TCM grants from cycle ``c + 1 + W``. A request granted in cycle
  ``c`` completes normally; a partial write granted in cycle ``c`` or a merged word still held is
  lost (the word becomes 0 anyway). ``ECCINIT`` shows the engine running and, from the cycle
  after it ends, done. Software that initializes the ITCM runs from AXI space.

Ports added to the bank and arbiter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``od_tcm_bank``: ``src_i`` (``od_tcm_src_e``, the arbiter's requester of ``req_i``), ``chk_en_i``
(the TCM's check enable), ``inj_i`` (``od_tcm_inj_t``: valid for this bank, half, mask),
``inj_used_o`` (the injection was applied this cycle), ``init_start_i`` (pulse), ``boot_init_i``
(``ecc_init_i``), ``init_busy_o`` (registered, or the boot request in the first cycle),
``evt_o`` (``od_tcm_ecc_evt_t``). ``rsp_o.err`` as above. ``od_tcm_arb``: ``bank_src_o``
(requester per bank), ``hold_i`` (the TCM's ``init_busy``: no grant, counters frozen; from
registers), and every response port passes ``err`` of its bank: a read's ``err`` with
``rvalid``, a partial write's merge ``err`` (``rvalid`` 0) to the port whose partial write was
granted in the previous cycle.

Timing
------

The core request on a DTCM is the end of the AGU path: the per-bank ``valid`` of
``core_req_i`` (from the AGU address and upper-halfword address, bit 2 of each) selects the RAM
address and enable through one 2:1 mux level (core versus the registered or
early non-core requests, whose own priority is resolved in parallel). ``core_gnt_o``, the fetch
grant, ``force_o`` and ``bank_busy_i`` come from flops. ``starve_o`` and the grants depend on the
core request and end in flops (the wait counters, the contest bits, ``force_q`` of every
arbiter, the requesters' queues). The order, need, urgent, near, starving, forced-winner and
partial-write terms are functions of flops and of the held requests (registered in their
requesters), resolved in parallel with the core request; only the final ``starve_o`` AND with
the grant depends on it.

The layout times every port of the arbiter with 30 % of the cycle as input and output delay
(doc/timing.rst, Layout), which leaves a path from an input port to an output port about 1,000
ps, so the arbiter keeps the inputs that reach its outputs at the end of its logic:

* the debug request reaches only the debug register (Requesters and priority);
* the compares of wait plus need against the limit are made for every need (0 to 7) from the
  wait counters and the limit alone, and the need of the cycle selects one;
* the decision of each bank (the choice among drain, slave and debug, and the urgent and near
  terms) is made for each of the eight values of three input-port bits, the slave request's
  ``valid``, whether it is a partial write, and ``bank_busy_i[b]``, from flops, the debug
  register and the drain request; those three bits select one decision through an 8:1
  multiplexer, and ``hold_i`` clears it;
* the core and fetch requests enter last through one priority level, the data of the selected
  request through one AND-OR and one 2:1 multiplexer.

Read data passes the bank bypass mux and one
bank-select mux before the requester. The loop-buffer hit of fetch (late in F1) reaches only
the ITCM RAM enable and the bank's response flop: one AND with the registered fetch grant and
the F1 bank select in the arbiter, one AND-OR in the bank; no grant, no merge or write-back
decision and no write data depends on it.

Measured after synthesis (ASAP7 slow corner, 2.5 ns): the arbiter (X DTCM) with ports timed as
registered (``make synth-unit UNIT=od_tcm_arb CFG=npu``, and ``CFG=sensor`` alike) +1545.8 ps
worst slack, the slave wait counter through the order compare and the need into ``fill_q``,
2,289 cells; with the layout's port budgets (``make synth-unit UNIT=od_tcm_arb CFG=sensor
OD_UNIT_IO_PCT=30 SYN_NUM_CORES=2``) every port-to-port path +372.8 ps or more (the drain
request to ``bank_req_o``); the ITCM arbiter through its layout wrapper (``UNIT=od_pnr_itcm_arb``,
the same options) +348.5 ps or more, 3,014 cells (doc/timing.rst, Units). The bank with ECC (``make -f syn/syn.mk
synth-unit UNIT=od_tcm_bank CFG=npu``, with the ``lb_hit_i`` port): +1090 ps, the RAM macro's
read data through the decoder and corrector, the merge multiplexer and the encoder to the macro's
write data; the read data through the decoder to ``rsp_o`` +1434 ps (registered-port budget), to
the macro's chip enable (a dropped merge) +1194 ps; worst input to a register or the macro +1612
ps; 2,520 cells including the macro tiles
(before ECC: +1802 ps, the merge index register through the buffer compare to the write data,
1,509 cells). The in-line correction therefore fits the bank's cycle with a third of it to spare;
the load-store unit's and fetch's paths after the bank response were not re-timed by a
whole-design run here. The Y DTCM instances (the X DTCM's module and parameters) and the ITCM
bank were not synthesized separately here, nor the bank in sensor-hub.

od_tcm_arb
----------

Parameters: ``Cfg`` (``od_pkg::od_cfg_t``), ``Tcm`` (``od_tcm_pkg::od_tcm_e``: ``TCM_ITCM``,
``TCM_XDTCM``, ``TCM_YDTCM``), ``req_t`` and ``rsp_t`` (``od_itcm_req_t``/``od_itcm_rsp_t`` for the
ITCM, ``od_dtcm_req_t``/``od_dtcm_rsp_t`` for a DTCM), ``core_req_t`` and ``core_rsp_t`` (default
``req_t``/``rsp_t``; ``od_dtcm_core_req_t``/``od_dtcm_core_rsp_t`` for the DTCMs of ``od_dsp_top``).
The number of core requests ``CoreN`` is ``$bits(core_req_t) / $bits(req_t)``, 1 or ``NB``
(checked at elaboration): with 1 the request goes to the bank its address selects, with ``NB``
request ``b`` goes to bank ``b``. ``NB`` = ``od_tcm_pkg::TCM_NUM_BANKS`` = 2.

==================  ===  =======================  ================================================
port                dir  type                     meaning
==================  ===  =======================  ================================================
``clk_i``           in   ``logic``                clock
``rst_ni``          in   ``logic``                asynchronous reset, active low
``core_req_i``      in   ``core_req_t``           core reads (DTCM: one per bank, LSU E1 loads
                                                  and second reads; ITCM: data-side load)
``core_gnt_o``      out  ``logic``                core request accepted (registered state)
``core_rsp_o``      out  ``core_rsp_t``           core read data, the cycle after the grant
                                                  (DTCM: one response per bank)
``fetch_req_i``     in   ``od_itcm_fetch_req_t``  fetch line request (ITCM; tie 0 on a DTCM)
``fetch_rsp_o``     out  ``od_itcm_fetch_rsp_t``  ``gnt`` (registered state); ``rdata`` and
                                                  ``rdata2`` (pair) the cycle after a granted
                                                  request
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
``bank_lb_hit_o``   out  ``logic [NB-1:0]``       the bank's request is a fetch read that hit
                                                  the loop buffer: no RAM read
``bank_busy_i``     in   ``logic [NB-1:0]``       bank holds a merged word not yet written
``bank_rsp_i``      in   ``rsp_t [NB-1:0]``       bank read data
``scrub_hold_o``    out  ``logic [NB-1:0]``       a candidate of the bank is near: no scrub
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

Assertions: one-hot selection per bank; core request is a read; a per-bank core request
selects its bank; on a DTCM a core request has
``core_gnt_o``; drain, slave and debug requests stay stable until granted; slave requests select
their bank; a busy bank is given no partial write, and outside core-class reads only a forced
candidate; a forced
cycle serves a candidate at every idle bank that has one, and at every bank either its first
candidate or a write-back; one first candidate per bank; no drain partial write
while a candidate of its bank is near; with no limit write during the wait, every slave request
is granted when its wait reaches ``L`` with ``L >= 4``, every debug request when its wait (its
cycles in the arbitration and its presentation cycle) reaches ``L`` with ``L >= 5``; the debug
register equals the port while it holds a request; offsets are inside the region.

od_tcm_bank
-----------

Parameters: ``Cfg``, ``Tcm``, ``req_t``, ``rsp_t`` (as for the arbiter). The RAM is
``od_ram_1p`` named ``u_ram`` with ``Depth`` = words per bank and ``Width`` = data plus check bits.

================  ===  ==========  =================================================================
port              dir  type        meaning
================  ===  ==========  =================================================================
``clk_i``         in   ``logic``   clock
``rst_ni``        in   ``logic``   asynchronous reset, active low
``req_i``         in   ``req_t``   request selected by the arbiter (bank bit of ``addr`` ignored)
``lb_hit_i``      in   ``logic``   ``req_i`` is a fetch read that hit the loop buffer (ITCM; 0 on
                                   a DTCM): the RAM is not read
``busy_o``        out  ``logic``   registered: a merged word is not yet written to the RAM
``scrub_hold_i``  in   ``logic``   the arbiter holds scrubs (a candidate of the bank is near)
``rsp_o``         out  ``rsp_t``   ``rvalid``/``rdata`` the cycle after a read
================  ===  ==========  =================================================================

State: the merge (valid, word index, byte enables and data of the partial write that read its
word in the previous cycle) and the write-back buffer (``HoldN`` = 2 entries of valid, word
index and merged word). In a merge cycle the merged word is built from the buffered word of the
same index if there is one, else from the RAM output; it is written at once when no request is
presented, else it updates its buffer entry or takes the lowest free one. A cycle with neither
a request nor a merge writes back the lowest valid entry. A full write drops the entry of its
index (and a merge of its index in the same cycle). ``lb_hit_i`` turns off the RAM enable of
its read and the read's response (no ``rvalid``, bypass, check or scrub: the RAM output keeps
the word of the last read); every other decision takes the request as a read, so a hit
cycle neither writes a merged word nor a buffered one. ``busy_o`` is ``merge + valid entries != 0``
from registers; the arbiter keeps that sum at most ``HoldN`` (asserted in the bank: no partial
write when it is ``HoldN``). A read of a buffered index, or of the index merging in the same cycle,
registers a one-hot entry select and returns that entry's word in the next cycle (one
multiplexer after the RAM output). Control state (merge valid, entry valid bits, read valid
and bypass flag) is reset; the merge data, the entries and the bypass select are written with
enables. Assertions: no partial write while busy, a kept merged word finds an entry, each index
buffered at most once, a read selects at most one entry, ``lb_hit_i`` only with a read.

Top-level connection
--------------------

``od_dsp_top`` connects, per TCM: ``g_*[b].u_bank.req_i = bank_req_o[b]``, ``bank_busy_i[b] =
busy_o``, ``bank_rsp_i[b] = rsp_o``, ``scrub_hold_i = scrub_hold_o[b]``, ``lb_hit_i =
bank_lb_hit_o[b]`` (ITCM; tied to 0 on the DTCM banks); ``force_i`` of every
arbiter is ``u_itcm_arb.starve_o | u_xdtcm_arb.starve_o | u_ydtcm_arb.starve_o``; ``limit_wr_i`` is
the same for all three (the ``TCMSTARVE`` write of ``u_irq``, which reads back
``u_itcm_arb.limit_o``); the load-store unit's ``tcm_force_i`` is ``u_xdtcm_arb.force_o`` (all three
are equal); ``drain_first_i`` of all three is the load-store unit's ``sb_full_o``. Until the debug
unit is at the top level, the debug request ports are tied to ``'0``.
