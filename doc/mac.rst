MAC unit
========

This page is the microarchitecture of ``rtl/mac``: the MAC unit ``od_mac`` of slot 1 with its four
40-bit accumulators, and its sub-modules. Instruction semantics are those of the instruction-set
page (MAC and complex MAC, custom-3 ``f3 = 110``, and accumulator operations, ``f3 = 111``;
dynamic flags); the
CSRs are those of the registers page (``acc0l`` to ``acc3h`` at 0x830 to 0x837, ``odflags``
[11:8]); the pipeline controls are those of the inter-unit interfaces page. Saturation, rounding
and the fractional left shift follow the thesis "Scalable DSP Core Architecture Addressing
Compiler Requirements", sections 2.2 (Saturation), 2.3 (Rounding) and 2.4 (Fixed-Point,
Floating-Point). ``rtl/mac/mac.f`` lists the files of the folder in dependency order.

This page is the specification the MAC unit testbench is written from: the port list, the
request encoding, the stage occupancy rules, the forwarding and the arithmetic below are
normative for ``od_mac``.

Files
-----

=====================  =============================================================================
file                   content
=====================  =============================================================================
``od_mac_pkg.sv``      request struct ``od_mac_req_t``, operation encoding ``od_mac_op_e``, the
                       E1/E2 record, carry-save helpers, ``mac_req_from_instr()``
``od_mac_mul.sv``      signed radix-4 Booth multiplier to a carry-save pair (16 x 16 and 9 x 9
                       instances), with product negation
``od_mac_lane.sv``     one 16 x 16 multiplier lane of E1: the product with the fractional shift,
                       the ``-1 x -1`` saturation and the negation; in lanes 0 and 1
                       (``Bytes = 1``) also the sum of the lane's two byte products
``od_mac_e1.sv``       E1 datapath: operand crossbar, the four multiplier lanes (lanes 2 and 3
                       only with ``Cfg.cmac_en``), the product reduction of each accumulate
                       lane, move rows, the decoded E2 controls
``od_mac_acc.sv``      E2 accumulate of one lane: 3:2 compressor, 41-bit add, 40-bit saturation
``od_mac_extract.sv``  E2 extract of one accumulator: shift, rounding, saturation to 32 or 16 bits
``od_mac.sv``          pipeline registers, accumulator file, forwarding, predicate read port, CSRs,
                       clock gates, commit
=====================  =============================================================================

Stage summary
-------------

====  ==========================================================================================
E1    lane operand crossbar; four 16 x 16 Booth multipliers (multiplier lanes 0 to 3) and four
      9 x 9 byte multipliers, each reduced to a carry-save pair; fractional doubling and the
      ``-1 x -1`` case; per-product negation; product sums (one 4:2 compressor per accumulate
      lane); move rows for accumulator writes; all kept in carry-save form and registered at
      ``e1_adv_i`` with the predicate result ``e1_pred_off_i``
E2    accumulator read (W result forwarded, else committed), per accumulate lane (0 and 1) a 3:2
      compressor, one 41-bit add and the 40-bit saturation select; the extract (shift 0 to 31,
      rounding, saturation to 32 or 16 bits, packed pair) and accumulator reads to the GPR
      result; the E2 result is registered into the unit's speculative W stage at ``e2_adv_i``
W     the speculative accumulator results (forwarded to E2 and to the predicate read port, shown
      on the retire outputs); they become architectural when the instruction leaves W with
      ``commit_i``
====  ==========================================================================================

Two kinds of lane: the four *multiplier lanes* of E1 (one 16 x 16 product each) and the two
*accumulate lanes* of E2, W and the read ports (one accumulator each: lane 0 the destination
``dst``, lane 1 ``dst | 1``). Where this page says "lane" alone it means an accumulate lane.

Latencies (instruction-set and architecture pages): a MAC, complex MAC or accumulator write
followed by any instruction reading that accumulator's value (MAC, extract, move) issues back
to back; an
extract or accumulator read (ACCRL, ACCRH) to a GPR has latency 2 (result at the end of E2,
forwarded from W by ``od_core``); a dynamically predicated instruction testing an accumulator
written by the instruction just before it waits one cycle (flags are read in E1, see
`Accumulator predicate read port`_).

Architectural state
-------------------

* ``acc[0..3]``: 40-bit two's-complement values. Not reset (the instruction-set page: software
  initialises them); datapath registers with an enable.
* ``V[0..3]``: the saturation flag of each accumulator, reset to 0. It is ``odflags`` [8 + i].
* ``Z`` and ``S`` of an accumulator are functions of its value (``acc == 0``, ``acc[39]``) and
  are not stored.

od_mac ports
------------

Parameters: ``Cfg`` (``od_pkg::od_cfg_t``, checked with ``od_cfg_check``); type parameters
``mac_req_t`` (default ``od_mac_pkg::od_mac_req_t``), ``csr_rd_req_t``, ``csr_rd_rsp_t``,
``csr_wr_t`` (defaults the ``od_pkg`` CSR bus structs). Each type parameter must have the width of
its default (checked at elaboration).

=====================  ===  =====================  =================================================
port                   dir  type                   meaning
=====================  ===  =====================  =================================================
``clk_i``              in   ``logic``              clock
``rst_ni``             in   ``logic``              asynchronous reset, active low
``test_en_i``          in   ``logic``              scan enable: the unit's clock gates stay on
*pipeline control*
``e1_adv_i``           in   ``logic``              E1 moves to E2 at the end of the cycle
``e2_adv_i``           in   ``logic``              E2 moves to W
``w_adv_i``            in   ``logic``              W leaves (commit or trap)
``kill_e1_i``          in   ``logic``              the slot-1 instruction in E1 is discarded
``kill_e2_i``          in   ``logic``              the slot-1 instruction in E2 is discarded
``commit_i``           in   ``logic``              the slot-1 instruction in W commits (with
                                                   ``w_adv_i``)
``e1_pred_off_i``      in   ``logic``              the E1 instruction is predicated off (late in
                                                   the cycle; only registered)
*E1 request*
``req_i``              in   ``mac_req_t``          slot-1 MAC-class instruction in E1 with its
                                                   operands after forwarding
``acc_wr_e1_o``        out  ``logic [3:0]``        accumulators the E1 request writes (decoded from
                                                   ``req_i``; 0 when ``req_i.valid`` is 0)
*E2 result*
``e2_valid_o``         out  ``logic``              E2 holds a MAC-class instruction (predicated off
                                                   or not)
``e2_result_o``        out  ``word_t``             GPR result of EXTR, EXTRH, EXTRP, ACCRL, ACCRH;
                                                   0 for other operations and when E2 is empty
``e2_dflags_o``        out  ``od_dflags_t``        its dynamic flags: ``z`` = result is 0, ``s`` =
                                                   bit 31, ``v`` = the extract saturated
``acc_wr_e2_o``        out  ``logic [3:0]``        registered: accumulators the E2 instruction
                                                   writes (predicated-off: 0)
*W results*
``w_acc_we_o``         out  ``logic [3:0]``        registered: accumulators the W instruction
                                                   writes (in flight; ``od_core`` qualifies the
                                                   retire record with the commit)
``w_acc_wdata_o``      out  ``acc_t [1:0]``        their values: [0] for the lower written index,
                                                   [1] for the upper (dual operations)
``busy_o``             out  ``logic``              registered: E2 or W holds a MAC-class
                                                   instruction
*predicate port (E1)*
``pr_idx_i``           in   ``acc_idx_t``          accumulator tested by the slot-1 E1 predicate
``pr_dflags_o``        out  ``od_dflags_t``        its latest flags (W result, else committed)
*CSR bus*
``csr_rd_req_i``       in   ``csr_rd_req_t``       CSR read in E1 (``hit`` decoded from the number,
                                                   independent of ``re``)
``csr_rd_rsp_o``       out  ``csr_rd_rsp_t``       ``hit`` and data for 0x830 to 0x837
``csr_wr_i``           in   ``csr_wr_t``           CSR write at W (0x830 to 0x837 and ``odflags``)
``acc_v_o``            out  ``logic [3:0]``        committed V flags, ``odflags`` [11:8] for the
                                                   branch file's read
*shadow-stack hooks*
``ss_acc_o``           out  ``acc_t [3:0]``        committed accumulators
``ss_restore_i``       in   ``logic``              load the committed state from ``ss_acc_i`` and
                                                   ``ss_v_i`` at the end of this cycle
``ss_acc_i``           in   ``acc_t [3:0]``        accumulator values to restore
``ss_v_i``             in   ``logic [3:0]``        V flags to restore
=====================  ===  =====================  =================================================

The unit has no hold output: it never stalls the pipeline. Every output is a function of
registered state except ``acc_wr_e1_o`` (from ``req_i``, itself a register of ``od_core``),
``csr_rd_rsp_o`` (from ``csr_rd_req_i``) and ``pr_dflags_o`` (from ``pr_idx_i``); none depends
on ``e1_pred_off_i``, ``kill_e1_i`` or ``kill_e2_i``.

Request struct
--------------

``od_mac_pkg::od_mac_req_t`` (packed, in this order):

==========  ==================  ==============================================================
field       type                meaning
==========  ==================  ==============================================================
``valid``   ``logic``           slot 1 in E1 holds a MAC-class instruction (not masked with the
                                kills: ``kill_e1_i`` is separate)
``op``      ``od_mac_op_e``     operation (table below)
``frac``    ``logic``           fractional (Q15) products, instruction bit [26] of the MAC group
``acc_d``   ``acc_idx_t``       destination accumulator ``[8:7]`` (``a`` of the MAC group, ``d``
                                of the accumulator group); for a complex MAC ``{p, c}``: pair
                                ``p`` (``acc[2p]``, ``acc[2p+1]``) and the conjugate bit ``c``
``acc_s``   ``acc_idx_t``       source accumulator ``[16:15]`` (extracts, ACCRL, ACCRH, ACCMV)
``sh``      ``logic [4:0]``     extract shift ``[24:20]``
``rnd``     ``logic [1:0]``     extract rounding ``[18:17]``: 00 truncate, 01 two's complement,
                                10 convergent
``sat``     ``logic``           extract saturation ``[19]``
``rs1``     ``word_t``          ``x[rs1]`` after forwarding
``rs2``     ``word_t``          ``x[rs2]`` after forwarding
==========  ==================  ==============================================================

Operation encoding ``od_mac_op_e`` (5 bits): the MAC group is ``{0, op4}``; the extracts are
``{100, f2}``; the accumulator moves are ``{11, sub[2:0]}`` with ``sub`` = instruction [24:20].

======  ================  ==================================================
value   name              instruction
======  ================  ==================================================
0x00    ``MOP_MACD``      MACD (``op4`` 0000)
0x01    ``MOP_MSUD``      MSUD
0x02    ``MOP_MULD``      MULD
0x03    ``MOP_MACS``      MACS
0x04    ``MOP_MSUS``      MSUS
0x05    ``MOP_MULS``      MULS
0x06    ``MOP_MACXS``     MACXS
0x07    ``MOP_MACL``      MACL
0x08    ``MOP_DOTSS``     DOTSS
0x09    ``MOP_DOTUU``     DOTUU
0x0A    ``MOP_DOTSU``     DOTSU (``op4`` 1010)
0x0B    ``MOP_CMAC``      CMAC, CMACJ (``op4`` 1011; ``Cfg.cmac_en``)
0x0C    ``MOP_CMSU``      CMSU, CMSUJ (``op4`` 1100)
0x0D    ``MOP_CMUL``      CMUL, CMULJ (``op4`` 1101)
0x10    ``MOP_EXTR``      EXTR (``f2`` 00)
0x11    ``MOP_EXTRH``     EXTRH (``f2`` 01)
0x12    ``MOP_EXTRP``     EXTRP (``f2`` 10)
0x18    ``MOP_ACCRL``     ACCMOV operation 0, ACCRL
0x19    ``MOP_ACCRH``     ACCMOV operation 1, ACCRH
0x1A    ``MOP_ACCWL``     ACCMOV operation 2, ACCWL
0x1B    ``MOP_ACCWH``     ACCMOV operation 3, ACCWH
0x1C    ``MOP_ACCCLR``    ACCMOV operation 4, ACCCLR
0x1D    ``MOP_ACCMV``     ACCMOV operation 5, ACCMV
======  ================  ==================================================

``od_mac_pkg::mac_req_from_instr(valid, instr, rs1, rs2)`` builds the whole request from the
32-bit instruction bits (MAC-class instructions have no RVC form) and the forwarded operands.
Legality is decode's: the unit is never given an illegal encoding (``op4`` 1110 or 1111,
``op4`` 1011 to 1101 without ``Cfg.cmac_en``, a dual operation or EXTRP with an odd index,
``frac`` with a dot product, ``rnd = 11``, an ACCMOV operation above 5). For such a request
the unit's behaviour is not specified; assertions flag them.

Pipeline behaviour
------------------

Stage occupancy. The unit holds at most one instruction per stage (E2, W); ``E2.valid`` and
``W.valid`` are reset to 0. At each rising clock edge:

* ``E2.valid <= e1_adv_i ? (req_i.valid & ~kill_e1_i & ~kill_e2_i) : (e2_adv_i | kill_e2_i) ? 0 :
  E2.valid``; on ``e1_adv_i`` the E2 record captures the E1 computation of ``req_i`` and
  ``E2.pred_off <= e1_pred_off_i``.
* ``W.valid <= w_adv_i ? (e2_adv_i & E2.valid & ~kill_e2_i) : W.valid``; on ``e2_adv_i`` the W
  record captures the E2 results: per lane the write enable (cleared when ``E2.pred_off``), the
  index and the value, and the V flag.
* When ``w_adv_i & commit_i & W.valid``, each written accumulator takes its W value and V flag.

Controls the unit relies on (``od_core`` guarantees them; assertions check them):

* lockstep: ``e1_adv_i`` with a valid E2 implies ``e2_adv_i`` or ``kill_e2_i``; ``e2_adv_i`` with a
  valid E2 implies ``w_adv_i``; ``commit_i`` implies ``w_adv_i``;
* ``kill_e2_i`` implies ``kill_e1_i`` (a trap at W discards everything younger);
* a W instruction that leaves without committing (``w_adv_i & W.valid & ~commit_i``: it or the
  older instruction of its bundle trapped or refetches) comes with ``kill_e2_i``: the E2
  instruction used its W result and must not survive it;
* CSR writes of the unit's numbers and ``ss_restore_i`` happen only while E2 and W hold no
  MAC-class instruction (CSR instructions are serializing; the shadow-stack pop runs on an empty
  pipeline).

E1 (combinational on ``req_i``, registered at ``e1_adv_i``): the products, their sums and
negation, the move rows, and the E2 controls (accumulator operand and its mode, destination,
lane write enables, fractional saturation bits, extract parameters). Nothing in E1 reads an
accumulator. ``e1_pred_off_i`` is used only as a register input.

E2: accumulator operand read with forwarding, per lane: for read index ``i`` (port 0 reads
``src``, port 1 reads ``src | 1``), the value is

1. the W lane value when ``W.valid`` and that W lane writes ``i`` (the previous slot-1
   instruction, one stage ahead; it commits at the end of this cycle or the E2 instruction is
   killed with it),
2. else the committed ``acc[i]`` (every older instruction has committed).

There is no third source: MAC-class instructions issue only in slot 1, so the only uncommitted
older accumulator writer is in W. The selects are index compares of registers, so the operand
multiplexer settles early in the cycle. While E2 is held, the results are recomputed every cycle
from the same registers; an older W instruction that commits meanwhile moves from source 1 to
source 2 with the same value.

Then: the accumulate (lanes 0 and 1), the extract (ports 0 and 1) and the GPR result with its
flags. ``e2_result_o`` and ``e2_dflags_o`` are registered into W by ``od_core`` as the slot-1
result.

W: ``w_acc_we_o`` and ``w_acc_wdata_o`` show the in-flight writes; ``od_core`` copies them into the
slot-1 retire record when ``commit_i``. A predicated-off instruction reaches W with no write
enable.

Cycle tables. ``M1``, ``M2``, ``M3`` are MACs into ``acc0``; ``X`` is ``EXTR rd, acc0``; ``C``
reads ``rd``; ``P`` is a MAC into ``acc0`` predicated on a dynamic condition of ``acc0``.

Back-to-back MACs (E2 to E2 accumulator forwarding through the W register):

=====  ====  ====  ====  ==========================================================================
cycle  E1    E2    W     E2 operand of acc0
=====  ====  ====  ====  ==========================================================================
1      M1
2      M2    M1          committed acc0
3      M3    M2    M1    M1's W value
4            M3    M2    M2's W value (M1 committed at the end of cycle 3)
5                  M3
=====  ====  ====  ====  ==========================================================================

Back-to-back complex MACs on pair 0 (``C1``, ``C2``, ``C3``; each reads and writes ``acc0`` in
accumulate lane 0 and ``acc1`` in lane 1). Read port 0 reads ``src`` = ``acc0`` and port 1
``src | 1`` = ``acc1``; each port matches both W lanes by index, so the forwarding is the dual
MACs' and costs nothing extra:

=====  ====  ====  ====  ==========================================================================
cycle  E1    E2    W     E2 operands of acc0 (port 0) and acc1 (port 1)
=====  ====  ====  ====  ==========================================================================
1      C1
2      C2    C1          committed acc0, acc1
3      C3    C2    C1    C1's W lane 0 and lane 1 values
4            C3    C2    C2's W lane 0 and lane 1 values
5                  C3    (both accumulators of C3 commit at the end of cycle 5)
=====  ====  ====  ====  ==========================================================================

A complex MAC on pair 1 after one on pair 0 (or a MAC into ``acc2`` after a complex MAC on pair
0) finds no W match and reads the committed values; a dual MAC on ``acc0``/``acc1`` after a
complex MAC on pair 0, and the reverse, forward lane by lane the same way.

MAC, extract, consumer (the extract reads ``acc0`` in E2 from W; its GPR result is late):

=====  ====  ====  ====  ==========================================================================
cycle  E1    E2    W     note
=====  ====  ====  ====  ==========================================================================
1      M1
2      X     M1
3      \-    X     M1    ``X`` reads M1's W value; ``C`` waits in D (GPR latency 2)
4      C     \-    X     ``C`` takes ``rd`` from W (``od_core`` forwarding)
=====  ====  ====  ====  ==========================================================================

Dynamically predicated MAC after a writer of its predicate accumulator:

=====  ====  ====  ====  ==========================================================================
cycle  E1    E2    W     note
=====  ====  ====  ====  ==========================================================================
1      M1                ``P`` in D waits: E1 writes ``acc0`` (``acc_wr_e1_o[0]``)
2      \-    M1          ``P`` issues
3      P     \-    M1    ``pr_dflags_o`` for ``acc0`` shows M1's W result; ``P``'s predicate is
                         evaluated on it
4            P
=====  ====  ====  ====  ==========================================================================

E2 hold (``e2_adv_i`` = 0 in cycle 3; ``e1_adv_i`` is then 0 too, and W receives a bubble):

=====  ====  ====  ====  ==========================================================================
cycle  E1    E2    W     E2 operand of acc0
=====  ====  ====  ====  ==========================================================================
2      M2    M1
3      M3    M2    M1    M1's W value (E2 held)
4      M3    M2    \-    committed acc0 (M1 committed at the end of cycle 3)
5            M3    M2    M2's W value
=====  ====  ====  ====  ==========================================================================

Kill: an interrupt between E2 and E1 raises ``kill_e1_i`` only: the E1 instruction does not enter
E2; E2 and W continue and commit. A trap at W raises ``kill_e1_i`` and ``kill_e2_i``: E1 and E2
are discarded, the trapping (or younger) W instruction leaves without ``commit_i``; no state
changes.

Accumulator predicate read port
-------------------------------

``pr_dflags_o`` is combinational from registers: the flags of accumulator ``pr_idx_i`` as the
next instruction in program order after the W instruction sees them:

* when ``W.valid`` and a W lane writes ``pr_idx_i``: ``z = (value == 0)``, ``s = value[39]``,
  ``v`` = that lane's V;
* else the committed value's ``z`` and ``s`` and the committed ``V[pr_idx_i]``.

Valid for an instruction in E1 when the E2 stage holds no write of ``pr_idx_i``
(``acc_wr_e2_o[pr_idx_i] = 0``). ``od_core`` evaluates the predicate of a slot-1 instruction
whose predicate register is an accumulator (``pred_acc``) on this port in E1, with ``pr_idx_i``
= the predicate register from the D/E1 register. The scoreboard keeps the port valid: an
instruction whose predicate register is ``acc[k]`` does not issue from D while E1 holds an
instruction that writes ``acc[k]`` (``acc_wr_e1_o[k]``, or the decoded ``acc_wr`` of the E1
record); because the stages advance in lockstep, that writer is in W or committed when the
predicated instruction reaches E1. The port is read in E1 and not registered from D: while an
instruction waits in E1 (E1 held), the port follows the older instructions leaving W, whose
commit does not change the flags it shows.

In-flight accumulator writes
----------------------------

``acc_wr_e1_o``, ``acc_wr_e2_o`` and ``w_acc_we_o`` give the accumulators written by the
instruction in each stage (E1 before predication, E2 and W after). No accumulator data hazard
stalls: every reader reads in E2 and every writer's result is forwarded from W. The only
accumulator interlock is the predicate rule above.

CSR access
----------

Reads (E1, combinational): 0x830 + 2i reads ``acc[i][31:0]``, 0x831 + 2i reads
``sext32(acc[i][39:32])`` (committed values; CSR instructions are serializing, so nothing is in
flight). ``hit`` = 1 for 0x830 to 0x837, independent of ``re``.

``odflags`` (0x800) is owned by the branch file, which answers its reads: the unit answers 0x800
with ``hit = 0`` and provides ``acc_v_o``, which the branch file places into bits [11:8] of its
read data (``od_csr`` asserts at most one responder per number, so both halves of the CSR cannot
be answered separately). Writes are split the same way: the branch file takes bits [7:0], this
unit takes bits [11:8].

Writes (at W, with ``csr_wr_i.we``):

* 0x830 + 2i: ``acc[i][31:0] = wdata``, bits [39:32] kept, ``V[i] = 0``;
* 0x831 + 2i: ``acc[i][39:32] = wdata[7:0]``, bits [31:0] kept, ``V[i] = 0``;
* 0x800: ``V[3:0] = wdata[11:8]``; the values are unchanged.

The read-back of a committed CSR write (``od_core`` reads the number again in the next cycle for
the retire record) sees the new value.

Shadow-stack hooks
------------------

The shadow stack (``od_trap``) saves "the four accumulators and the MAC status". The push
happens when the last instruction before the interrupt point has committed; a MAC that was in
E2 when the interrupt was taken has then committed (E2 and W are not flushed by an interrupt), and
E1 was killed (``kill_e1_i`` is the slot-1 kill of ``od_core_ex``, which includes the interrupt
take), so the unit holds no uncommitted state (``busy_o`` = 0) and the whole MAC state is
``ss_acc_o`` and ``acc_v_o`` (the MAC status is the four V flags): ``od_core`` puts them into the
``acc`` and ``acc_v`` fields of ``od_ss_ctx_t``. The pop drives ``ss_restore_i`` (``od_trap``'s
``ctx_restore_o``) for one cycle, in the W cycle of the returning MRET (alone in the pipeline),
with ``ctx_o.acc`` and ``ctx_o.acc_v``; Z and S follow the restored values.

Arithmetic
----------

Lanes: ``lo`` = bits [15:0], ``hi`` = bits [31:16] of ``rs1`` (``lo1``, ``hi1``) and ``rs2``
(``lo2``, ``hi2``); bytes ``b_j`` = bits [8j+7:8j].

* Product ``P(x, y)``: ``sext(x) * sext(y)`` in integer mode; in fractional mode ``2 * x * y``,
  except ``x = y = -32768``, which gives ``2^31 - 1`` and is a *product saturation*.
* MACD, MSUD, MULD: lane 0 computes ``acc[a] (+/-) P(lo1, lo2)`` (MULD: ``P``), lane 1
  ``acc[a+1] (+/-) P(hi1, hi2)``. Each lane's V is its own accumulate saturation or its own
  product saturation.
* MACS, MSUS, MULS: ``acc[a] (+/-) (P(lo1, lo2) + P(hi1, hi2))``; MACXS: ``acc[a] +
  (P(lo1, hi2) + P(hi1, lo2))``; MACL: ``acc[a] + P(lo1, lo2)``. The product sum is exact (no
  intermediate saturation). V is the accumulate saturation or the saturation of either product
  used.
* DOTSS, DOTUU, DOTSU: ``acc[a] + sum_j b_j(rs1) * b_j(rs2)`` with both bytes signed, both
  unsigned, or ``rs1`` signed and ``rs2`` unsigned; ``frac`` is 0. V is the accumulate saturation.
* CMAC, CMSU, CMUL (``Cfg.cmac_en``; ``acc_d = {p, c}``, ``re = acc[2p]``, ``im = acc[2p+1]``):
  ``c = 0``: ``R = P(lo1, lo2) - P(hi1, hi2)``, ``I = P(lo1, hi2) + P(hi1, lo2)``; ``c = 1``:
  ``R = P(lo1, lo2) + P(hi1, hi2)``, ``I = P(hi1, lo2) - P(lo1, hi2)``. Lane 0 computes
  ``re (+/-) R`` (CMUL: ``R``), lane 1 ``im (+/-) I`` (CMUL: ``I``), each sum exact. The V of
  ``re`` is its accumulate saturation or the saturation of ``P(lo1, lo2)`` or ``P(hi1, hi2)``;
  the V of ``im`` its accumulate saturation or that of ``P(lo1, hi2)`` or ``P(hi1, lo2)``.
* The accumulate ``t = acc + p`` (or ``acc - p``) is exact; the written value is
  ``sat40(t)`` = ``t`` clamped to ``[-2^39, 2^39 - 1]``, and clamping is an *accumulate
  saturation*. MULD, MULS and CMUL write ``p`` (it always fits: ``|R|, |I| <= 2^32``).
* Moves: ACCWL ``acc[d] = sext40(rs1)``; ACCWH ``acc[d] = {rs1[7:0], acc[d][31:0]}``; ACCCLR
  ``acc[d] = 0``; ACCMV ``acc[d] = acc[s]``. V = 0.
* Extract of ``t = acc[s]`` (EXTRP: ``acc[s]`` and ``acc[s+1]``) with ``sh``, ``rnd``, ``sat``:
  ``q = t >>> sh``; ``r = q`` (truncate, and every rounding with ``sh = 0``); two's complement
  ``r = q + t[sh-1]``; convergent ``r = q + (t[sh-1] & (q[0] | (t[sh-2:0] != 0)))``. These are the
  formulas of the instruction-set page (``(t + 2^(sh-1)) >>> sh`` and round half to even). ``r``
  is exact (41 bits). EXTR: ``sat ? sat32(r) : r[31:0]``; EXTRH: ``sext32(sat ? sat16(r) :
  r[15:0])``; EXTRP: ``{ext16(acc[s+1]), ext16(acc[s])}``. V: the 32-bit saturation (EXTR), the
  16-bit one (EXTRH), either half (EXTRP); ACCRL and ACCRH give V = 0.
* GPR flags: ``z = (result == 0)``, ``s = result[31]``, ``v`` as above.

Microarchitecture
-----------------

All E1 and E2 arithmetic is done modulo 2^41 (``MAC_SUM_W`` = ``ACC_W`` + 1): every value the
unit adds fits in 41-bit two's complement (``|acc| <= 2^39``, ``|p| <= 2^32``), so a 41-bit sum
is exact and its two top bits decide the 40-bit saturation. Carry-save pairs cannot be sign
extended, so every partial product row is built at 41 bits from the start (constant upper bits,
removed by synthesis).

**E1, organised in four 16-bit multiplier lanes** (``od_mac_e1``, four ``od_mac_lane``):

======  ===================  ==================  =========================================
lane    operands             byte products       used by
======  ===================  ==================  =========================================
0       ``lo1 x lo2``        ``b0``, ``b1``      every MAC; ``lo1 x hi2`` for MACXS
1       ``hi1 x hi2``        ``b2``, ``b3``      dual, summed and complex MACs; ``hi1 x lo2``
                                                 for MACXS
2       ``lo1 x hi2``        none                complex MAC (imaginary part)
3       ``hi1 x lo2``        none                complex MAC (imaginary part)
======  ===================  ==================  =========================================

Lanes 2 and 3 exist only when ``Cfg.cmac_en`` is 1 (a generate block; otherwise their products
are constant zero and synthesis removes them). Their operands are wired (no crossbar); MACXS
keeps its crossbar in lanes 0 and 1, so the first-release operations use exactly the first
release's lanes and paths.

* Operand crossbar: lane 0 multiplies ``lo1`` by ``lo2`` (``hi2`` for MACXS), lane 1 ``hi1`` by
  ``hi2`` (``lo2`` for MACXS). The select is decoded from the E1 register (early).
* Negation per lane: each lane has its own negate input (Booth digit signs below). MSUD and MSUS
  negate lanes 0 and 1. For the complex MAC, with ``sub`` = 1 for CMSU and ``c`` =
  ``acc_d[0]``, the lanes carry the signs of ``R`` and ``I`` and CMSU negates all four:

  ======  ========================  ========================  ==========================
  lane    product                   ``c = 0`` (``x * y``)     ``c = 1`` (``x * conj y``)
  ======  ========================  ========================  ==========================
  0       ``P(lo1, lo2)`` into R    ``sub``                   ``sub``
  1       ``P(hi1, hi2)`` into R    ``not sub``               ``sub``
  2       ``P(lo1, hi2)`` into I    ``sub``                   ``not sub``
  3       ``P(hi1, lo2)`` into I    ``sub``                   ``sub``
  ======  ========================  ========================  ==========================

  (negate lane 1 = ``not (sub xor c)``, lane 2 = ``sub xor c``, lanes 0 and 3 = ``sub``). A
  negated product costs nothing: the Booth digits change sign. A saturated fractional product
  is negated with it (``-(2^31 - 1)``), so each product is saturated before it is summed, as
  the instruction-set page requires.
* 16 x 16 product (``od_mac_mul``, OpW = 16): radix-4 Booth recoding of the multiplier (8
  digits), partial products with the sign bit flipped and one constant row for the sign
  extension; the +1 of a negative digit is placed in the free low bits of the next row (the last
  one in the constant row), so the tree (``od_csa_tree`` of the common cells) reduces 9 rows to a
  sum and a carry row in four levels of 3:2 compressors. Negation for MSUD and MSUS inverts the
  sign of every Booth digit, so ``-(x * y)`` costs no extra row and no +1.
* Fractional mode: the pair is shifted left by one (wiring through a 2:1 multiplexer); when both
  lane operands are 0x8000 (compares on the operands, in parallel with the multiplier) the pair
  is replaced by ``(+/-(2^31 - 1), 0)`` and the lane's product saturation bit is set.
* Byte products (``od_mac_mul``, OpW = 9): each lane has two 9 x 9 signed multipliers for its
  two bytes, the bytes sign- or zero-extended per operand (DOTSS, DOTUU, DOTSU); the two pairs
  are added with a 4:2 compressor. They run beside the 16 x 16 multiplier, so the dot product
  costs no extra stage. Lanes 2 and 3 have none (``Bytes = 0``). (The BF16 dot products of the
  architecture's next release are FPU instructions, doc/fpu.rst; they do not use this unit.)
* Accumulate lane 0 result pair: a 4:2 compressor of term A and term B. A is the
  multiplier-lane-0 pair, or the lane-0 byte sum for the dot products; B is the lane-1 pair for
  MACS, MSUS, MULS, MACXS and the complex MAC (the real part), the lane-1 byte sum for the dot
  products, and zero for the dual operations and MACL. Moves replace the pair by a move row:
  ``(sext41(rs1), 0)`` for ACCWL, ``(sext41({rs1[7:0], 32'b0}), 0)`` for ACCWH, ``(0, 0)`` for
  ACCCLR and ACCMV. Accumulate lane 1 result pair: the multiplier-lane-1 pair for the dual
  operations, or the 4:2 compressor of the lane-2 and lane-3 pairs for the complex MAC (the
  imaginary part), selected by a 2:1 multiplexer after the compressor.
* Decoded E2 controls: accumulator operand mode (``zero`` for MULD, MULS, CMUL, ACCWL, ACCCLR;
  ``low`` = ``{8'b0, acc[31:0]}`` for ACCWH; ``full`` otherwise), read index ``src`` (``acc_s``
  for extracts, reads and ACCMV, ``{p, 0}`` for the complex MAC, else ``acc_d``), write index
  ``dst`` (``{p, 0}`` for the complex MAC, else ``acc_d``), lane write enables (lane 0 for
  every MAC and accumulator write, lane 1 for the dual operations and the complex MAC), the V
  pre-bits (product saturations per the rules above; for the complex MAC lanes 0 and 1 into
  ``re``, lanes 2 and 3 into ``im``), the GPR result kind and the extract parameters. The E1/E2
  record has the first release's layout and width: the complex MAC's second part travels in the
  lane-1 row pair that the dual operations use.

**Where the complex MAC's adder trees sit.** Each part (``R``, ``I``) is the sum of two products
and an accumulator. The tree of each part is split over the two stages: in E1 the two product
pairs are compressed into one carry-save pair (the 4:2 compressor above, exactly as MACS sums its
two products); in E2 the accumulate lane of that part adds the pair to its accumulator operand
(3:2 compressor, one 41-bit carry-propagate adder, saturation). So the pair ``re``/``im`` has two
trees, one per accumulate lane, and both end in E2 on the lanes the dual MACs already use. The
4:2 compressor stays in E1 on purpose: the E2 add is the accumulator feedback loop, which back-
to-back MACs close every cycle and which no extra stage can break; moving the product sum there
would add two 3:2 levels (about 0.25 ns) to it, while E1 has the room (below).

The E1 path: ``od_core``'s forwarding multiplexer (about 0.2 ns), the crossbar (0.05 ns), Booth
recoding and row select (0.25 ns), four 3:2 levels (0.5 ns), the fractional multiplexers
(0.1 ns), the 4:2 compressor (0.25 ns) and the move multiplexer (0.05 ns): about 1.4 ns. The dot
product path (three 3:2 levels and two 4:2 compressors after the 9 x 9 Booth) is about the same.
The complex MAC's imaginary part takes the same path without the crossbar and ends in the 2:1
lane-1 multiplexer instead of the move multiplexer (about 1.4 ns); the negate selects of the
lanes come from the request's operation bits, which are registered and settle before the
forwarded operands. Each operand half now drives three multiplier inputs instead of two (for
example ``lo1`` feeds lanes 0 and 2 and a byte multiplier), about 0.05 ns of extra buffering:
E1 stays near 1.45 ns of the 2.5 ns period. The multipliers are alone in E1; no carry-propagate
adder is in E1.

**E2 accumulate** (``od_mac_acc``, one per accumulate lane; the complex MAC adds no logic to
E2): the operand (forwarded read, masked by the
mode), the sum row and the carry row enter one 3:2 compressor; one 41-bit carry-propagate adder
gives ``t``; ``t[40] != t[39]`` selects ``t[40] ? -2^39 : 2^39 - 1``; V = that select or the V
pre-bit. The accumulator feedback path is: W register, 5:1 AND-OR operand multiplexer on
registered selects (0.2 ns), mode mask (0.05 ns), 3:2 compressor (0.12 ns), 41-bit adder (about
1.25 ns), saturation select (0.15 ns), W register setup: about 1.9 ns with clock-to-output and
setup, inside 2.5 ns. The flags of the result are not computed in E2: ``z`` of a W value is a
40-bit zero detect done from the W register where it is needed (predicate port), so it is not on
the feedback path.

**E2 extract** (``od_mac_extract``, two: ports 0 and 1): a 40-bit arithmetic barrel shifter of
``{t, 0}`` by ``sh`` gives ``q`` and the round bit ``t[sh-1]`` together; the sticky bit
``t[sh-2:0] != 0`` is a thermometer mask AND-OR in parallel; the increment is one 41-bit
incrementer; saturation to 32 or 16 bits checks that ``r[40:31]`` (``r[40:15]``) are all equal
and selects the bound. Path: operand multiplexer 0.2 ns, shifter 0.35 ns, incrementer 0.6 ns,
range check and select 0.3 ns, result multiplexer and ``od_core``'s E2/W multiplexer 0.15 ns:
about 1.6 ns.

**W and commit**: per lane the W register holds write enable, index, value and V. At commit
the accumulator file writes each enabled lane; CSR writes and the shadow-stack restore use the
same register enables. The predicate port selects the W lane value or the committed value
(index compares on registers) and then derives ``z`` with one 40-bit zero detect and ``s`` from
bit 39: about 0.5 ns from the registers, ahead of the predicate evaluation in E1.

**Clock gating** (the same with the complex MAC: its E1 result is in the same E1/E2 record, its
W values in the same W lanes): three ``od_clk_gate`` cells gate the datapath registers: the E1/E2
record (enable
``e1_adv_i & req_i.valid``), the W lane values, indices and V bits (enable ``e2_adv_i & E2.valid``)
and the accumulator file (enable: a commit with a write, a CSR write of ``acc{i}l`` or ``acc{i}h``,
or ``ss_restore_i``). The enables are the same conditions as the registers' own load enables, which
stay in the code, so gating never changes the function or the timing: a register loads exactly when
it would without the gate, and with ``test_en_i`` forcing the clocks on the load enables keep the
state. The valid bits, ``E2.pred_off``, the W write enables and the committed V flags are on the
free-running clock with reset. An idle unit (no MAC-class instruction in E1, E2 or W, no CSR write)
clocks none of its datapath registers.

Integration in od_core
----------------------

``od_mac`` is instantiated as ``u_mac`` in slot 1 (``od_core_ex`` or ``od_core``). Connections:

===================  ===============================================================================
port                 source
===================  ===============================================================================
``e1_adv_i``         ``!stall_e1``
``e2_adv_i``         ``!stall_e2``
``w_adv_i``          ``!stall_w``
``kill_e1_i``        the slot-1 kill of E1: ``flush`` or a mispredict of the older slot-0 branch
                     (``kill[1]`` of ``od_core_ex``)
``kill_e2_i``        ``flush``
``commit_i``         ``commit[1]`` of ``od_core_wb`` (slot 1 commits)
``e1_pred_off_i``    ``pred_off[1]`` of ``od_core_ex``
``req_i``            ``mac_req_from_instr(e1_valid_q[1] && (e1_r[1].dec.unit == UNIT_MAC),
                     e1_r[1].raw, fwd_a[1], fwd_b[1])``
``pr_idx_i``         ``e1_r[1].dec.pred_reg[1:0]``
``csr_*``            the CSR bus; ``csr_rd_rsp_o`` is one more element of ``od_csr``'s
                     ``unit_rsp_i``
``acc_v_o``          the branch file's ``odflags`` [11:8] read data
``test_en_i``        the top-level scan enable (``test_mode_i``), 0 until it is routed
``ss_restore_i``     ``od_trap.ctx_restore_o``; ``ss_acc_i``, ``ss_v_i``: ``ctx_o.acc``, ``ctx_o.acc_v``
``ss_acc_o``         ``od_ss_ctx_t.acc`` of ``od_trap``'s ``ctx_i``
===================  ===============================================================================

Decode fields to request fields (what ``mac_req_from_instr`` does; ``ins`` = the instruction):
``op`` = ``{0, ins[25], ins[11:9]}`` when ``ins[14:12] = 110``; else ``{100, ins[26:25]}`` when
``ins[26:25] != 11``; else ``{11, ins[22:20]}``. ``frac`` = ``ins[26]`` (MAC group only, else 0);
``acc_d`` = ``ins[8:7]`` (for a complex MAC ``{p, c}``, which ``od_mac_e1`` splits); ``acc_s`` =
``ins[16:15]``; ``sh`` = ``ins[24:20]``; ``rnd`` =
``ins[18:17]``; ``sat`` = ``ins[19]``; ``rs1`` = operand A (``x[rs1]``), ``rs2`` = operand B
(``x[rs2]``). Decode already sets ``ra_en``/``rb_en`` for the MAC group, ``ra_en`` for ACCWL and
ACCWH, ``rd`` and ``late`` for the GPR results, ``acc_rd``/``acc_wr`` and ``pred_acc``.

Other changes in ``od_core``: the slot-1 E2 result takes ``e2_result_o`` and ``res_v =
e2_dflags_o.v`` when the E2 unit is ``UNIT_MAC`` (like the multiplier); the slot-1 retire record
takes ``acc_we = commit ? w_acc_we_o : 0`` and ``acc_wdata = w_acc_wdata_o``; the E1 predicate
flags of slot 1 come from ``pr_dflags_o`` when ``e1_r[1].dec.pred_acc``; the D interlock of the
predicate rule above; ``UNIT_MAC`` joins the late units of the E2 forwarding assertion. The
accumulator data dependences need no interlock and no intra-bundle rule beyond the one slot-1
instruction per bundle.

Complex MAC: decode, issue and the inner loop
---------------------------------------------

Decode (``od_decode_ext``, MAC group, ``op4 = {[25], [11:9]}``):

* ``op4`` 1011 (CMAC, CMACJ), 1100 (CMSU, CMSUJ), 1101 (CMUL, CMULJ) are legal when
  ``Cfg.cmac_en`` is 1 and raise illegal instruction when it is 0; 1110 and 1111 are always
  illegal. ``frac`` (``[26]``) is legal with all three. The pair is the single bit ``p = [8]``
  and ``[7]`` is the conjugate bit ``c``, so no index of the pair is odd and there is no
  odd-index rule (unlike MACD, MSUD and MULD, whose ``a = [8:7]`` must be even).
* ``acc_wr`` = ``acc[2p]`` and ``acc[2p+1]``; ``acc_rd`` = the same two for CMAC and CMSU, none
  for CMUL (it overwrites both).
* The predicate register is ``re = acc[2p]``: ``od_decode_ext`` returns it in ``pred_reg``
  (``{p, 0}``), and ``od_decode`` takes ``pred_reg`` from ``od_decode_ext`` for every
  accumulator predicate register (for the other MAC-class instructions it is ``[11:7]`` as
  before, whose bits [1:0] are the accumulator ``[8:7]``). A dynamically predicated complex MAC
  thus tests the flags of ``re``; the predicate port reads ``pr_idx_i = {p, 0}``.

Issue and scoreboard: class MAC, slot 1 (``slot1_ok``), like the dual MAC; steering by type, so
"complex MAC; dual load" and "dual load; complex MAC" both pair, subject to the rules of every
bundle (the younger does not read a GPR the older writes). The accumulator predicate interlock
(`Accumulator predicate read port`_) uses the decoded ``acc_wr`` of the E1 record, which holds
both accumulators of the pair: an instruction predicated on ``acc[2p]`` or ``acc[2p+1]`` waits one
cycle after a complex MAC on pair ``p``, as after a dual MAC. Accumulator data dependences need
no interlock (forwarding above). The retire record of a complex MAC has both ``acc_we`` bits of
its pair, ``acc_wdata[0]`` = ``re`` (lane 0, the lower index) and ``acc_wdata[1]`` = ``im``.

A complex FIR inner loop runs one complex MAC per cycle at two instructions per cycle in the
form of the real FIR kernel (``dv/tests/cases/fir_kernel.inc``): each bundle is a dual X/Y load
and a complex MAC on one pair; three register pairs rotate, each loaded two bundles before the
complex MAC that reads it (load results are available from the end of E2), and the complex MACs
accumulate into the pair back to back through the forwarding::

    dld  a0, a1, 0, 1      ;  cmac p0, a2, a3
    dld  a2, a3, 0, 1      ;  cmac p0, a4, a5
    dld  a4, a5, 0, 1      ;  cmac p0, a0, a1

``EXTRP rd, 2p`` then gives the packed Q15 output (two cycles after the last complex MAC,
GPR latency 2). This rate follows from the rules above; no test of this change measures it
(the complex-MAC kernels and their figures belong to the verification of the unit).

Assertions
----------

In ``od_mac``: the lockstep rules, ``kill_e2_i`` implies ``kill_e1_i``, a non-committing W
instruction comes with ``kill_e2_i``, CSR writes and restores only on an empty unit, distinct lane
write indices, the forwarding selects of each read port at most one-hot, legal requests (even index
for dual operations and EXTRP, no ``frac`` with dot products, ``rnd != 11``, a known operation;
the complex MAC only with ``Cfg.cmac_en``).
The combinational sub-modules carry deferred immediate assertions (``assert final``) on their
settled values: ``od_mac_mul``, the carry-save pair sums to the behavioural (negated) product;
``od_mac_lane``, the lane product equals ``P(x, y)`` (fractional shift, ``-1 x -1``, negation) and
the byte pair equals its dot product; ``od_mac_e1``, one operation class at most, lane 1 never
writes without lane 0, the lane-0 pair equals the operation's product sum, dot product, ACCWL
value or complex real part, and for a complex MAC the lane-1 pair equals the imaginary part
(both from a behavioural ``P`` and the sign rules of the instruction-set page); ``od_mac_acc``,
the compressed sum equals the three-operand sum; ``od_mac_extract``, the two's-complement
rounding equals ``(t + 2^(sh-1)) >>> sh``. All are guarded by ``SYNTHESIS``.

Verification
------------

The unit testbench is ``dv/unit/mac`` (``run.sh``), written from this page by an engineer
other than the designer, with expected values from its own model of the arithmetic; its 14
tests (known answers of the model, random streams with holds, kills, traps, CSR traffic, reset
under traffic, the operation grid and the extract sweep) passed on this RTL when last run.

Run besides on the RTL of this folder, with ``od_mac`` as the top in both shipped
configurations: Verilator ``--lint-only -Wall`` (with and without ``SYNTHESIS``), slang
``-Wextra`` (no warning; ``-Weverything`` adds only enumeration values left to a ``default``
and the request builder, which ``od_core`` will call), Verible's format check, and Yosys
``read_slang``, ``proc`` and ``check -assert`` with no latch but the three clock-gate latches.
Before the complex MAC, a smoke check outside the repository drove random instruction streams with
holds, kills, flushes, CSR accesses and restores through the unit under Verilator with
assertions on and compared every commit, and the committed state every cycle, against the
reference model (``dv/ref``); it is not a substitute for the unit testbench.

Complex MAC. The MAC unit testbench and the reference model (``dv/ref``) of this tree do not
know the complex MAC yet (their MAC tables end at DOTSU); the 14 tests above pass on this RTL
but exercise the first-release operations only, which keep their lanes, paths and cycle counts.
Run besides, outside the repository: a Verilator bench of ``od_mac`` alone (npu-control,
assertions on, random initial state) that issued random streams of CMAC, CMSU and CMUL in both
conjugate forms on both pairs, integer and fractional with the ``-1 x -1`` operands, mixed with
MACD, MSUS, MACXS, DOTSS, MULD and EXTRP, back to back and with random holds, and compared every
W write, the V flags after every commit and every EXTRP result with a behavioural model written
from the instruction-set page: 173,272 checks (94,229 complex MACs), no error; and a top-level
program (``od_dsp_top``, npu-control) with hand-computed expected values for every complex form,
both pairs, a dynamic predicate on ``re``, the fractional V flags, EXTRP and ACCRL/ACCRH reads:
its own checks passed, while the scoreboard reported a mismatch at each complex MAC, where the
model raises illegal instruction. In the same program 24 bundles of a dual load and a complex
MAC (three register pairs in rotation) took 12 cycles more than 12 bundles: one complex MAC and
two instructions per cycle.

Synthesis of ``od_mac`` alone with the complex MAC (``make synth-unit UNIT=od_mac CFG=npu
SYN_NUM_CORES=2``, 2026-12-19; ORFS synthesis with the unit constraints: ports timed as
registered, ideal clocks, slow corner, 2.5 ns with 50 ps uncertainty, ``od_clk_gate`` as the
ASAP7 clock-gate cell): 12,972 cells (10,400 before the two multiplier lanes), 1,537.7 um2, no
negative slack, worst +997.2 ps. The worst path runs from the E2 read index (``e2_q``, ``src``)
through the W forwarding match, the extract and the result flags to the ``e2_dflags_o`` port
(``od_core`` registers it into W). Register to register +1,076.9 ps: the accumulator feedback
(read index, W match, operand multiplexer, 3:2 compressor, 41-bit adder and saturation into the
W value register) arrives at 1,364 ps, as before the complex MAC (about 1.39 ns then): E2 is
unchanged. The request port into the E1/E2 record has +1,227.5 ps (about 1.21 ns; 1.22 ns
before), the worst E1 path starting at the operation bits (lane negate selects, Booth digits,
tree, 4:2 compressor); ``od_core``'s forwarding multiplexer on the operands comes on top, about
0.2 ns, so E1 stays near 1.45 ns as estimated above. The clock-gate enables have +2,015 ps or
more. ``make synth-unit UNIT=od_mac CFG=sensor`` gives the same figures (+997.2 ps, 12,972
cells): both configurations build the same unit. ``od_mac_e1`` alone (``make synth-unit
UNIT=od_mac_e1 CFG=npu``): +1,380.2 ps, 7,425 cells (comb, input to output).
Layout was not run.
