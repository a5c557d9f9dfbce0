Align unit
==========

This page is the specification and microarchitecture of ``rtl/align``: the align unit
(``od_align``), its four-line fetch queue (``od_fetch_queue``) and the RVC expander
(``od_rvc_expand``). The loop buffer (``od_loop_buffer``) also belongs to this folder; it has a
page of its own (doc/loop_buffer.rst) and sits beside the fetch unit, not in od_align (end of this
page). ``rtl/align/align.f`` lists the files. Types are in ``rtl/pkg/od_pkg.sv``. The fetch unit that writes the queue is
described in the fetch page; decode, which reads the bundles, in the decode page.

The align unit turns the stream of 64-bit fetch lines into bundles of two instructions in the D
stage, following the align unit of the thesis "Scalable DSP Core Architecture Addressing Compiler
Requirements" (publications on the align unit and the instruction buffer): the fetch bundle (one
line) and the execution bundle (two instructions of 16 or 32 bits) are decoupled by a small line
buffer, and realignment works at the granularity of the smallest instruction (a halfword here).

Summary
-------

* Four-line fetch queue, one line written per cycle, or two (a line pair of fetch: the line that
  holds a fetch target at its last halfword and halfword 0 of the next line); written lines are
  usable in the next cycle.
* Realignment at 16-bit granularity: an instruction may start at any halfword of a line; a 32-bit
  instruction may straddle two lines.
* RVC instructions (RV32C, including C.FLW, C.FSW, C.FLWSP, C.FSWSP) are expanded to their 32-bit
  form; illegal RVC encodings are expanded to the all-zero word.
* The two oldest instructions are presented as an ``od_bundle_t`` (``inst[0]`` older); decode
  answers with ``consume`` (0, 1 or 2) in the same cycle.
* Halfwords after a predicted-taken instruction (or a loop back edge) in its line never reach the
  queue's valid range; the instruction that ends such a line carries the prediction.
* ``flush_i`` (any redirect) empties the queue and invalidates the bundle in the same cycle.

Ports of od_align
-----------------

Parameter: ``parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL`` (uses
``Cfg.fq_lines``, which must be 4; checked at elaboration).

=====================  ====  =========================  ==========================================
port                   dir   type                       meaning
=====================  ====  =========================  ==========================================
``clk_i``              in    ``logic``                  core clock
``rst_ni``             in    ``logic``                  asynchronous reset, active low
*line write*
``fl_valid_i``         in    ``logic``                  a line is written this cycle
``fl_addr_i``          in    ``od_pkg::line_addr_t``    address of the line (bits [31:3])
``fl_start_i``         in    ``logic [1:0]``            first valid halfword of the line
``fl_end_i``           in    ``logic [1:0]``            last valid halfword of the line
``fl_data_i``          in    ``logic [63:0]``           line data; halfword ``i`` is
                                                        ``fl_data_i[16*i+15:16*i]``
``fl_fault_i``         in    ``logic [1:0]``            ``[k]``: bytes ``4k..4k+3`` of the line
                                                        have an instruction access fault (a
                                                        faulting line has both bits, a PMP-denied
                                                        word one)
``fl_taken_i``         in    ``logic``                  the instruction that ends the line is
                                                        predicted taken (branch, jump or loop
                                                        back edge)
``fl_target_i``        in    ``logic [31:0]``           predicted target (bit 0 is 0)
``fl_loop_end_i``      in    ``logic [1:0]``            hardware-loop back edge taken after the
                                                        instruction that ends the line (L1, L0)
*pair: next line*
``fl2_valid_i``        in    ``logic``                  a second line is written after the first
                                                        (only with ``fl_valid_i``)
``fl2_data_i``         in    ``logic [63:0]``           its data; its address is
                                                        ``fl_addr_i + 1``, its valid halfword
                                                        is halfword 0 only
``fl2_fault_i``        in    ``logic [1:0]``            its fault words; the line is never
                                                        predicted taken and has no loop mark
*queue status*
``fq_count_o``         out   ``logic [2:0]``            lines in the queue (registered, 0..4)
*flush*
``flush_i``            in    ``logic``                  a redirect is in F1 this cycle: discard
                                                        everything
*bundle (D)*
``bundle_o``           out   ``od_pkg::od_bundle_t``    two oldest instructions, ``[0]`` older
``consume_i``          in    ``logic [1:0]``            instructions decode takes this cycle
                                                        (0, 1 or 2, oldest first)
=====================  ====  =========================  ==========================================

All outputs except the ``valid`` bits of ``bundle_o`` come straight from registers.
``bundle_o[i].valid`` is the registered valid bit ANDed with ``!flush_i``.

Line write interface
--------------------

A line occupies one queue entry. Its *valid halfwords* are ``fl_start_i`` to ``fl_end_i``
inclusive; halfword ``i`` has the address ``{fl_addr_i, 3'b000} + 2*i``. The writer guarantees
``fl_start_i <= fl_end_i`` (asserted). Halfwords outside the valid range are never used: those below
``fl_start_i`` precede a branch target inside the line, those above ``fl_end_i`` follow a
predicted-taken instruction or a loop end.

Rules the writer (od_fetch) follows, each asserted in od_align:

* at most one line per cycle, or a pair (``fl_valid_i`` and ``fl2_valid_i``); never more lines
  than the queue has free entries (``fq_count_o`` + lines written <= 4; the fetch unit reserves a
  queue entry for every line it requests, two for a pair);
* the second line of a pair has the address ``fl_addr_i + 1``, the valid range 0 to 0, no
  prediction and no loop mark;
* a word with its ``fl_fault_i`` bit carries all-zero data (so every halfword of a faulting word
  is the 16-bit parcel ``0x0000``);
* ``fl_target_i`` and ``fl_loop_end_i`` are zero when ``fl_taken_i`` is 0.

A line written in a cycle with ``flush_i`` is discarded.

Instruction stream
------------------

The *stream* is the concatenation, in queue order, of the valid halfwords of the lines in the queue,
starting at the *read position*. Instructions are cut from the stream in order:

* a parcel whose bits [1:0] are ``11`` starts a 32-bit instruction made of it and the next halfword
  of the stream (the next valid halfword of the same line, or the first valid halfword of the next
  line); any other parcel is a 16-bit (RVC) instruction;
* the PC of an instruction is the address of its first parcel;
* a 32-bit instruction whose first parcel is the last valid halfword of a line takes its second
  parcel from the first valid halfword of the next line, whatever that line's address (the fetch
  unit guarantees that this only happens between sequential lines, see the fetch page).

After reset and after a flush the queue is empty and the read position is the first valid halfword
of the next line written.

Fetch queue
-----------

``od_fetch_queue`` holds four lines (``Cfg.fq_lines`` = 4) in a circular buffer of flops, each with
the fields of the line write interface. It is written at the tail; it is read at any entry (the
align logic looks at all four). A line is *freed* at the end of the cycle in which the read
position moves past its last valid halfword, i.e. when the first parcel of the oldest instruction
not yet consumed lies in a later line (or in no line yet). ``fq_count_o`` is the number of lines
held after the frees and the write of the previous cycle; it is a register. Freeing uses only
registered state plus the ``consume_i`` select (see Timing).

Bundle
------

Let ``X`` be the line that holds the first parcel of the oldest unconsumed instruction and ``Y`` the
line after ``X`` in the queue. A line is *available* from the cycle after it is written.

* ``inst[0]`` is valid when the oldest unconsumed instruction is complete in available lines
  (``X``, and ``Y`` when it is a 32-bit instruction whose first parcel is the last valid halfword
  of ``X``).
* ``inst[1]`` is valid when ``inst[0]`` is valid and the next instruction is complete in available
  lines and all its parcels lie in ``X`` or ``Y``. An instruction that would need the line after
  ``Y`` waits to be ``inst[0]`` of a later bundle. This happens only when ``Y`` has fewer valid
  halfwords than needed (a target line that starts late or a short taken line); it is a static
  function of the code layout and the predictions.

While decode consumes nothing, the bundle is presented again: ``inst[0]`` does not change while it
is valid, and ``inst[1]`` can only go from invalid to valid (when ``Y`` becomes available).

Fields of each valid instruction:

================  ==================================================================================
field             value
================  ==================================================================================
``valid``         as above; forced to 0 in a cycle with ``flush_i``
``pc``            address of the first parcel
``instr``         32-bit instruction: ``{parcel1, parcel0}``; RVC: the expansion (table below);
                  illegal RVC: ``32'h0000_0000``
``raw``           32-bit: ``{parcel1, parcel0}``; RVC: ``{16'h0000, parcel0}``
``rvc``           1 for a 16-bit instruction
``pred_taken``    1 when the instruction *ends* a line written with ``fl_taken_i``
``pred_target``   that line's ``fl_target_i`` when ``pred_taken``, else 0
``loop_end``      that line's ``fl_loop_end_i`` when the instruction ends a line, else 0
``fault``         ``FETCH_ACCESS`` when any parcel lies in a word written with its ``fl_fault_i``
                  bit, else ``FETCH_OK`` (``FETCH_MISALIGN`` is never produced)
``fault_upper``   1 when the instruction is 32-bit, its first parcel's word has no fault and its
                  second parcel's word has one (in the same line or the next; the trap unit
                  reports ``pc + 2`` as the faulting address)
================  ==================================================================================

An instruction *ends* a line when one of its parcels is the line's last valid halfword. If both
parcels of a 32-bit instruction end a line (the first parcel ends one line, the second parcel is
the only valid halfword of the next), the second parcel's line gives ``pred_taken``,
``pred_target`` and ``loop_end``. The fields of an instruction whose valid is 0 are don't-care.

The bits of a faulting instruction are cut from the data as delivered (zeros for a faulting word),
so its length and fields are deterministic; decode ignores them and raises the access fault, which
takes effect only if the instruction would commit.

consume
-------

``consume_i`` is the number of instructions decode takes from the bundle this cycle, oldest first:
0, 1 (``inst[0]``) or 2 (both). It must not exceed the number of valid instructions
(``consume_i = 2`` needs ``inst[1].valid``, ``consume_i >= 1`` needs ``inst[0].valid``); 3 is
illegal. Both are asserted. ``consume_i`` is ignored in a cycle with ``flush_i``.

Cycle model
-----------

The unit is fully described by this model, evaluated at every rising clock edge (end of cycle
``t``); the bundle of cycle ``t+1`` is computed from the state after the edge:

1. If ``flush_i``: the queue becomes empty, the read position becomes "start of the next line",
   the line written in cycle ``t`` is dropped. Stop.
2. Advance the read position past ``consume_i`` instructions; free every line whose valid
   halfwords are all behind the position.
3. If ``fl_valid_i``: append the line at the tail; then, if ``fl2_valid_i``, append the second
   line of the pair after it.
4. ``fq_count_o`` for cycle ``t+1`` is the number of lines held; the bundle for cycle ``t+1`` is
   formed by the Bundle rules from the lines held (all now available).

Consequences used by the pipeline timing: a line written at the end of F2 in cycle ``t`` is decoded
in cycle ``t+1`` (no extra cycle in the align unit); after a flush in cycle ``t`` the first
bundle can be presented in cycle ``t+2`` (target fetched in F1 at ``t``, written at the end of
F2 in ``t+1``). With a line every cycle and decode taking two 32-bit instructions a cycle, the
queue sustains two instructions per cycle at every halfword alignment.

Examples (halfwords written ``A0..A3`` for line A; ``L`` marks a 32-bit first parcel):

* ``A`` = ``[A0 L, A1, A2, A3]`` sequential with ``B`` = ``[B0, ...]``: bundle ``{A0A1, A2}``,
  then ``{A3, B0...}``.
* Straddle: ``A3`` is ``L``: ``inst[0]`` = ``{B0, A3}`` with ``pc`` = address of ``A3``; valid
  from the cycle after ``B`` is written.
* Predicted-taken 16-bit jump at ``A1`` (``fl_end_i`` = 1, ``fl_taken_i``): ``A1`` has
  ``pred_taken``; ``A2``, ``A3`` never appear; the next instruction is the first valid halfword
  of the target line ``T`` (for example ``fl_start_i`` = 2 when the target is at ``T`` + 4).
* A target at halfword 3 whose instruction is 32-bit needs the target line and the next line: it
  is presented one cycle after the second line is written. Fetch writes both in one cycle (a
  pair: ``T`` = ``[T3 L]``, second line ``[U0]``), so ``inst[0]`` = ``{U0, T3}`` in the next
  cycle; ``inst[1]`` (from ``U1`` on, the line written one cycle later) is not in ``X`` or ``Y``
  and follows in the next bundle.

RVC expansion
-------------

``od_rvc_expand`` is combinational: ``parcel_i[15:0]`` in, ``instr_o[31:0]`` out;
``instr_o`` is zero for an illegal encoding. The expansions are those of the RISC-V unprivileged
specification, chapter "C" Standard Extension for Compressed Instructions, for RV32 with F and
without D. Register fields: ``rd'``, ``rs1'``, ``rs2'`` are ``8 + field``; immediates are as the
RISC-V specification scatters them. HINT encodings (for example ``C.NOP`` with a nonzero
immediate, ``C.LI``/``C.LUI``/``C.MV``/``C.ADD``/``C.SLLI`` with ``rd = x0``, shifts by zero) are
legal and expanded literally.

==========  =====  ==================================  =============================================
quadrant    f3     instruction                         expansion, and the illegal cases
==========  =====  ==================================  =============================================
00          000    C.ADDI4SPN                          ``addi rd', x2, nzuimm``; illegal when
                                                       ``nzuimm = 0`` (this includes ``0x0000``)
00          001    C.FLD                               illegal (no D)
00          010    C.LW                                ``lw rd', uimm(rs1')``
00          011    C.FLW                               ``flw rd', uimm(rs1')``
00          100    reserved                            illegal
00          101    C.FSD                               illegal (no D)
00          110    C.SW                                ``sw rs2', uimm(rs1')``
00          111    C.FSW                               ``fsw rs2', uimm(rs1')``
01          000    C.NOP / C.ADDI                      ``addi rd, rd, nzimm``
01          001    C.JAL                               ``jal x1, offset``
01          010    C.LI                                ``addi rd, x0, imm``
01          011    C.ADDI16SP (``rd = 2``)             ``addi x2, x2, nzimm``; illegal when
                                                       ``nzimm = 0``
01          011    C.LUI (``rd != 2``)                 ``lui rd, nzimm``; illegal when ``nzimm = 0``
01          100    C.SRLI, C.SRAI (``[11:10]`` 00,01)  ``srli``/``srai rd', rd', shamt``; illegal
                                                       when ``[12] = 1``
01          100    C.ANDI (``[11:10]`` = 10)           ``andi rd', rd', imm``
01          100    C.SUB, C.XOR, C.OR, C.AND           ``sub``/``xor``/``or``/``and rd', rd', rs2'``
                   (``[12:10]`` = 011, ``[6:5]``)      by ``[6:5]`` = 00, 01, 10, 11;
                                                       illegal when ``[12] = 1`` (RV64 forms and
                                                       reserved)
01          101    C.J                                 ``jal x0, offset``
01          110    C.BEQZ                              ``beq rs1', x0, offset``
01          111    C.BNEZ                              ``bne rs1', x0, offset``
10          000    C.SLLI                              ``slli rd, rd, shamt``; illegal when
                                                       ``[12] = 1``
10          001    C.FLDSP                             illegal (no D)
10          010    C.LWSP                              ``lw rd, uimm(x2)``; illegal when ``rd = 0``
10          011    C.FLWSP                             ``flw rd, uimm(x2)``
10          100    C.JR (``[12]=0``, ``rs2=0``)        ``jalr x0, 0(rs1)``; illegal when ``rs1 = 0``
10          100    C.MV (``[12]=0``, ``rs2!=0``)       ``add rd, x0, rs2``
10          100    C.EBREAK (``[12]=1``, rd=rs2=0)     ``ebreak``
10          100    C.JALR (``[12]=1``, ``rs2=0``)      ``jalr x1, 0(rs1)`` (``rs1 != 0``)
10          100    C.ADD (``[12]=1``, ``rs2!=0``)      ``add rd, rd, rs2``
10          101    C.FSDSP                             illegal (no D)
10          110    C.SWSP                              ``sw rs2, uimm(x2)``
10          111    C.FSWSP                             ``fsw rs2, uimm(x2)``
==========  =====  ==================================  =============================================

Quadrant 11 is not an RVC instruction. C.FLW, C.FSW, C.FLWSP and C.FSWSP always expand; whether
they are legal (``mstatus.FS`` not Off) is decided by decode on the expanded FLW/FSW, not here.
Decode raises illegal instruction for ``instr = 0`` with ``mtval = raw`` (the 16 RVC bits
zero-extended). A 32-bit instruction is passed unchanged, whatever its bits [4:2] (decode rejects
longer encodings).

Microarchitecture
-----------------

Read position. The position of the oldest unconsumed instruction is a queue entry index and a
halfword offset ``(slot, off)``. The effective offset inside a line is ``max(off, start)``: moving
to the next line sets ``off = 0``, so the first valid halfword of a late-starting target line is
found without knowing the line when the move is decided.

Two writes. The queue writes the first line at the tail and the second line of a pair at the
tail plus one, and counts both. A candidate takes a line that is being written from the write
port: the first line when the line's position relative to the head equals ``fq_count``, the
second when it equals ``fq_count + 1`` (a 2:1 multiplexer more in front of the 5:1 line
multiplexer, selected from registered counts and ``fl2_valid_i``).

Candidates. The bundle register (two ``od_inst_t``) is loaded every cycle with one of three
candidate bundles, built in the previous cycle from registered state:

* candidate 0 starts at the current position ``p0`` (decode took nothing; the same instructions
  again, possibly with ``inst[1]`` newly complete);
* candidate 1 starts at ``p1``, the position after ``inst[0]``;
* candidate 2 starts at ``p2``, the position after ``inst[1]``.

``p0``, ``p1`` and ``p2`` are registers: when a candidate is built, the positions after its two
instructions are computed with it and registered together with it. Each candidate looks at two
lines, its ``X`` (entry of its position) and ``Y`` (next entry), each taken from the queue or,
when it is the line being written this cycle, from the write port (bypass). From the two lines
it selects the four stream halfwords at the position (an 8:1 halfword multiplexer per halfword,
selects from registered start/end fields), finds the two instruction lengths, expands both
parcels through ``od_rvc_expand`` (six expanders, two per candidate) and forms every field of
``od_inst_t``. ``consume_i`` then selects one of the three candidates, with its ``p0``, ``p1``,
``p2`` and the number of lines to free, through a 3:1 multiplexer in front of the registers.
With ``flush_i`` the registers take the empty state instead.

Timing. ``consume_i`` is the latest signal of the front end: decode computes it from the bundle
register and the registered scoreboard. In od_align it drives only the select of the 3:1
multiplexers in front of about 300 flops (bundle, positions, queue head and count); no
arithmetic or lookup follows it. The candidate logic runs in parallel from registers and from the
line being written: ITCM data arrives early in F2 (RAM clock-to-output), then a 5:1 line
multiplexer, the 8:1 halfword multiplexer, the length bits, the second-instruction multiplexer
and the RVC expander (about 12 gate levels) precede the 3:1 multiplexer. Neither path
contains an adder wider than 3 bits or a search over the queue; both fit the 2.5 ns cycle.
``fq_count_o`` is a register, so the fetch unit's room check is registered state as well.

Determinism. The bundle sequence depends only on the lines written (code layout, predictions)
and on the cycle each line is written; loop-buffer hits change neither.

Assertions (``ifndef SYNTHESIS``): no write into a full queue (two free entries for a pair), a
second line only with the first and with no taken fields when not taken, at most four lines held,
``fl_start_i <= fl_end_i``, faulting words carry zero data, ``consume_i`` within the valid
instructions and never 3, ``inst[1]`` valid implies ``inst[0]`` valid, a held ``inst[0]`` stays
unchanged, the candidate select is one-hot.

Loop buffer
-----------

The loop buffer (``od_loop_buffer``, 32 lines 4-way in npu-control, 8 lines 2-way in sensor-hub)
is specified on the loop-buffer page and instantiated in od_core beside od_fetch: fetch drives its
F1 lookup and F2 allocation and takes its data on a hit (fetch page). od_align is not connected
to it: the fetch queue holds its own copy of every line, so the executed bits need no report from
the queue (the buffer updates them at the F2 use, with its own check of the loop ranges), and a
line reaches the queue in the same cycle with or without a hit. On a hit the ITCM request stays
and only the bank read is suppressed (``od_itcm_fetch_req_t.lb_hit``), so the arbitration never
depends on the buffer contents.
