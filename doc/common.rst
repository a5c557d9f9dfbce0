Common cells
============

``rtl/common`` holds the technology wrappers and the small shared cells of the core complex:
synchronizers, the reset synchronizer, the combined reset, the handshake clock-domain crossing,
the reset-domain handshake, the FIFO, the two arbiters, the leading-zero count, the carry-save reduction tree, the iteration sequencer, the
clock gate and the two RAM wrappers. Every clock or reset
crossing, every RAM and every clock gate of the design goes through these cells, so the technology
mapping and the crossing rules live in one place. ``rtl/common/common.f`` lists the files in
dependency order.

Conventions shared by all cells:

* Clocks are ``clk_i`` (``clk_src_i``/``clk_dst_i`` for the crossing), resets are active low and
  asynchronous (``rst_ni``); control state is reset, storage and data registers are written with
  an enable and are not reset.
* Valid/ready handshakes: a word moves in a cycle where valid and ready are both set. A producer
  keeps a presented word, unchanged, until it is taken; the cells assert this on the words they
  present and, where the rule is part of the protocol, on the words they receive.
* The cells are generic: they take no ``Cfg`` parameter. Parameters are checked at elaboration
  (generate ``$error``). Concurrent assertions sit at the end of each module under
  ``ifndef SYNTHESIS``; the combinational cells (``od_lzc``, ``od_arb_fixed``) use deferred
  immediate assertions (``assert final``) because they have no clock; so does ``od_csa_tree``.
* No cell uses ``/`` or ``%`` on signals, and no cell searches an array: priority selection is a
  log-depth prefix tree.

Synchronizer: od_sync
---------------------

=====================  =====================================================================
port                   meaning
=====================  =====================================================================
``clk_i``              destination clock
``rst_ni``             destination reset
``d_i[Width]``         asynchronous input
``q_o[Width]``         synchronized output
=====================  =====================================================================

Parameters: ``Stages`` (at least 2, default 2), ``Width`` (default 1), ``ResetValue`` (value of
every stage in reset). Each bit passes through ``Stages`` flops named ``sync_q``; ``q_o`` is the
last. Latency is ``Stages`` cycles, plus up to one cycle of sampling uncertainty in silicon. Bits
are synchronized independently, so a multi-bit ``d_i`` is only safe for Gray-coded or toggle
signals, or for values held stable for ``Stages`` cycles. Interrupt inputs use one ``od_sync`` bit
per source; edge detection follows it.

Assertions: out of reset for ``Stages`` edges, ``q_o`` equals ``d_i`` of ``Stages`` cycles
earlier (a counter of edges since the last reset enables the check, so a reset pulse shorter than
a cycle is handled); during reset ``q_o`` is ``ResetValue``.

Reset synchronizer: od_rst_sync
-------------------------------

=====================  =====================================================================
port                   meaning
=====================  =====================================================================
``clk_i``              clock of the domain that receives the reset
``rst_ni``             asynchronous reset request
``test_mode_i``        scan test: ``rst_no`` follows ``rst_ni`` directly
``rst_no``             reset of the domain
=====================  =====================================================================

Parameter: ``Stages`` (at least 2, default 2). A chain of ``Stages`` flops is cleared
asynchronously by ``rst_ni`` and fills with ones from a constant 1 input. ``rst_no`` therefore
falls as soon as ``rst_ni`` falls (no clock needed) and rises on the ``Stages``-th rising edge
after ``rst_ni`` rose, so every flop of the domain leaves reset in the same cycle and the release
meets recovery and removal timing. Only the release is asynchronous to ``clk_i``. In test mode a
2:1 mux passes ``rst_ni`` straight through so the tester controls the reset.

Assertions: ``rst_no`` is low after ``rst_ni`` fell and while it stays low; ``rst_no`` equals
"``Stages`` edges seen since the last reset request" (a counter, which also catches a reset
pulse shorter than a cycle); in test mode ``rst_no`` equals ``rst_ni``.

Handshake crossing: od_cdc_handshake
------------------------------------

=================================  =========================================================
port                               meaning
=================================  =========================================================
``clk_src_i``, ``rst_src_ni``      source clock and reset
``src_valid_i``                    source word valid
``src_ready_o``                    the crossing takes the source word
``src_data_i`` (``T``)             source word
``clk_dst_i``, ``rst_dst_ni``      destination clock and reset
``dst_valid_o``                    destination word valid
``dst_ready_i``                    the destination takes the word
``dst_data_o`` (``T``)             destination word
=================================  =========================================================

Parameters: ``T`` (type of the word, default ``logic [31:0]``), ``SyncStages`` (at least 2,
default 2).

Protocol: two-phase (toggle). A source handshake loads ``src_data_i`` into the source register
``src_data_q`` and toggles the request flop ``src_req_q``. The toggle reaches the destination
through ``od_sync``; ``dst_valid_o`` is set while the synchronized request differs from the
destination acknowledge flop ``dst_ack_q``. A destination handshake toggles ``dst_ack_q``, which
returns through a second ``od_sync``; ``src_ready_o`` is set while the request equals the
synchronized acknowledge. Two-phase needs two synchronizer passes per word where four-phase needs
four, and both ready and valid come from flops only (no combinational path across the crossing).

Only the two toggles pass through synchronizers. The word is held in ``src_data_q`` from the
source handshake until the acknowledge has returned and is used by the destination only after the
request has been synchronized, so ``dst_data_o`` is ``src_data_q`` without a destination
register. The SDC treats the path from ``src_data_q`` of each instance as a crossing: a max delay
(datapath only) of one destination clock period to the destination flops, and the inputs of the
two first-stage flops (``sync_q[0]`` in the RTL; the synthesized netlist names a flop after the
net it drives, ``sync_d``) as asynchronous.

Timing: ``SyncStages`` destination cycles from the source handshake to ``dst_valid_o``; one
destination cycle plus ``SyncStages`` source cycles from the destination handshake to
``src_ready_o``. One word is in flight at a time; with both sides always ready a word takes at
most ``SyncStages + 2`` cycles of each clock (measured: 30.0 ns per word between 100 MHz and
400 MHz in either direction, 17.4 ns between 3.3 ns and 3.7 ns clocks). The debug port is the
only user; its APB transfer waits with PREADY low meanwhile.

Reset: both domains are reset together (each released by its own ``od_rst_sync``). A reset of one
side alone can lose or repeat a word, so the top level resets both sides from one source.

Assertions: source word held until taken; ``src_data_q`` stable while the crossing is busy;
destination word held until taken; after a destination handshake ``dst_valid_o`` drops (each word
is delivered once).

Combined reset: od_rst_both
---------------------------

=====================  =====================================================================
port                   meaning
=====================  =====================================================================
``clk_i``              clock of the flops that the combined reset serves
``rst_a_ni``           first reset, released in ``clk_i`` (an ``od_rst_sync`` output)
``rst_b_ni``           second reset, released in ``clk_i`` (an ``od_rst_sync`` output)
``test_mode_i``        scan test: ``rst_no`` is ``rst_a_ni | rst_b_ni`` directly
``rst_no``             reset asserted only while both inputs are asserted
=====================  =====================================================================

Parameter: ``Stages`` (at least 2, default 2). The reset of state that survives either reset
alone and is cleared only when both are asserted (power-on, or both sides reset together): the
debug configuration and the tags and synchronizers of the reset-domain handshakes. The OR of
two active-low resets is not glitch-free: when one input is released (at a clock edge) just as
the other asserts (at any time), the OR falls for the overlap only, a pulse as short as the
overlap, shorter than a flop's minimum reset pulse, which ends with a release at no controlled
time. The cell therefore samples the request ``rst_a_ni | rst_b_ni`` with a chain of ``Stages``
flops of ``clk_i`` (``sync_q``, no reset: they are the reset) and drives ``rst_no`` from the
last flop:

* ``rst_no`` falls on the ``Stages``-th rising edge after both inputs are low, plus up to one
  edge of sampling uncertainty in silicon (an input asserts asynchronously, so the first stage
  may go metastable and the second resolves it); it rises on exactly the ``Stages``-th rising
  edge after either input rises (the inputs are released at clock edges).
* ``rst_no`` changes only at rising clock edges, as a flop output, so its assertion and release
  meet recovery and removal timing like the output of ``od_rst_sync``, and every assertion lasts
  at least one cycle. An overlap of the two input resets shorter than a cycle asserts it for
  whole cycles or not at all.
* It needs the clock: the output is defined ``Stages`` edges after the clock starts, so the two
  inputs must be asserted together for at least ``Stages + 1`` cycles of a running clock at
  power-on (the releases of ``od_rst_sync`` need the clock too). No other cell relies on an
  initial value of the chain.

In test mode a 2:1 mux passes ``rst_a_ni | rst_b_ni`` so the tester controls the reset. The SDC
marks the first stage (``sync_q[0]``) as asynchronous, like an ``od_sync`` input.

Assertions: once the request has been low (high) at ``Stages + 1`` rising edges in a row,
``rst_no`` is low (high), written over sampled repetitions so that no initial value of the chain
is assumed; the release edge: once the request has been low at ``Stages`` edges in a row and is
then seen high, ``rst_no`` stays low at that edge and the next ``Stages - 1`` edges and is high
at the edge after (the release on exactly the ``Stages``-th edge, in zero-delay simulation); in
test mode ``rst_no`` equals the request. The proof (``od_rst_both.sby``, Stages 2
and 3, inputs changing between clock edges) shows the same two bounds from ``Stages`` edges in
a row, that ``rst_no`` is the request as sampled at the ``Stages``-th last rising edge (which
gives the release edge) and the bypass; that ``rst_no`` changes only at clock edges is its
structure (a flop output).

Reset-domain handshake: od_rdc_handshake
----------------------------------------

=================================  =========================================================
port                               meaning
=================================  =========================================================
``clk_i``                          the clock of both sides
``rst_src_ni``                     requester reset
``rst_dst_ni``                     responder reset
``rst_both_ni``                    reset asserted only while both are (``od_rst_both``)
``src_idle_o``                     register: a request may be started
``src_start_i``                    start a request with ``src_req_i`` (only with
                                   ``src_idle_o``)
``src_req_i[ReqW]``                the request word
``src_busy_o``                     register: the request is presented
``src_end_o``                      the request ends in this cycle
``src_ok_o``                       with ``src_end_o``: answered (``src_rsp_o``), else the
                                   responder is or was reset
``src_rsp_o[RspW]``                the answer
``src_dst_live_o``                 the responder is out of reset (synchronized)
``dst_src_live_i``                 0: the requester is in reset, as a synchronizer of the
                                   user's shows it in ``clk_i`` (changes at clock edges)
``dst_ready_i``                    the responder can take a request in this cycle
``dst_take_o``                     the responder takes the request in this cycle
``dst_req_o[ReqW]``                the request word (held while presented)
``dst_busy_o``                     register: a taken request is being answered
``dst_done_i``                     the responder answers with ``dst_rsp_i`` (only with
                                   ``dst_busy_o``)
``dst_rsp_i[RspW]``                the answer
=================================  =========================================================

Parameters: ``ReqW`` and ``RspW`` (payload widths, at least 1), ``Stages`` (synchronizer
flops, at least 2, default 2). One request at a time between two sides of one clock whose
resets are independent: a requester reset by ``rst_src_ni`` (the debug reset released in the
core clock) and a responder reset by ``rst_dst_ni`` (the core reset). Each side may be reset at
any time while the other runs, and neither reset may change a flop of the other side between
clock edges. Users: the debug unit's operations (``od_dbg_exec`` to ``od_dbg_access``,
doc/debug.rst, Resets) and the trace window's APB accesses (``od_trace_apb`` to
``od_trace_regs``, doc/trace.rst, Registers).

Protocol. The requester presents a level start (``src_busy_o``) and a tag that alternates per
request; both reach the responder through a two-bit ``od_sync`` (``u_sync_req``, reset by
``rst_both_ni``). The responder holds its answer in a register with a done flag and the tag of
the request it answers; the done flag, that tag and the responder's out-of-reset flag reach the
requester through a three-bit ``od_sync`` (``u_sync_rsp``, reset by ``rst_src_ni``, the live
flag resetting to 1, so that right after a requester reset the responder is not taken for one in
reset). Only these five bits are synchronized; the request word and the answer are registers
that hold their values while the other side reads them.

* Requester. ``src_start_i`` loads the request register and sets the busy flop; from the next
  cycle the request is presented. The user starts a request only while ``src_dst_live_o`` is set
  (asserted). ``src_idle_o`` is low for ``WaitN`` = 2 x ``Stages`` + 3 cycles after a requester
  reset is released (7 for ``Stages`` = 2), so a done flag that the responder set for a request of
  the same tag before it saw the requester reset has been cleared and has left the synchronizer
  when the next request starts; in addition the requester takes a done flag only after it has
  seen the synchronized done flag low during its request (the take clears it for at least a
  cycle). It ends (``src_end_o``) in the first cycle in which the
  synchronized done flag shows the request's tag (``src_ok_o`` = 1, ``src_rsp_o`` is the
  answer) or the synchronized live flag is low (``src_ok_o`` = 0); the busy flop falls at the
  end of that cycle. One cycle later (the end flop) the tag toggles; ``src_idle_o`` is set from
  the cycle after that, so the tag of the next request is set at least one cycle before its
  start rises and held while it is up.
* Responder. ``dst_take_o`` is set when the responder has been out of reset for a cycle (its
  live flop), the synchronized start was low at some cycle at least ``DstWaitN`` = 2 x
  ``Stages`` + 1 cycles (5) after its reset was released (its armed flop: a start that the
  requester raised before it saw the responder reset, and that it therefore ends without the
  answer, has reached the responder by then and is never taken, while a start raised after the
  requester saw the responder out of reset arrives later and is taken),
  the synchronized start is set, the synchronized tag equals that of the cycle before,
  ``dst_src_live_i`` and ``dst_ready_i`` are set, no request is being answered
  (``dst_busy_o``) and no answer is held with the synchronized tag. The take clears the done
  flag and records the tag; ``dst_busy_o`` is set from the next cycle. ``dst_done_i`` loads the
  answer register, clears ``dst_busy_o`` and sets the done flag with the recorded tag, unless
  ``dst_src_live_i`` is low or was low since the take (the request outlived a requester reset:
  its answer is dropped and no done flag is set). ``dst_src_live_i`` low clears the done flag at
  clock edges.

Latency: the responder can take a request two cycles after its start is presented; the
requester ends two cycles after the done flag is set; the tag cycle follows the end; after a
reset of the requester the first request waits ``WaitN`` cycles from the release. Each
synchronized bit may arrive one cycle later in silicon (sampling uncertainty). In the debug unit
an operation therefore costs its own cycles plus four (doc/debug.rst, Accesses and latency).

Ordering (why no reset loses or corrupts a word, and why the bits may skew):

* Gray order of start and tag. The two bits of ``u_sync_req`` are synchronized independently,
  so either may arrive one cycle after the other. The tag changes only with the start low, one
  cycle after it fell and at least one cycle before it rises; a requester reset changes only the
  start (it falls). The responder takes only with a tag that has been the same for a cycle, so
  whichever way each bit resolves, it never sees a start with the tag of another request: a
  request is never taken twice (after a responder reset, when no answer is held, an old tag
  would be taken as new) and never with a wrong tag. The done flag and its tag change together
  only when the flag rises; the requester waits for one tag value, so a skew there delays the
  end by a cycle and never makes one.
* Requester reset. It clears the busy, end and idle flops at any time, so the start falls. The
  request register has no reset and loads only with ``src_start_i`` and the idle flop, which is
  low while a request is presented and is held low by the reset: no requester reset can change
  the word while the responder may still see the start (two or three cycles after the reset)
  and take it. A request taken in that window is performed whole with the word that was
  started; its answer is dropped. The tag register is reset only by ``rst_both_ni`` and toggles
  only from the end flop, which the reset can only clear, so a requester reset never changes the
  tag between edges. The responder sees the requester reset only through ``dst_src_live_i`` (a
  synchronizer output): no take, the done flag cleared, at clock edges.
* Responder reset. It clears the live, armed, busy and done flops at any time; while it asserts,
  those flops fall at slightly different times, so ``dst_take_o`` (and any decode of the
  responder's state) can pulse for a moment. The answer register has no reset and loads only
  with the busy flop and ``dst_done_i``; the busy flop is low whenever an answer is held (it
  falls as the answer is loaded) and a reset can only clear it, so no responder reset can load
  the answer register while a done flag that shows it may be in the synchronizer. A load at the
  very edge at which the reset asserts may be corrupt; its done flag, set at that edge, is
  cleared by the same reset before the next edge samples it, so the requester never sees it. A
  done flag set at least a cycle before the reset may be caught by the synchronizer before the
  reset clears it: the requester then ends with the answer, which is whole. The tag of the done
  flag is reset only by ``rst_both_ni`` and loads only with the busy flop, so a responder reset
  changes only the flag, never the tag of a flag that is set. After the reset the armed flop
  waits until the synchronized start has been low, so a request presented across the reset is
  not taken again; the requester sees the synchronized live flag low within two or three cycles
  and ends with ``src_ok_o`` = 0 (its user answers ERR_RESET or PSLVERR), and the live flop stays
  low in the first cycle after the release, so a reset shorter than the synchronizer is never
  missed. A request that the requester started in the cycles in which the responder reset
  asserted (before its synchronized live flag fell) ends without the answer and is never taken
  after the reset (the armed flop waits ``DstWaitN`` cycles).
* Users. ``dst_take_o`` may pulse while the responder reset asserts; the user loads from it only
  flops that the same reset holds and registers that nothing reads before the next take loads
  them again. ``src_start_i`` may pulse while the requester reset asserts; the cell ignores it
  (idle flop low). No enable of a cell register combines flops of the two resets: the requester's
  registers are enabled from requester flops, the responder's from responder flops and
  synchronizer outputs, and the tag registers from one flop each.
* Both resets. The tag registers and both synchronizers are reset by ``rst_both_ni``, which
  asserts and releases at clock edges (``od_rst_both``) while both sides are held.

Assertions (concurrent, in the cell): a start only while idle and with the responder seen live;
the tag never changes while the start is up, as it falls or as it rises; the request word stable
while the start is presented and in the cycle after; an answer only while busy; a take only with
a settled tag, not while busy and not with the held answer's tag; the answer register and the
done flag's tag stable while no request is being answered; no done flag while the requester
reset shows or from a request that outlived it; an end with the answer only after the
synchronized done flag was low during the request, with the request's tag.

Proof (``dv/formal/common/od_rdc_handshake.sby``, ``abc pdr``, unbounded; both resets free,
asserted within a cycle and released at an edge, the starts, words, responder readiness and
answers free; the combined reset and the responder's view of the requester reset built as the
debug unit builds them): the same structural properties, and with a model of the requests per
tag: a take only of a started request, with its word, at most once per start, never of a
request that ended without its answer; an end with the answer only after the responder answered
the current request, with that answer; and, with a responder that is always ready and answers
at once (tasks ``live_sync``, ``live_skew``), every request ends within 16 cycles whatever the
resets do. Task ``sync`` uses the RTL ``od_sync``; task ``skew`` a
formal model of it in which each synchronized bit may reach its output one cycle late in any
cycle (``dv/formal/common/od_sync_skew.sv``), so the Gray-order argument is proved whichever way
each bit resolves. Removing the responder's wait, or the requester's low-done rule together with
its wait, makes the proof fail (a dropped request taken); a responder wait of 2 x ``Stages`` + 3
cycles fails the bounded response (a request raised right after the responder's release is never
taken).

FIFO: od_fifo
-------------

=======================  ===================================================================
port                     meaning
=======================  ===================================================================
``clk_i``, ``rst_ni``    clock and reset
``flush_i``              discard all entries
``in_valid_i``           input word valid
``in_ready_o``           the FIFO takes the input word (not full)
``in_data_i`` (``T``)    input word
``out_valid_o``          output word valid
``out_ready_i``          the consumer takes the output word
``out_data_o`` (``T``)   oldest word
``count_o``              stored words, ``$clog2(Depth+1)`` bits
=======================  ===================================================================

Parameters: ``Depth`` (at least 1, any value), ``T`` (default ``logic [31:0]``), ``FallThrough``
(default 0).

Storage is ``Depth`` registers of ``T`` written with an enable (no reset) at the write pointer;
the output is a mux at the read pointer. Pointers increment with a compare against ``Depth-1``
(wrap to 0), so ``Depth`` need not be a power of two; a count register gives full and empty.
``in_ready_o`` is "count below ``Depth``", a function of registers only: a full FIFO does not take
a word in the cycle it pops, which keeps ``out_ready_i`` out of the ``in_ready_o`` path.

* ``FallThrough = 0``: ``out_valid_o`` is "count above 0"; a pushed word is visible in the next
  cycle. Full throughput (one word per cycle) needs ``Depth >= 2``; ``Depth = 1`` alternates fill
  and drain (one word every two cycles).
* ``FallThrough = 1``: an empty FIFO presents ``in_data_i`` and ``in_valid_i`` combinationally;
  a word taken on both sides in the same cycle is not stored. If the consumer does not take it,
  the word is stored (the FIFO was empty, so there is room) and stays presented.

``flush_i`` clears pointers and count at the end of the cycle: a word pushed in that cycle is
discarded, a word popped in that cycle is delivered. ``count_o`` counts stored words; the
fall-through word is not counted.

Assertions: count within ``Depth``, pointers in range, count consistent with the pointers, no push
when full, no pop from empty storage, output word held until taken or flushed, empty after flush.

Fixed-priority arbiter: od_arb_fixed
------------------------------------

=====================  =====================================================================
port                   meaning
=====================  =====================================================================
``req_i[N]``           requests
``gnt_o[N]``           one-hot grant of the lowest-indexed request, zero without request
``idx_o``              index of the grant, ``$clog2(N)`` bits (1 for N = 1); all ones without
                       request
``any_o``              some request is set
=====================  =====================================================================

Combinational. ``gnt_o = req_i & ~lower`` where ``lower[i]`` is the OR of ``req_i[i-1:0]``,
computed in ``$clog2(N)`` doubling steps (``p |= p << s`` for ``s`` = 1, 2, 4 ...). ``idx_o`` and
``any_o`` come in parallel from a trailing-zero ``od_lzc`` of the requests, so both outputs are
log-depth in N.

Round-robin arbiter: od_arb_rr
------------------------------

=====================  =====================================================================
port                   meaning
=====================  =====================================================================
``clk_i``, ``rst_ni``  clock and reset
``req_i[N]``           requests
``ready_i``            the current grant is accepted this cycle
``gnt_o[N]``           one-hot grant, zero without request
``idx_o``              index of the grant (valid with a grant)
=====================  =====================================================================

A thermometer mask register ``prio_q`` marks the high-priority group: the requests at or above the
pointer. Two ``od_arb_fixed`` instances arbitrate the masked requests and all requests in
parallel; the masked result wins when the high group has a request. This is the double-width
search of a round-robin arbiter done as two parallel priority trees and a 2:1 mux. When ``ready_i``
is set in a cycle with a grant to index k, the mask becomes k+1 .. N-1; after k = N-1 the mask is
empty and the next round starts at index 0. Reset sets the mask to all ones.

``gnt_o`` depends on ``req_i`` and registers only; ``ready_i`` only moves the pointer. With requests
held and ``ready_i`` low the grant is stable. A request that stays set is granted after at most
N-1 accepted grants to other requesters.

Assertions: one-hot grant, grant implies request, a request gets a grant, ``idx_o`` matches the
grant, grant stable without an accepted grant, mask is a thermometer code.

Leading-zero count: od_lzc
--------------------------

=====================  =====================================================================
port                   meaning
=====================  =====================================================================
``in_i[Width]``        operand
``cnt_o``              zero count, ``$clog2(Width)`` bits (1 for Width = 1); all ones when empty
``empty_o``            ``in_i`` is zero
=====================  =====================================================================

Parameters: ``Width`` (at least 1), ``Trailing`` (0: leading zeros, 1: trailing zeros, which is
also the index of the lowest set bit). The operand is reversed for leading mode, padded with zeros
to the next power of two and reduced by a binary tree: each node holds a valid bit and the count
inside its half and takes the lower half when that half has a set bit (one OR and one 2:1 mux per
level, ``$clog2(Width)`` levels). For Width a power of two the all-ones count of an empty input is
Width-1; ``od_alu`` relies on that for the sign counts.

Carry-save reduction tree: od_csa_tree
--------------------------------------

=============================  =============================================================
port                           meaning
=============================  =============================================================
``rows_i[Rows][Width]``        operand rows
``sum_o[Width]``               sum row
``carry_o[Width]``             carry row (already shifted one bit to the left)
=============================  =============================================================

Parameters: ``Rows`` (at least 1), ``Width`` (at least 2). ``sum_o + carry_o`` equals the sum of
the rows modulo 2^Width: each compressor drops the carry out of the top bit. When every row is
non-negative and their sum is below 2^Width the pair is exact (no compressor then has a carry out
of its top bit), which the FMA relies on. Combinational; the users register the pair.

The tree is built of levels of whole-row 3:2 compressors (sum ``x ^ y ^ z``, carry
``maj(x, y, z) << 1``, two XOR delays). Each level takes its rows in groups of three in index
order and passes the one or two rows left over on; the level count follows from ``Rows`` at
elaboration. The shapes used:

==========================  ======  =====================================  ==============
user                        rows    rows after each level                  levels
==========================  ======  =====================================  ==============
``od_mul`` (33 x 33 Booth)  19      13, 9, 6, 4, 3, 2                      6
``od_mac_mul`` (16 x 16)    9       6, 4, 3, 2                             4
``od_mac_mul`` (9 x 9)      6       4, 3, 2                                3
``od_fma`` (24 x 24 AND)    24      16, 11, 8, 6, 4, 3, 2                  7
==========================  ======  =====================================  ==============

Levels of 4:2 compressors (three XOR delays for two 3:2 levels), chosen level by level for the
fewest XOR delays (11 instead of 14 for 24 rows, 11 instead of 12 for 19), were built and
synthesized (``make synth-unit`` of ``od_mul``, ``od_mac_mul`` and ``od_fma``, npu-control):
the FMA had 124 ps less slack from its operands into the E1/E2 register, ``od_mul`` 25 ps
and ``od_mac_mul`` 18 ps less. The same runs moved paths whose logic had not changed (the FMA's
E2 adder) by up to 76 ps, so the figures show no gain; the tree stays in 3:2 levels, the form
the FMA tree had before it became this cell.

Assertion: the two rows add up to the behavioural sum of the inputs modulo 2^Width (deferred
immediate assertion, inputs known).

Iteration sequencer: od_iter_ctrl
---------------------------------

=====================  =====================================================================
port                   meaning
=====================  =====================================================================
``clk_i``, ``rst_ni``  clock and reset
``start_i``            the stage holds an operation (a level); sampled only while idle
``cancel_i``           abandon the operation (the kill of the stage), in any cycle
``leave_i``            the stage advances: a finished operation leaves
``idle_o``             no operation accepted
``accept_o``           the start is accepted this cycle (cycle 1): the user loads its operands
``setup_o``            the set-up cycle (cycle 2, ``Setup`` = 1 only)
``run_o``              an iteration cycle
``last_o``             the last iteration cycle
``busy_o``             accepted and not left (cycle 2 onward), from the state register
``done_o``             the result is final (cycle ``Setup + Iters + 2`` onward), from the
                       state register
=====================  =====================================================================

Parameters: ``Iters`` (iteration cycles, at least 2), ``Setup`` (set-up cycles after the start, 0
or 1). The control of a fixed-length iterative operation that stays in one pipeline stage from
its start to its result: the integer divider (``od_div``: ``Iters`` = 32, ``Setup`` = 0, 34
cycles) and the FP divide and square root (``od_fdivsqrt``: ``Iters`` = 27, ``Setup`` = 1, 30
cycles). States IDLE, SETUP, RUN and DONE (2-bit register, reset to IDLE) and a
``$clog2(Iters)``-bit iteration count that runs in RUN and is cleared in every other state.

* ``accept_o = idle & start_i & ~cancel_i``; IDLE goes to SETUP (``Setup`` = 1) or RUN on
  ``start_i``; SETUP goes to RUN; RUN goes to DONE in the cycle of ``last_o`` (count
  ``Iters - 1``); DONE goes to IDLE on ``leave_i``.
* ``cancel_i`` returns to IDLE at the end of any cycle, including the start cycle and DONE, and
  has priority over ``start_i``; a start in the next cycle is accepted.
* ``busy_o`` and ``done_o`` are decodes of the state register, so a stage hold formed from them
  (the stage holds the operation and not ``done_o``) is registered-state based.

Assertions: ``leave_i`` never comes in the start, set-up or iteration cycles; without a cancel
``done_o`` rises exactly in cycle ``Setup + Iters + 2``, not earlier; a cancel leaves the
sequencer idle; the state is legal.

Clock gate: od_clk_gate
-----------------------

=====================  =====================================================================
port                   meaning
=====================  =====================================================================
``clk_i``              free-running clock
``en_i``               functional enable (clk_i domain)
``test_en_i``          scan enable: clock on
``clk_o``              gated clock
=====================  =====================================================================

An integrated clock gate: the enable ``en_i | test_en_i`` is latched while ``clk_i`` is low and
held while it is high, and ``clk_o = clk_i & latched enable``. An enable change during the high
phase cannot cut or extend a pulse. The enable must settle before the rising edge; an enable set
in a cycle lets the rising edge that ends the cycle through. ``test_en_i`` (scan enable) keeps the
clock running.

Two implementations behind the same ports, selected by the define ``OD_ASAP7_CELLS``:

* Synthesis (``syn/common.mk`` sets ``OD_ASAP7_CELLS`` beside ``OD_ASAP7_MACROS`` for every
  ``make synth``, ``make synth-unit`` and ``make pnr`` run): one instance ``u_icg`` of the ASAP7
  integrated clock-gate cell ``ICGx1_ASAP7_75t_R`` (``asap7sc7p5t_SEQ_RVT`` Liberty of the
  platform), connected ``CLK`` = ``clk_i``, ``ENA`` = ``en_i``, ``SE`` = ``test_en_i``,
  ``GCLK`` = ``clk_o``. The Liberty cell is ``clock_gating_integrated_cell :
  latch_posedge_precontrol`` with ``clock_gate_clock_pin`` CLK, ``clock_gate_enable_pin`` ENA,
  ``clock_gate_test_pin`` SE and ``clock_gate_out_pin`` GCLK; its state table latches ``ENA | SE``
  while CLK is low and ``GCLK = CLK & IQ``, the function of the model. ENA and SE carry
  ``setup_rising`` and ``hold_rising`` arcs to CLK, so OpenSTA times the enables as clock-gating
  checks against the rising edge that the gate passes: no latch end point and no time borrowing.
  The platform lists ``ICG*`` as don't-use for the mapper; that keeps ABC from inferring the
  cell, and the explicit instance is kept as written (the platform's own clock-gate map uses the
  same cell). The x1 drive is enough before the clock tree: clock-tree synthesis buffers the
  gated net after the cell.
* Simulation (also the macro build, which defines ``OD_ASAP7_MACROS`` only), lint and the
  elaboration check: the behavioural latch-and-AND model, enable latch ``icg_en_latch``, with
  the assertions that the latched enable equals the enable at the clock edge and that scan enable
  keeps the clock on. The macro count check (``dv/macros/count_macros.sh``) also elaborates the
  model. The cell instance is not simulated: no platform model enters the repository, so the
  cell's equivalence to the model rests on the Liberty function above, not on a test.

The model holds the only intended latch of the design (the synthesized netlist has none: the
latch is inside the cell). The elaboration check (``make elab``, SYNTHESIS defined,
``OD_ASAP7_CELLS`` not) elaborates the model, so its allowance stays. Yosys ``read_slang``
flattens the hierarchy, so the latch is recognised by the attribute ``od_intended_latch`` on
``icg_en_latch`` rather than by module name. The elaboration check whitelists exactly those
latches with::

  select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u a:od_intended_latch %ci1 %d

(``%ci1`` adds the cell driving each marked wire, ``%d`` removes it from the latches found).

RAM wrappers: od_ram_1p and od_ram_1r1w
---------------------------------------

``od_ram_1p`` (one port, no write mask):

=====================  =====================================================================
port                   meaning
=====================  =====================================================================
``clk_i``              clock
``req_i``              access this cycle
``we_i``               write (with ``req_i``); read otherwise
``addr_i``             word address, ``$clog2(Depth)`` bits, below ``Depth``
``wdata_i[Width]``     write data
``rdata_o[Width]``     read data
=====================  =====================================================================

``od_ram_1r1w`` (one read and one write port, write mask of ``MaskW`` lanes; lane l covers bits
``[l*Width/MaskW +: Width/MaskW]``, so ``MaskW = Width`` is a bit mask and ``MaskW = Width/8`` a
byte mask):

=====================  =====================================================================
port                   meaning
=====================  =====================================================================
``clk_i``              clock
``rd_req_i``           read this cycle
``rd_addr_i``          read address
``rdata_o[Width]``     read data
``wr_req_i``           write this cycle
``wr_addr_i``          write address
``wr_data_i[Width]``   write data
``wr_mask_i[MaskW]``   lanes to write
=====================  =====================================================================

Both: ``Depth`` at least 2 (any value), ``Width`` at least 1; ``od_ram_1r1w`` checks that
``MaskW`` divides ``Width``. Reads are synchronous: ``rdata_o`` shows the addressed word from the
cycle after the read request and holds it through write and idle cycles until the next read; it
is undefined before the first read. A write is visible to a read in the next cycle. In
``od_ram_1r1w`` a read and a write of the same address in one cycle return the old word.

Behavioural build (default): an array named ``mem``, indexed ``[0:Depth-1]``, and a read register.
Arrays of at most 4,096 bits stay in flops in every build; larger arrays are for simulation unless
the macros are enabled (the flow refuses memories above that size).

Macro build (``OD_ASAP7_MACROS`` defined): arrays above 4,096 bits are tiled onto ASAP7 macros.
``od_ram_1p`` uses the fakeram family (ports ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``,
``rd_out``), ``od_ram_1r1w`` the fakeregfile family (``rclk``, ``ren_in``, ``raddr_in``,
``rdata_out``, ``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``; both clocks on
``clk_i``, a mask bit set writes the bit). At elaboration the wrapper computes, for every macro of
its family, the number of tiles (rows of ``ceil(Depth/macro depth)`` by columns of
``ceil(Width/macro width)``) times the macro footprint widened by the 2 um placement halo on each
side, and takes the smallest:

=======================  ======================  ==================================
macro                    footprint (um)          family
=======================  ======================  ==================================
fakeram7_2048x39         20.33 x 166.6           one port
fakeram7_256x32          8.36 x 42.0             one port
fakeram7_256x34          8.93 x 42.0             one port
fakeram7_128x64          16.72 x 21.6            one port
fakeram7_64x21           5.51 x 11.2             one port
fakeram7_64x25           13.11 x 6.0             one port
fakeram7_64x28           14.63 x 6.0             one port
fakeram7_256x256         33.25 x 84.0            one port
fakeram7_64x256          33.25 x 46.8            one port
fakeregfile_128x64       8.36 x 33.6             1R1W, bit mask
fakeregfile_64x64        8.36 x 28.0             1R1W, bit mask
fakeregfile_32x46        6.08 x 16.8             1R1W, bit mask
=======================  ======================  ==================================

The design's only arrays above 4,096 bits are the TCM bank RAMs (``od_tcm_bank``, one
``od_ram_1p`` per bank, two banks per TCM). A bank word carries the data and its
SECDED check bits (doc/tcm.rst, ECC: two code words of 39 bits for a 64-bit ITCM line, one for a
32-bit DTCM word; every column is read, none is removed by synthesis). No ``od_ram_1r1w``
instance of the design is large enough for a macro, so no fakeregfile is instantiated. Mapping per
configuration (rows x columns of macros per bank):

=====================  =====  ==========  ==============================  =========
array                  banks  bank shape  macros per bank                 instances
=====================  =====  ==========  ==============================  =========
npu-control ITCM       2      4096 x 78   4 x fakeram7_2048x39 (2 x 2)    8
npu-control X DTCM     2      8192 x 39   4 x fakeram7_2048x39 (4 x 1)    8
npu-control Y DTCM     2      8192 x 39   4 x fakeram7_2048x39 (4 x 1)    8
sensor-hub ITCM        2      512 x 78    6 x fakeram7_256x32 (2 x 3)     12
sensor-hub X DTCM      2      512 x 39    4 x fakeram7_128x64 (4 x 1)     8
sensor-hub Y DTCM      2      512 x 39    4 x fakeram7_128x64 (4 x 1)     8
=====================  =====  ==========  ==============================  =========

In all: npu-control 24 x fakeram7_2048x39; sensor-hub 16 x fakeram7_128x64 and 12 x
fakeram7_256x32 (28 macros). ``syn/npu/macros.mk`` and ``syn/sensor/macros.mk`` list the macro
types (``OD_MACROS``, from which the flow takes the LEF and Liberty views) and these counts
(``OD_MACRO_COUNT``). ``make dv-macro-count`` (part of ``make dv-macro-test``, so of
``make test``) counts the instances in an elaboration of the macro build and fails when either
list differs. It runs ``dv/macros/count_macros.sh <cfg> <dir>``, for ``<cfg>`` npu and sensor,
which is::

  yosys -p "read_liberty -lib $FLOW_HOME/platforms/asap7/lib/NLDM/<macro>.lib  (each fakeram7_*
                                                                    and fakeregfile_* view)
            read_slang -DSYNTHESIS -DOD_ASAP7_MACROS -f rtl/od_dsp.f lint/od_lint_<cfg>.sv \
                       --top od_lint_<cfg>
            hierarchy -check -top od_lint_<cfg>
            proc; flatten; opt_clean; check -assert
            stat"

and reads the per-cell counts of ``stat``; ``check -assert`` also fails on an undriven or
multiply driven net of the macro netlist, macro pins included. The instances are named
``u_dut.g_<tcm>[<bank>].u_bank.u_ram.g_macro.g_row[<r>].g_col[<c>].g_cell.u_macro``.

Tile structure: the address bits above the macro address select the row; only the addressed row
gets its chip or read enable, all columns of a row share it, and the data bits above ``Width`` in
the last column are written low (masked off in the register file) and never read. Because a macro
that is not read may drive anything, the wrapper registers the row of each read and a flag "read
in the previous cycle"; ``rdata_o`` is the registered row's output when the flag is set and a hold
register otherwise. The output path is the macro clock-to-output, a row mux and one 2:1 mux. The
row register, flag and hold register follow the request every cycle and have no reset: before the
first read the data is undefined anyway, and the flag is defined after the first clock edge.

Simulation of the macro build: with ``OD_ASAP7_MACROS`` defined the wrappers instantiate the
macros in simulation exactly as in synthesis, and the bench compiles simulation models of them
(``dv/macros``, one module per file, named and pinned as the platform's macros: the nine fakeram7
and the three fakeregfile macros the wrappers can instantiate; ``dv/macros/macros.f`` lists
them). The three fakeregfile models differ only in depth and width: each is its pins and an
instance ``u_model`` of the one parameterized model ``od_fakeregfile_model`` (``Words``,
``Bits``, ``Name`` for the messages), which holds the behaviour below. The models are written from the platform views in ``$FLOW_HOME/platforms/asap7`` (no
platform file is copied):

* Pins and widths come from the LEF views (``clk``, ``ce_in``, ``we_in``, ``addr_in``,
  ``wd_in``, ``rd_out``; ``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``, ``wclk``,
  ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``), checked against the buses of the
  Liberty views. The fakeram macros have no write-mask pin; the fakeregfile macros have a
  ``wmask_in`` as wide as the word.
* Behaviour comes from the Liberty views: every input has setup and hold arcs to the rising edge
  of its clock (50 ps setup), the read data a rising-edge arc from the clock (218 ps), and the
  ``memory_read`` and ``memory_write`` groups tie ``rd_out``/``rdata_out`` to the read address
  and ``wd_in``/``wdata_in`` and ``wmask_in`` to the write address, clocked on ``clk``/``wclk``;
  the internal power of ``wd_in`` is split on ``we_in``. So the models sample every input at the
  rising edge, write at that edge when ``ce_in`` and ``we_in`` (fakeram) or ``wen_in``
  (fakeregfile) are set, and show a read word from that edge until the next edge: read data the
  cycle after the read.
* What the views leave open, and the models' choice: ``rd_out`` after a write or after an edge
  without ``ce_in``, and ``rdata_out`` after an edge without ``ren_in``, are an undefined word
  (X, random under Verilator), so a wrapper that relied on them would read garbage. ``wmask_in``
  has no ``function`` attribute: a set bit writes (the reading of the pin name, which
  ``od_ram_1r1w`` assumes). A read and a write of the same fakeregfile word at one edge have no
  order in the views (the read is on ``rclk``, the write on ``wclk``): the model returns the old
  word, which ``od_ram_1r1w`` promises. The platform's own Verilog files for the fakeregfile
  macros carry the fakeram port list, which disagrees with their LEF and Liberty views; the
  models follow the LEF and Liberty views, as synthesis does.
* Contents: each model keeps its words in an ``od_macro_pkg::od_macro_array`` object, filled
  with random words from the simulation seed (no initial value is relied on; the 2-state
  simulation has no X). The object registers itself under the model's instance name (for a
  fakeregfile the instance ``u_model`` inside the named model). Both wrappers' backdoors are one
  class of the package, ``od_macro_pkg::od_macro_tiles``, one object per wrapper (``tiles`` in
  its ``g_macro`` block) built with the wrapper's instance name, the model's name inside each
  tile (``u_macro`` for fakeram, ``u_macro.u_model`` for fakeregfile) and the tile shape: its
  ``write`` and ``read`` look the tiles' objects up by name at the first backdoor access and
  split or assemble the word over the columns of the addressed row (row ``addr >> log2(depth)``,
  word ``addr & (depth - 1)``, column ``c`` holding bits ``[c * bits +: bits]``; rows up to
  ``MaxRowBits`` = 1024 bits). The wrapper's ``sim_write`` and ``sim_read`` call them, so the
  bench's program loading (``dv/tb/od_tb_backdoor_if.sv``, which calls ``sim_write`` and
  ``sim_read``) reaches the macro contents without a second copy.

The macro build of the bench (``make dv-macro-test``: ``$(DV_BUILD)/macro_npu`` and
``macro_sensor``, the bench compiled with ``+define+OD_ASAP7_MACROS`` and the models) runs the
tests of ``DV_MACRO_TESTS`` (``dv/dv.mk``) in every configuration ``dv/tests/tests.list`` gives
them, with the programs, limits and checks of the suite: ``rv32i_ldst`` (loads and stores),
``dsp_stbuf`` (store buffer; partial writes through the bank's read-modify-write),
``dsp_dual_load`` (X and Y DTCM in one cycle), ``rand_mem_alias_1`` (random aliasing loads and
stores), ``reset_mid_stbuf`` (reset under traffic), ``loop_fir`` (npu-control only, as in the
list), ``axi_ldst`` (AXI master port), ``axi_slave_traffic`` and ``axi_wrap_corner`` (AXI slave
port into every TCM, wrapping bursts): 17 runs. It fails when a run fails or cannot run, when a
name of ``DV_MACRO_TESTS`` is not in the test list, and when the macro count disagrees;
``make test`` includes it. The unit tests of the wrappers (``dv/unit/common/run.sh``, the
``macro`` cases: 4096 x 64 and 3000 x 39 on fakeram, 256 x 64, 100 x 46 and 512 x 32 on
fakeregfile) run on the same models and check every word against an array model, with several
rows, padded columns, masks and same-address reads and writes.

Simulation access (``ifndef SYNTHESIS``, both wrappers, every simulation build): the functions
``sim_write(int unsigned addr, logic [Width-1:0] data)`` and ``sim_read(int unsigned addr)`` load
and read words through hierarchical calls (``u_ram.sim_write(a, d)``), on the flop array
(``u_ram.g_flop.mem``) or on the macro models' arrays (through ``od_macro_tiles``).

Assertions: address below ``Depth`` (where the address can exceed it), no unknown request, write
enable or address.

Verification
------------

Unit tests (``dv/unit/common/run.sh``): one self-checking Verilator testbench per cell, with
assertions on, random initial state (``--x-assign unique``, ``--x-initial unique``,
``+verilator+rand+reset+2``) and fixed seeds; the expected values come from models in the
testbenches written from this page (queue model for the FIFO, pointer model for the round-robin
arbiter, scan models for the fixed arbiter and the zero count, array models for the RAMs, a
scoreboard across two unrelated clocks for the crossing, edge counting for the synchronizers and
the clock gate). They cover backpressure, flushes, reset under traffic, several parameter sets,
both RAM builds and the throughput figures above. The FIFO and arbiter testbenches also run the
property modules of ``dv/formal/common`` as concurrent assertions.

``od_csa_tree`` and ``od_iter_ctrl`` have no testbench of their own here: they run in the benches
of their users (``dv/unit/exec``: ``od_mul`` and ``od_div`` against the execute model;
``dv/unit/mac``; ``dv/unit/fpu``: the FMA, FDIV and FSQRT) and in the top-level tests, with
their assertions on (the tree's two rows against the behavioural sum of its inputs; the
sequencer's fixed latency, hold and cancel).

Macro build (``make dv-macro-test``, run on 2026-12-19 on the RTL of that day): the macro count
agrees in both configurations (24; 16 + 12) and ``check -assert`` passes on both macro netlists;
the 17 runs of ``DV_MACRO_TESTS`` pass. The whole test list was also run once on the macro build
(``make dv-macro-test DV_MACRO_TESTS="<every test name>"``): 145 passed, 0 failed, plus the two
runs of ``ind_biu_ifault``, which fail in both builds and are listed in
``dv/tests/known_failures.list``. A planted fault, a fakeram7_2048x39 model that writes without
``ce_in`` (as a wrapper that did not gate the write enable by row would), fails
``axi_slave_traffic`` in the npu-control configuration (read bytes differ from the shadow
memory) and passes ``rv32i_ldst`` and ``loop_fir``, which never read a word of another macro row
at the in-macro address of a write: the subset's strength against tiling faults rests on the AXI
slave tests and the random aliasing stream. The
simulation found no wrong tiling, address or data slice or write enable in the wrappers; it found
the macro lists of ``syn/sensor/macros.mk`` and ``syn/npu/macros.mk`` described with the wrong
shapes and, for the sensor hub, the wrong counts (now listed and checked as above).

Formal (``make formal``, SymbiYosys, ``abc pdr``, unbounded proofs): ``od_fifo`` for
Depth 1 to 5 in both modes (no overflow or underflow, count equal to a reference count, a tracked
word leaves in order with its value, fall-through word equals the input, output held until taken)
and both arbiters for N from 1 to 8 (one-hot grant, grant implies request, work conservation,
index, fixed priority, and for round robin at most N-1 accepted grants to others while a request
waits). ``od_rst_sync``, ``od_cdc_handshake``, ``od_rst_both`` and ``od_rdc_handshake`` are proved
too (doc/verification.rst, Formal).
The property modules hold each property once as an expression and assert it as an
immediate assertion under ``FORMAL`` and as concurrent SVA otherwise.

Not verified here: the behaviour of the real macros where the views leave it open (the
register-file mask polarity and a same-edge read and write of one register-file word; the design
instantiates no fakeregfile), the macros' timing (the models are cycle models; doc/timing.rst
has the timing), the whole suite on the macro build within ``make test`` (the
``DV_MACRO_TESTS`` subset runs there; the full list was run once by hand, see below), and
metastability (simulation samples exactly).
