Instruction trace encoder
=========================

The trace encoder (``rtl/trace``, top ``od_trace``) turns the retire interface of ``od_dsp_top``
into a compressed stream of byte-aligned packets from which a decoder that has the program image
rebuilds the PC of every traced instruction in program order, with the trap entries, returns,
tail chains, debug halts and resumes between them. The format is our own. It is written into an
on-chip trace RAM or sent out of a 64-bit valid/ready port to an SoC trace funnel.

Overview
--------

* Input: the two registered retire records of ``od_retire_port`` (``od_pkg::od_retire_bundle_t``)
  with its ``halted_o``, and four core-state outputs of ``od_core`` added for the encoder:
  ``trc_priv_o`` (current privilege) and ``trc_lp_start_o``, ``trc_lp_end_o``,
  ``trc_lp_count_o`` (the committed hardware-loop registers, the values the shadow stack saves).
  The trap events (exception entry, interrupt entry, return, tail chain) are read from the
  records themselves: ``trap``/``trap_cause``, ``intr_before``/``intr_ovf``/``intr_id``,
  ``tail_chain`` and the MRET instruction bits, with ``next_pc`` as the target of each; the
  outcome of a conditional branch is the record's ``taken``.
* Throughput: two records every cycle, sustained, without ever holding the core (unless the
  stall mode is on, below). One packet is formed per cycle; the packet stream is packed into
  64-bit words; the sink takes one word per cycle.
* Loss: when the event queue is full, whole cycles of trace are dropped and counted; an overflow
  packet and a sync follow when room returns. A stall mode (off at reset) holds issue instead,
  which makes the trace lossless and changes the cycle figures of the program being traced.
* Sinks: the trace RAM (``Cfg.trace_ram_bytes``: npu-control 8 KB, sensor-hub 1 KB; circular or
  stop-when-full) or the trace port ``trace_o``/``trace_ready_i`` of ``od_dsp_top``.
* Control and status: from machine-mode software (core-local region, offsets ``0x3300`` to
  ``0x33FF``, RAM window ``0x8000`` to ``0x9FFF``) and from the debug APB (``0x3800`` to
  ``0x3FFF``); the same register layout in both.
* No interrupt source is used.

Packet format
-------------

Every packet starts with a header byte; multi-byte fields are little-endian (least significant
byte first). The low bit of the header selects a branch map (1); otherwise the low four bits are
the packet type. Bits marked 0 are written 0; a decoder treats a header it does not know as a
format error. Packets follow each other without gaps; ``PAD`` bytes fill the end of a 64-bit
word when the stream is flushed.

============  ========  =====================================================================
header[3:0]   packet    bytes
============  ========  =====================================================================
``0000``      PAD       1
``xxx1``      BMAP      1 + ceil(n / 8), n = 1 .. 32 outcome bits
``0010``      ITGT      1 + k, k = 0 .. 4
``0100``      EXC       3 + k1 + k2
``0110``      INT       3 + k1 + k2
``1000``      RET       1 + k
``1010``      CHAIN     2 + k
``1100``      SYNC      5, or 9 with the timestamp
``1110``      EXT       2 or more: OVF, HALT, RESUME, OFF, LCTX, TS (subtype in header[7:4])
============  ========  =====================================================================

Compressed addresses
~~~~~~~~~~~~~~~~~~~~

An address field ``A(k)`` carries an instruction address ``a`` (bit 0 is always 0) against the
reference address ``r``, the last address carried by any emitted packet (a SYNC's PC, or any
``A(k)`` field; a packet with two fields updates ``r`` after each). Let ``v = a[31:1]`` and
``u = r[31:1]`` (31 bits each). The encoder takes the smallest ``k`` in 0 .. 4 for which
``v >> 8k == u >> 8k`` and writes the ``k`` low bytes of ``v`` (byte 0 first; for ``k = 4`` bit 31
of the 32 bits is 0). The decoder forms ``v`` from ``u`` with its ``8k`` low bits replaced by the
field, then ``a = {v, 1'b0}`` and ``r = a``. ``k = 0`` means the address equals the reference (the
encoder's "inferable" case: for example an interrupt taken at the target of the last indirect
jump). ``k`` sits in the header or the byte named in each table. ``r`` is undefined until the first
SYNC; a decoder ignores every packet before the first SYNC.

PAD
~~~

=====  ======  ============================================================================
byte   bits    field
=====  ======  ============================================================================
0      [7:0]   0x00
=====  ======  ============================================================================

BMAP: branch map
~~~~~~~~~~~~~~~~

=====  ======  ============================================================================
byte   bits    field
=====  ======  ============================================================================
0      [0]     1
0      [2:1]   0
0      [7:3]   ``n - 1``: number of outcome bits, 1 to 32
1 ..   [7:0]   outcome bit ``i`` (0 = oldest) in byte ``1 + i / 8``, bit ``i mod 8``;
                1 = taken; unused high bits of the last byte are 0
=====  ======  ============================================================================

One outcome bit is recorded for every traced retired record that is a conditional branch:
an RV branch (opcode ``BRANCH``), ``C.BEQZ``, ``C.BNEZ``, or a branch on predicate ``BRF``
(custom-3, ``f3 = 010``, every predicate including "always"). The bit is the branch's own
resolved outcome, the record's ``taken``: 1 when the branch went to its target. ``next_pc`` cannot
give it: a not-taken branch that is the last instruction of an active loop body continues at the
loop start (the back edge, the count decrements), as a taken branch to that start does (the
count unchanged). Direct jumps (``JAL``, ``C.J``, ``C.JAL``) have no bit and no packet. A trapping
branch is an exception, not a bit.

Hardware-loop back edges are not bits of the map: the loop context packet (LCTX, below) gives
the decoder the committed start, end and count of both loops wherever they change other than by
the loops' own decrements, so each back edge and each fall-through follows from the program and
the loop semantics of the ISA page (doc/isa.rst, Loop setup). This is a deviation from the
architecture text, which lists loop back edges among the map's bits (doc/known_issues.rst).

Flush rules: the map is emitted (1) as soon as it holds 32 bits, and (2) before any other packet,
so every packet that is not a BMAP sees all older outcome bits delivered before it. A map is never
emitted empty.

ITGT: indirect target
~~~~~~~~~~~~~~~~~~~~~

=====  ======  ============================================================================
byte   bits    field
=====  ======  ============================================================================
0      [3:0]   ``0010``
0      [6:4]   ``k``
0      [7]     0
1 ..           ``A(k)``: ``next_pc`` of the jump
=====  ======  ============================================================================

Emitted for every traced ``JALR``, ``C.JR`` and ``C.JALR`` that does not trap (returns included;
the packet does not say which it was).

EXC: exception entry
~~~~~~~~~~~~~~~~~~~~

=====  ======  ============================================================================
byte   bits    field
=====  ======  ============================================================================
0      [3:0]   ``0100``
0      [6:4]   ``k1``
0      [7]     0
1      [5:0]   exception cause (``mcause`` code; 24 and 25 are the shadow-stack traps)
1      [7:6]   0
2      [2:0]   ``k2``
2      [7:3]   0
3 ..           ``A(k1)``: PC of the trapping instruction (``mepc``)
               ``A(k2)``: PC of the handler (``next_pc`` of the trapping record)
=====  ======  ============================================================================

Emitted for a traced record with ``trap`` set (the instruction did not retire). An MRET that
finds the hardware shadow stack empty with spilled entries is such a record (cause 25).

INT: interrupt entry
~~~~~~~~~~~~~~~~~~~~

=====  ======  ============================================================================
byte   bits    field
=====  ======  ============================================================================
0      [3:0]   ``0110``
0      [6:4]   ``k1``
0      [7]     O: the entry was refused for a full shadow stack and the shadow-stack
                overflow trap (cause 24) was taken at the same point (``intr_ovf``)
1      [6:0]   source ID (``intr_id``)
1      [7]     0
2      [2:0]   ``k2``
2      [7:3]   0
3 ..           ``A(k1)``: PC of the interrupted instruction (the first one not retired,
               the ``next_pc`` of the last record before the entry)
               ``A(k2)``: PC of the first handler instruction (the ``pc`` of the record
               that carries ``intr_before``)
=====  ======  ============================================================================

Emitted before the packets of the record that carries ``intr_before``. Entry clears both loops
(doc/trap.rst); an LCTX pair follows in the same event.

RET: trap return
~~~~~~~~~~~~~~~~

=====  ======  ============================================================================
byte   bits    field
=====  ======  ============================================================================
0      [3:0]   ``1000``
0      [6:4]   ``k``
0      [7]     P: privilege after the return (1 machine, 0 user)
1 ..           ``A(k)``: the return target (``next_pc`` of the MRET)
=====  ======  ============================================================================

Emitted for a traced MRET (``0x30200073``) that neither traps nor chains. The loops of the
returned-to context are restored by the pop: an LCTX pair follows at the next traced cycle.

CHAIN: tail chain
~~~~~~~~~~~~~~~~~

=====  ======  ============================================================================
byte   bits    field
=====  ======  ============================================================================
0      [3:0]   ``1010``
0      [6:4]   ``k``
0      [7]     0
1      [6:0]   chained source ID (``intr_id``)
1      [7]     0
2 ..           ``A(k)``: PC of the chained handler (``next_pc`` of the MRET)
=====  ======  ============================================================================

Emitted for an MRET record with ``tail_chain``. An LCTX pair follows at the next traced cycle.

SYNC: synchronization
~~~~~~~~~~~~~~~~~~~~~

======  ======  ============================================================================
byte    bits    field
======  ======  ============================================================================
0       [3:0]   ``1100``
0       [5:4]   0
0       [6]     P: privilege (1 machine, 0 user)
0       [7]     T: a timestamp follows
1 .. 4          PC, 32 bits (bit 0 is 0); the reference address becomes this PC
5 .. 8          timestamp, 32 bits (only with T)
======  ======  ============================================================================

A SYNC gives the PC of the oldest record of the cycle it precedes; it is always followed in the
same event by LCTX for loop 0 and loop 1. A decoder may start at any SYNC.

EXT packets
~~~~~~~~~~~

Header ``[3:0] = 1110``, ``[7:4]`` the subtype.

=======  ========  ========================================================================
[7:4]    packet    bytes after the header
=======  ========  ========================================================================
0000     OVF       1..2: lost packet count, 16 bits, saturating at 0xFFFF
0001     HALT      1: ``[2:0] k``, ``[7:3]`` 0; then ``A(k)``: the PC the core halted at (the
                   ``next_pc`` of the last record before the halt)
0010     RESUME    1: ``[2:0] k``, ``[6:3]`` 0, ``[7]`` P (privilege); then ``A(k)``: PC of the
                   first record after the resume
0011     OFF       1: ``[2:0] k``, ``[7:3]`` 0; then ``A(k)``: PC of the first instruction
                   not traced
0100     LCTX      1: ``[0]`` loop index, ``[6:1]`` 0, ``[7]`` A (active: count not 0); with A,
                   12 more: start (32 bits), end (32 bits), count (32 bits) of the loop
0101     TS        1: ``[2:0] m`` (1 to 4), ``[7:3]`` 0; then ``m`` bytes: the timestamp minus
                   the last emitted timestamp (SYNC or TS)
=======  ========  ========================================================================

Subtypes 0110 to 1111 are reserved.

Events and ordering
-------------------

The encoder works on retire cycles: the (one or two) records that appear together on
``retire_o``. Each cycle that produces packets produces one *event*, a fixed sequence of packet
slots, each present or absent, always in this order:

1. BMAP: the outcome bits of earlier cycles, when any other packet is in the event; in an event
   without other packets, the map when the cycle's bit (step 8) fills it to 32 bits;
2. OVF: the first event after a drop;
3. TS: with timestamps enabled, in an event that holds INT, EXC, RET, CHAIN, HALT or RESUME and
   no SYNC;
4. INT: the cycle's older record carries ``intr_before``;
5. SYNC: at enable, when tracing resumes after a filter gap, after a drop, and when the packet
   counter reaches the sync period; it follows INT because it describes the state before the
   cycle's records, after the entry (a synchronized decoder walks to the interrupted PC first);
6. RESUME: the first traced cycle after a debug resume, when there is no SYNC;
7. LCTX loop 0, LCTX loop 1: with a SYNC, an INT or a RESUME, and in the first traced cycle after a
   cycle that retired, without a trap, a loop-writing instruction: ``LPSETUP``, ``LPSETUPI``, a CSR
   instruction (``CSRRW`` .. ``CSRRCI``) whose CSR number is ``lp0start`` .. ``lp1count``
   (0x802 .. 0x807; recognised from the instruction bits, whether it writes or not), or an MRET
   (RET or CHAIN); the values are the committed loop registers before the cycle's records;
8. the cycle's own outcome bit (added to the map, which is emitted later); except when the older
   record is a branch and the younger one has the packet of step 9 (a younger instruction that
   traps, for example on an instruction access fault): then the bit is a BMAP of one bit here,
   right before that packet;
9. the cycle's control-transfer packet, at most one: ITGT, EXC, RET or CHAIN; or HALT or OFF.

An INT or RESUME directly after a SYNC belongs to the SYNC's event; after the SYNC's LCTX pair it
belongs to a later event.

HALT and OFF are formed in cycles without packets of their own records. The encoder keeps the
``next_pc`` of the last traced record. OFF is formed when tracing stops: in the first retire cycle
that is not traced after a traced one, or when ``EN`` is cleared while tracing; it carries that
``next_pc``. HALT is formed when ``halted_o`` rises while tracing, with the same ``next_pc``; the
first traced cycle after the core resumes carries RESUME (or SYNC, if tracing had stopped). When
``EN`` falls in the cycle ``halted_o`` rises, only OFF is formed.

Branches, jumps, system instructions and MRET all issue in slot 0, so a cycle retires at most
one of them, and a taken transfer or a trap in the older record retires no younger one; the
encoder asserts that a cycle has at most one bit and one packet of step 9, and that the bit is
never younger than the packet.

Decoder algorithm
-----------------

State: the PC ``p`` (undefined before the first SYNC), the reference address ``r``, a queue of
outcome bits, the two loop registers (start, end, count), the privilege and the timestamp. The
decoder reads packets in order; between packets it *walks* the program image.

* SYNC: a decoder that is not yet synchronized (or is after an OVF) sets ``p = r = PC``; one that
  is synchronized first walks, with the queue empty, until ``p`` equals the PC (a check; an
  unresolved ``p`` after a loop setup is resolved by it), then sets ``r``. Privilege and timestamp come from the packet; the LCTX pair that follows sets both
  loops.
* BMAP: append its ``n`` bits to the queue.
* Walk step, from ``p``: decode the instruction at ``p`` from the image and report it retired at
  ``p``. A conditional branch takes the oldest queued bit (taken: ``p`` = target; not taken: the
  next instruction, with the loop rule below as after any other instruction); when the queue is
  empty the walk stops *before* the branch. A direct jump goes to its target. An indirect jump
  or an MRET stops the walk before it (its packet follows). A loop-writing instruction (list
  above, step 7) other than MRET is reported and stops the walk after it with ``p`` unresolved. Any other instruction goes to ``p`` + length, then the loop rule
  of the ISA page applies with the decoder's loop registers (loop 0 before loop 1: an instruction
  whose end address equals ``end`` of a loop with count not 0 decrements the count and goes to
  ``start`` when the count was above 1; a taken branch or jump at the end leaves the count).
* ITGT, RET, CHAIN: walk until the walk stops at an indirect jump (ITGT) or an MRET (RET, CHAIN)
  with the queue empty; report it; ``p`` = the carried address (RET: also the privilege; CHAIN:
  the source).
* EXC: walk, with the queue empty, until ``p`` equals the carried PC ``A(k1)``; that instruction
  did not retire (report the trap and cause); ``p`` = the handler address.
* INT: walk until the queue is empty and ``p`` equals the interrupted PC; report the entry and
  source; ``p`` = the handler address; the LCTX pair that follows shows both loops inactive.
* HALT: walk until the queue is empty and ``p`` equals the halt PC; the core is halted.
  RESUME: ``p`` = the carried PC; privilege from the packet; the LCTX pair follows.
* OFF: walk until the queue is empty and ``p`` equals the carried PC; the trace has a gap until
  the next SYNC.
* LCTX outside a SYNC, INT or RESUME group: walk, with the queue empty, until the walk stops at a
  loop-writing instruction; set the loop registers from the pair; an unresolved ``p`` after a
  loop setup of loop ``i`` becomes, when the loop's count is 0, the end given by the setup's own
  encoding (the LCTX of an inactive loop carries none), and the loop's ``start`` otherwise; after
  a CSR instruction ``p`` is the next instruction. Inside a group, and for the pair that follows
  RET or CHAIN: set both loop registers at once, without a walk (``p`` stays the carried
  address).
* EXC, INT, HALT or OFF while ``p`` is unresolved after a loop setup: the carried PC resolves it.
* OVF: a gap; ignore everything up to the SYNC that follows (which comes in the same event).
* TS: timestamp += delta. PAD: nothing.

Walking "until ``p`` equals a PC with the queue empty" is unambiguous outside an active
hardware-loop body: once the last bit is used, the remaining path up to the event has no
conditional branch and no indirect jump, and passes the PC once. Inside an active loop body
without a conditional branch the PC recurs in every pass; the event (EXC, INT, HALT, OFF, SYNC)
is then in the pass whose loop counts equal those of the LCTX pair after the matching RET (EXC,
INT), after RESUME (HALT), or of the SYNC's own group (SYNC). The first traced cycle after a RET
always carries an LCTX pair; when that cycle is itself an interrupt entry at the return target
(an INT before the pair, whose pair shows both loops inactive), the returned-to context is the
pair after the RET that matches that INT, and so on; a SYNC of the same event before the pair,
and periodic SYNCs between the event and its matching RET, do not change this. Until the pair
that follows a RET or CHAIN has been read, the loop registers are those of the handler; a packet
in that interval belongs to the first traced cycle after the MRET, and its walk is empty. A walk
that meets a setup of loop ``i`` before the matching pass is in that pass when the count of the
other loop equals the later pair's. An OFF inside such a body does not tell the pass. A decoder reports a format error when a walk meets an instruction the rules
cannot pass (an indirect jump while an EXC is expected, a branch with an empty queue while an
ITGT is expected, and so on).

Filters
-------

Tracing is on for a retire cycle when ``TRCTRL.EN`` is set and, for at least one of its records,
the privilege filter and the address filter pass; the whole cycle is then traced (the boundary of
a range can therefore include one instruction on the far side of it). Privilege filter:
``TRCTRL.PRIVM`` traces machine mode, ``TRCTRL.PRIVU`` user mode. Address filter
(``TRCTRL.FILT``):

* ``00`` none;
* ``01`` range: a record passes when ``TRSTART <= pc < TRSTOP`` (unsigned);
* ``10`` trigger: a record with ``pc == TRSTART`` starts tracing (it passes), a record with
  ``pc == TRSTOP`` passes and stops tracing after it; the two records of a cycle are evaluated
  in order;
* ``11`` reserved (behaves as ``00``).

The two comparators per record are the encoder's own (not the debug unit's breakpoints). A cycle
that is not traced forms no packet, except the OFF that ends a traced stretch; the next traced
cycle starts with a SYNC.

Timestamps
----------

A 32-bit counter counts core cycles divided by ``TRTSPRE + 1`` (it increments every
``TRTSPRE + 1`` cycles; 0 counts every cycle); it runs while ``TRCTRL.TSEN`` is set. With
``TSEN``, SYNC carries the full value and TS packets the difference to the last emitted value;
each event is stamped with the counter value of the cycle in which the encoder takes its retire
cycle (the next cycle). The counter is cleared when the trace is enabled, at the end of cycle
``s`` of the enabling store (Registers): the events of retire cycles ``r >= s`` carry
``floor((r - s) / (TRTSPRE + 1))``, 0 for the store's own cycle. The SYNC formed at the enable for
retire cycle ``s - 1`` (when that cycle holds records) is taken before the clear and carries the
counter's value before it (0 after reset when ``TSEN`` was not set before); only that stamp
departs from the rule, and the deltas after it give the later stamps exactly.

Overflow
--------

Events enter a queue of 16 entries (the *packet FIFO* of the architecture text, with the word
FIFO behind the packer). An event that finds the queue full is dropped with every packet it
holds; the outcome-bit map is cleared and the lost count grows by the number of packets dropped
(the status register ``TRLOST`` accumulates, saturating); the OVF, SYNC and LCTX packets that a
dropped event carries only because of an earlier drop are not counted. Dropping goes on until the
queue has at most 8 entries; the next traced cycle then forms an event with OVF (the count since
the last OVF) and SYNC, LCTX and LCTX. Outcome bits that were in the map at the drop, and those of
the cycles dropped after it, are lost and not counted. OVF and SYNC come only with a traced
cycle, so a stop (``EN`` = 0) while the encoder drops forms neither, and its OFF is dropped and
counted like every event: the stream ends at the drop, and ``TRSTAT.OVF`` and ``TRLOST`` tell the
loss.

Stall mode
----------

With ``TRCTRL.STALL`` set, the encoder holds issue (both D positions, through the issue-block
input of ``od_core`` that the debug unit also drives: ``od_dsp_top`` ORs the trace hold into
``dbg_issue_block``) while the event queue holds 6 or more entries. The hold is a register; at
most 10 more events can arrive after it rises (the bundles in E1, E2 and W, the two retire
registers and the encoder's input stages), so the queue never overflows and no packet is lost.
While the hold is set the core does not issue: every cycle figure of the program (FIR IPC, branch
and interrupt timing) changes, by the number of cycles the hold is set. The interrupt-latency
bound of the architecture does not hold in stall mode. Stall mode is off at reset. With the port
sink, a funnel that never raises ``trace_ready_i`` stops the core in stall mode.

Sinks
-----

The word FIFO (4 entries of 64 bits) drains to the sink selected by ``TRCTRL.SINK``:

* RAM (``SINK = 0``): ``Cfg.trace_ram_bytes`` of RAM (64-bit words, ``od_ram_1p``), one word
  written per cycle at the write pointer ``TRWPTR``. A read by software or by the debug port takes
  the RAM port for that cycle and the write waits one cycle. Mode ``TRCTRL.RAMMODE``: 0 circular
  (the pointer wraps to 0 and ``TRSTAT.WRAP`` is set; the oldest data are overwritten), 1 stop
  when full (when the last word is written, ``TRSTAT.FULL`` is set, the pointer reads 0 and
  further words are discarded without being counted). Writing ``TRWPTR`` sets the pointer and clears ``WRAP`` and
  ``FULL``. With ``WRAP`` set the oldest valid byte is at ``TRWPTR``; a decoder searches forward
  from there for a SYNC (a SYNC header byte followed by a decodable stream).
* Port (``SINK = 1``): ``trace_o.valid`` is the FIFO's not-empty flag and ``trace_o.data`` its
  oldest word; the word leaves when ``trace_ready_i`` is high. ``valid`` does not depend on
  ``trace_ready_i``; back-pressure fills the FIFO, then the event queue, then drops (or, in stall
  mode, holds the core). Byte 0 of the stream is ``data[7:0]``.

In both sinks byte ``j`` of a word is bits ``[8j+7:8j]``, the earlier byte in the lower lanes.
Reading the RAM: stop the trace (``EN = 0``), wait for ``TRSTAT.BUSY = 0`` (everything formed
has reached the sink, the last word padded with PAD bytes), then read ``TRWPTR`` bytes (or, with
``WRAP``, the whole RAM starting at ``TRWPTR``). ``BUSY`` counts the event formed in the cycle of
the read as well: the OFF of a stop, with the last outcome bits, is formed in the first cycle with
``EN`` 0, so a read in that cycle already shows it. ``TRCTRL.FLUSH`` pads and writes the partial word
while tracing.

Throughput and figures
----------------------

* Two records per cycle are taken every cycle; the encoder never holds the core outside the stall
  mode.
* One packet is formed per cycle, at most 14 bytes; the packer and the sink move 8 bytes per
  cycle. Full rate, the figure for the lossless claim: two records retire every cycle, the RAM sink
  is selected, no RAM read occurs, and over every window of 64 cycles the packets formed average
  at most 0.75 per cycle and 6 bytes per cycle (for example a loop of paired instructions with a
  conditional branch every cycle, or an indirect jump every second cycle, with the sync period
  at 256 packets). Target: no lost packet at full rate into the trace RAM. A stream above these
  averages may drop (an indirect jump with a 4-byte address in every cycle of a long stretch,
  or an interrupt every few cycles).
* Latency: a record on ``retire_o`` in cycle ``t`` reaches the encoder's input register in
  ``t + 1``, the event queue in ``t + 2``, the serializer's output in ``t + 3`` at the earliest,
  the packer in ``t + 4`` and, once its word is complete, the RAM in ``t + 6``.

These figures are targets of this page; what was measured is on the timing page (doc/timing.rst)
and in the test plan.

Pipeline
--------

``od_trace`` (unit top) holds, in stage order:

1. ``od_trace_in``: input register of the retire fields the encoder uses, ``halted_o``, the
   privilege and the loop registers, and the classification and filter comparisons before it. The
   privilege and loop registers leave ``od_core`` in the cycle the records are in W and pass
   three registers (the records pass two on their way to ``retire_o`` and then this one), so they
   describe the state before the records of the same cycle; a tap one register earlier gives the
   privilege after them (RET).
2. ``od_trace_ev``: the filter state, the outcome-bit map, the sync counter, the drop decision
   and the event; the event queue (``od_fifo``, 16 entries of 245 bits) and beside it the queue of
   the events' loop contexts (16 entries of 192 bits), pushed and popped together.
3. ``od_trace_ser``: takes the oldest event and forms one packet per cycle (first present slot
   not yet sent), with the address compression against the reference register and the timestamp
   delta; output register of 16 bytes and a length.
4. ``od_trace_pack``: appends the packet at the fill position (a byte shifter of 8 positions,
   three levels of 2:1 multiplexers) into a 24-byte buffer and moves one complete 64-bit word per
   cycle into the word FIFO; pads on flush.
5. ``od_trace_sink``: the word FIFO, the RAM (``od_ram_1p``, ``Cfg.trace_ram_bytes / 8`` words
   of 64 bits), the write pointer and flags, and the port.
6. ``od_trace_regs``: the registers, the core-local port and the APB accesses' decode and
   answer data; ``od_trace_apb``: the APB bridge, the slave in the debug clock domain with two
   ``od_cdc_handshake`` and its core side; between them the reset-domain handshake ``u_apb_hs``
   (``od_rdc_handshake``) with its combined reset ``u_rst_both`` (``od_rst_both``; the debug
   reset comes synchronized from the debug unit, below).

Registers
---------

The same map at core-local offset ``0x3300 + x`` (``Cfg.periph_base`` + offset; loads and stores
of 32 bits; a byte or halfword store writes its lanes) and at debug APB offset ``0x3800 + x``
(32-bit accesses, ``PSTRB = 4'hF``). Unlisted offsets in ``0x3300`` to ``0x33FF`` raise an access
fault (core) or PSLVERR (APB). Reset values in the table; bits not listed read 0.

The encoder and its registers are reset with the core (``rst_ni``); the APB side of the window
(``od_trace_apb``) is reset by the debug reset only and answers every access across a core reset,
as the debug unit does for its own (doc/debug.rst, Resets). Its core side presents each access to
the register block through the common reset-domain handshake ``u_apb_hs`` (``od_rdc_handshake``,
doc/common.rst, Reset-domain handshake): ``od_trace_apb`` is the requester (debug reset
released in the core clock), ``od_trace_regs`` the responder (core reset); the handshake's tag
registers and synchronizers are reset by ``u_rst_both`` (``od_rst_both``: asserted at clock edges
only while both resets are asserted). The access word is the handshake's request register,
loaded when the bridge starts the access; the answer (data and error) is its answer register,
with a done flag and the access's tag that reach the bridge, together with the block's
out-of-reset flag, through the handshake's two-flop synchronizer reset by the debug reset. An
access made while the core is in reset, and one in progress when the core reset asserts that the
block has not answered, end with PSLVERR and PRDATA 0; the window works again once the reset is
released. After a core reset the register block takes an access only once the request has been
low, so an access presented across the reset is not taken again.

The registers and the outputs of the encoder that the core and the sink sample (the fields,
the flush and write-pointer strobes, the RAM read) are under the core reset, so a debug reset
alone must not change them between clock edges. The register block therefore takes the request
and its tag through the handshake's synchronizer and sees the debug reset only as the debug
unit's synchronizer gives it (``u_dbg.u_core.u_sync_dbg_live``, input ``dbg_live_i`` of
``od_trace``), so both blocks see a debug reset in the same cycle. While the synchronized debug
reset shows the block takes no access and the done flag is cleared, at clock edges. The access
word cannot be loaded while it is presented, and the tag is reset only with both resets and
never changes at a debug reset, so a debug reset changes only the request (it falls) and the
block never takes an access half presented or with a word that was not started. An access taken
before the synchronized debug reset completes with all its register writes; its answer is
dropped. The request and the tag change in Gray order, never at the same clock edge, and the
block takes an access only when the synchronized request is set and the synchronized tag has
been the same for at least one cycle; whichever way each bit resolves, an access is therefore
never taken twice (a ``TRRDATA`` read advances ``TRRADDR`` once) or with the tag of another
access, and a tag taken a cycle late delays the access by that cycle. In the other direction the
done flag and its tag change together when the flag rises, and the bridge waits for one tag
value, so a skew there delays the answer by a cycle and never makes one. The answer register
loads only in the cycle that completes an access the block took, which a core reset cannot
cause, and the tag of the done flag is reset only with both resets, so a core reset clears only
the flag and an answer whose flag crossed before the reset is whole.

=====  =========  ======  =======================================================  ==========
x      name       access  fields                                                   reset
=====  =========  ======  =======================================================  ==========
0x00   TRCTRL     RW      [0] EN, [1] SINK (0 RAM, 1 port), [2] RAMMODE (0         0x0000_3000
                          circular, 1 stop when full), [3] STALL, [4] TSEN,
                          [5] FLUSH (write 1: pad and write the partial word;
                          reads 0), [9:8] FILT, [12] PRIVM, [13] PRIVU
0x04   TRSTAT     R/W1C   [0] BUSY (an event, packet, byte or word is still on     0
                          its way to the sink; a partial word counts until it
                          is padded: by FLUSH or when EN is 0), [1] OVF
                          (sticky: packets were lost; write 1 clears), [2] FULL,
                          [3] WRAP (read only here; cleared by a write of
                          TRWPTR), [4] HOLD (the stall mode holds issue now),
                          [12:8] event queue entries
0x08   TRLOST     R/W     lost packets since the last write (any write clears),    0
                          saturating at 0xFFFF_FFFF
0x0C   TRSYNC     RW      [15:0] sync period in packets (0: no periodic sync)      0x0000_0100
0x10   TRTSPRE    RW      [15:0] timestamp prescale                                0
0x14   TRTS       R       timestamp counter                                        0
0x18   TRSTART    RW      [31:1] start address (range low bound, start trigger)    0
0x1C   TRSTOP     RW      [31:1] stop address (range high bound, exclusive;        0
                          stop trigger)
0x20   TRWPTR     RW      byte offset of the next RAM word (multiple of 8, below   0
                          ``Cfg.trace_ram_bytes``); a write sets it and clears
                          WRAP and FULL
0x24   TRRAMSZ    R       ``Cfg.trace_ram_bytes``                                  config
0x28   TRRADDR    RW      byte offset of the next TRRDATA read (multiple of 4)     0
0x2C   TRRDATA    R       the RAM word at TRRADDR; a read advances TRRADDR by 4,   —
                          wrapping at ``Cfg.trace_ram_bytes``
=====  =========  ======  =======================================================  ==========

Trace RAM window: core-local offsets ``0x8000`` to ``0x8000 + Cfg.trace_ram_bytes - 1`` (8 KB
npu-control, 1 KB sensor-hub) read the RAM as 32-bit words (byte offset ``o`` reads bytes
``o .. o + 3`` of the stream; loads of 8 or 16 bits return their lanes). A store to the window is
ignored; a load or store above the RAM size (up to ``0x9FFF``) raises an access fault. Writes of
read-only registers and fields are ignored. The fields of TRCTRL other than EN and FLUSH, and
TRSYNC, TRTSPRE, TRSTART and TRSTOP, are meant to be written while EN is 0; TSEN is taken with each
event. A RAM read in the same
cycle as a sink write delays the write; reads are meant for a stopped trace.

A core-local store to TRCTRL, TRSTART or TRSTOP whose record is on ``retire_o`` in cycle ``s``
writes the register at the end of cycle ``s - 1`` (the LSU presents it in the cycle after the
store leaves W). The encoder takes a retire cycle one cycle after ``retire_o``, so ``EN`` acts
from retire cycle ``s - 1`` on: after an enabling store the first SYNC names the oldest record of
retire cycle ``s - 1`` (up to three records before the store) or, when that cycle is empty, of
the store's own cycle; after a disabling store the last traced retire cycle is at or before
``s - 2``, so the trace ends after a record one to four records before the store. TRSTART and
TRSTOP are compared as the records reach ``retire_o``: the new value applies from retire cycle
``s`` on, the store's own records included. An APB write acts at the end of the cycle in which
the register block takes it, with no fixed relation to the program.

Core-local and APB accesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register block serves the core-local port and the APB bridge side by side. A core-local
access never waits and is never held; an APB access waits at most one core cycle for it.

* Core-local accesses: the port has no ready (doc/irq.rst, Register port). Every core-local
  access to the registers or the RAM window is performed in its request cycle, with the timing
  of doc/lsu.rst (Core-local accesses), whatever the APB side does: the wait is 0 cycles and the
  APB costs the core no cycle.
* APB accesses: an access is *presented* in a cycle in which the reset-domain handshake
  ``u_apb_hs`` offers it to the block (its settled synchronized request, the block out of reset
  and no answer being formed; the rules above and doc/common.rst, Reset-domain handshake); the
  block's ready (``apb_ready_o``) is low only for the ``TRRDATA`` case below. A register access
  (a read or a write of any offset of the window; one outside the map ends with PSLVERR) is
  taken in the first cycle in which it is presented, with or without a core-local access in that cycle:
  wait 0 cycles. A ``TRRDATA`` read needs the trace RAM's one port: it is taken in the first
  cycle in which it is presented unless a core-local access reads the RAM in that cycle (a
  window load or a ``TRRDATA`` load), and then in the next cycle: wait at most 1 core cycle.
  The bound rests on the core-local port: a core-local load makes its request in its issue
  cycle and takes the response in the next cycle, in which no core-local request is made
  (doc/lsu.rst, Core-local accesses), so two core-local RAM reads are never in consecutive
  cycles.
* From its take, the APB answer is fixed: register data with the take, RAM data one cycle
  later, both into the handshake's answer register in the cycle after the take. The whole APB transfer is on the debug page
  (doc/debug.rst, Accesses and latency).
* A cycle that takes both accesses: each read returns the register as it was at the start of
  the cycle (neither sees the other's write), and both writes act at the end of the cycle. Where
  both write one register (``TRWPTR`` included), the bytes that the core-local store enables
  take its data and the other bytes take the APB word, so a 32-bit store sets the whole
  register. The write-1 actions (``TRCTRL.FLUSH``, the clear of ``TRSTAT.OVF``) and the clear
  of ``TRLOST`` act when either access carries them. A write of ``TRRADDR`` by one port takes
  precedence over the advance of a ``TRRDATA`` read by the other. Two ``TRRDATA`` reads are
  never taken in one cycle (above).

Timing variation for core code. The debug port is asynchronous to the program, like the AXI
slave; the trace window adds no variation to the cycle count of core code. Core-local accesses
keep their timing whatever the APB does, and outside the stall mode the encoder never holds
the core. What an APB access can change is data and the trace itself: a write acts at an edge
with no fixed relation to the program, so a core-local load may read the value before or after
it (an APB ``TRRDATA`` read advances ``TRRADDR`` the same way); a write of ``TRCTRL`` starts,
stops, filters or flushes the trace; an APB ``TRRDATA`` read takes the RAM port for one cycle
and delays a sink write by that cycle, as a core-local read does, which outside the stall mode
can at most make the event queue reach a drop sooner (lost trace, counted in ``TRLOST``). In
the stall mode that delay, like every back-pressure, can lengthen the issue hold, and the stall
mode changes the program's cycle figures anyway (Stall mode).

Integration
-----------

New ports of ``od_dsp_top`` (doc/integration.rst):

* ``trace_o`` (``od_pkg::od_trace_port_t``: ``valid``, ``data[63:0]``), output, core clock;
* ``trace_ready_i``, input, core clock; tie to 1 when the port sink is not used.

Inside ``od_dsp_top``: ``u_trace`` (``od_trace``) takes ``retire_o`` and ``halted_o`` of
``u_retire_port``, the new ``trc_*`` outputs of ``u_core``, the LSU's register request
(``periph_req``) with its read data returned to ``u_irq`` (the register block answers as for the
ECC registers; the RAM window data join the response one cycle later), and the APB transfers of
``0x3800`` to ``0x3FFF`` (``od_dsp_top`` splits ``PSEL`` between ``u_dbg`` and ``u_trace`` by
``PADDR``). Its hold output is ORed into ``u_core``'s ``dbg_issue_block_i``.

Verification hooks
------------------

The bench keeps ``trace_ready_i`` at 1 unless a test changes it. A checker decodes the packets
(from the RAM window, the APB or the port) with the program image and compares every PC with the
retire records; the test plan lists the cases (doc/testplan.rst).
