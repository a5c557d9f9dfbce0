// od_alu: integer and packed-SIMD arithmetic logic unit of one issue slot.
// Function: every od_alu_op_e operation (RV32I ALU, LUI and moves, the custom-0 SIMD ALU
// operations, the custom-3 compares) on two forwarded operands. result_o is the value for rd,
// cmp_o the compare result for the static flag write, sat_o the V flag (a lane saturated or the
// value was clamped; 0 for every operation that cannot saturate).
// Latency: combinational inside E1; od_core registers the outputs into E2. No handshake.
// Timing: about one 32-bit add deep behind the forwarding muxes. One 35-bit lane adder with
// separator bits between the byte lanes serves 32-bit, 16-bit and 8-bit adds, subtracts,
// compares and min/max; absolute values use their own lane-split incrementer; shifts are
// log-depth barrel shifters, a rounding shift adds the round bit with an incrementer; leading
// sign counts use od_lzc trees; clip and bit fields use generated masks.
// Operand use per operation: doc/exec.rst (od_alu).
module od_alu
  import od_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // Operation and operands (E1, after forwarding)
    input  od_alu_op_e op_i,      // operation
    input  word_t      a_i,       // rs1 value (PC for AUIPC)
    input  word_t      b_i,       // rs2 value or immediate
    // Results
    output word_t      result_o,  // value for rd; compares give zext(cmp_o)
    output logic       cmp_o,     // compare result (ALU_CMP* only)
    output logic       sat_o      // V flag of the result
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_alu: illegal configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // Lane geometry
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned ByteW = 8;
  localparam int unsigned HalfW = 16;
  localparam int unsigned Bytes = XLEN / ByteW;  // byte lanes
  localparam int unsigned Halves = XLEN / HalfW;  // halfword lanes
  localparam int unsigned Seps = Bytes - 1;  // separator bits of the lane adder
  localparam int unsigned AddW = XLEN + Seps;  // lane adder operand width
  localparam int unsigned ShW = $clog2(XLEN);  // 32-bit shift amount width
  localparam int unsigned Sh16W = $clog2(HalfW);  // 16-bit shift amount width

  // Width of the lanes joined by the lane adder
  typedef enum logic [1:0] {
    LANES_32 = 2'd0,  // one 32-bit lane
    LANES_16 = 2'd1,  // two halfword lanes
    LANES_8  = 2'd2   // four byte lanes
  } lane_mode_e;

  // Bit-field operand fields of rs2
  localparam int unsigned BfPosLsb = 8;  // pos = b[12:8]
  localparam int unsigned BfValLsb = 16;  // BFINS value = b[31:16]
  localparam int unsigned BfInsMax = 16;  // BFINS field length limit

  // -----------------------------------------------------------------------------------------------
  // Lane adder control
  // -----------------------------------------------------------------------------------------------
  logic       add_sub;  // subtract: b is inverted and every lane gets a carry in of 1
  lane_mode_e add_mode;  // lanes joined

  always_comb begin
    unique case (op_i)
      ALU_SUB, ALU_SLT, ALU_SLTU,
      ALU_CMPLT, ALU_CMPGE, ALU_CMPLTU, ALU_CMPGEU,
      ALU_SUB16, ALU_SUBS16, ALU_MIN16, ALU_MAX16,
      ALU_SUB8, ALU_SUBS8, ALU_MIN8, ALU_MAX8:
      add_sub = 1'b1;
      default: add_sub = 1'b0;
    endcase
  end

  always_comb begin
    unique case (op_i)
      ALU_ADD16, ALU_SUB16, ALU_ADDS16, ALU_SUBS16, ALU_MIN16, ALU_MAX16: add_mode = LANES_16;
      ALU_ADD8, ALU_SUB8, ALU_ADDS8, ALU_SUBS8, ALU_MIN8, ALU_MAX8:       add_mode = LANES_8;
      default:                                                            add_mode = LANES_32;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Lane adder: byte lanes with one separator bit between neighbours. Separator operand pairs:
  // (1, 0) propagates the carry (lanes joined), (0, 0) kills it (split add), (1, 1) injects the
  // +1 of the next lane's two's-complement subtraction (split subtract).
  // -----------------------------------------------------------------------------------------------
  word_t            add_b;  // b, inverted for subtraction
  logic  [Seps-1:0] sep_join;  // separator k joins byte lanes k and k+1
  logic  [AddW-1:0] add_x;
  logic  [AddW-1:0] add_y;
  logic  [  AddW:0] add_sum;  // bit AddW is the carry out of the top lane
  word_t            sum;  // lane sums without separators
  logic             add_cout;  // carry out of bit 31 (32-bit mode: no borrow)

  assign add_b = add_sub ? ~b_i : b_i;

  always_comb begin
    for (int unsigned k = 0; k < Seps; k++) begin
      unique case (add_mode)
        LANES_32: sep_join[k] = 1'b1;
        LANES_16: sep_join[k] = (k & 1) == 0;
        default:  sep_join[k] = 1'b0;
      endcase
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < Bytes; k++) begin
      add_x[k*(ByteW+1)+:ByteW] = a_i[k*ByteW+:ByteW];
      add_y[k*(ByteW+1)+:ByteW] = add_b[k*ByteW+:ByteW];
    end
    for (int unsigned k = 0; k < Seps; k++) begin
      add_x[k*(ByteW+1)+ByteW] = sep_join[k] | add_sub;
      add_y[k*(ByteW+1)+ByteW] = ~sep_join[k] & add_sub;
    end
  end

  assign add_sum = {1'b0, add_x} + {1'b0, add_y} + {{AddW{1'b0}}, add_sub};

  always_comb begin
    for (int unsigned k = 0; k < Bytes; k++) begin
      sum[k*ByteW+:ByteW] = add_sum[k*(ByteW+1)+:ByteW];
    end
  end

  assign add_cout = add_sum[AddW];

  // Signed overflow per lane: operands of equal sign, sum of the other sign
  logic [ Bytes-1:0] ovf8;
  logic [Halves-1:0] ovf16;
  logic              ovf32;

  always_comb begin
    for (int unsigned k = 0; k < Bytes; k++) begin
      ovf8[k] = (a_i[k*ByteW+ByteW-1] == add_b[k*ByteW+ByteW-1])
              & (sum[k*ByteW+ByteW-1] != a_i[k*ByteW+ByteW-1]);
    end
    for (int unsigned h = 0; h < Halves; h++) begin
      ovf16[h] = (a_i[h*HalfW+HalfW-1] == add_b[h*HalfW+HalfW-1])
               & (sum[h*HalfW+HalfW-1] != a_i[h*HalfW+HalfW-1]);
    end
  end

  assign ovf32 = (a_i[XLEN-1] == add_b[XLEN-1]) & (sum[XLEN-1] != a_i[XLEN-1]);

  // Signed less-than per lane from the difference (valid when add_sub)
  logic [ Bytes-1:0] lt8;
  logic [Halves-1:0] lt16;
  logic              lt32;
  logic              ltu32;

  always_comb begin
    for (int unsigned k = 0; k < Bytes; k++) begin
      lt8[k] = sum[k*ByteW+ByteW-1] ^ ovf8[k];
    end
    for (int unsigned h = 0; h < Halves; h++) begin
      lt16[h] = sum[h*HalfW+HalfW-1] ^ ovf16[h];
    end
  end

  assign lt32  = sum[XLEN-1] ^ ovf32;
  assign ltu32 = ~add_cout;

  // Saturating sums and min/max per lane
  word_t sat16_sum;
  word_t sat8_sum;
  word_t min16;
  word_t max16;
  word_t min8;
  word_t max8;

  always_comb begin
    for (int unsigned h = 0; h < Halves; h++) begin
      if (ovf16[h]) begin
        sat16_sum[h*HalfW+:HalfW] = a_i[h*HalfW+HalfW-1] ? 16'h8000 : 16'h7FFF;
      end else begin
        sat16_sum[h*HalfW+:HalfW] = sum[h*HalfW+:HalfW];
      end
      min16[h*HalfW+:HalfW] = lt16[h] ? a_i[h*HalfW+:HalfW] : b_i[h*HalfW+:HalfW];
      max16[h*HalfW+:HalfW] = lt16[h] ? b_i[h*HalfW+:HalfW] : a_i[h*HalfW+:HalfW];
    end
    for (int unsigned k = 0; k < Bytes; k++) begin
      if (ovf8[k]) begin
        sat8_sum[k*ByteW+:ByteW] = a_i[k*ByteW+ByteW-1] ? 8'h80 : 8'h7F;
      end else begin
        sat8_sum[k*ByteW+:ByteW] = sum[k*ByteW+:ByteW];
      end
      min8[k*ByteW+:ByteW] = lt8[k] ? a_i[k*ByteW+:ByteW] : b_i[k*ByteW+:ByteW];
      max8[k*ByteW+:ByteW] = lt8[k] ? b_i[k*ByteW+:ByteW] : a_i[k*ByteW+:ByteW];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Absolute values: lane-split negation ~a + 1 (separator (1, 0) propagates, (1, 1) gives the
  // next lane its +1); a lane whose negation keeps the sign bit set was the lane minimum.
  // -----------------------------------------------------------------------------------------------
  lane_mode_e            neg_mode;
  logic       [Seps-1:0] neg_join;
  logic       [AddW-1:0] neg_x;
  logic       [AddW-1:0] neg_y;
  logic       [  AddW:0] neg_sum;
  word_t                 neg;

  always_comb begin
    unique case (op_i)
      ALU_ABS16: neg_mode = LANES_16;
      ALU_ABS8:  neg_mode = LANES_8;
      default:   neg_mode = LANES_32;
    endcase
  end

  always_comb begin
    for (int unsigned k = 0; k < Seps; k++) begin
      unique case (neg_mode)
        LANES_32: neg_join[k] = 1'b1;
        LANES_16: neg_join[k] = (k & 1) == 0;
        default:  neg_join[k] = 1'b0;
      endcase
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < Bytes; k++) begin
      neg_x[k*(ByteW+1)+:ByteW] = ~a_i[k*ByteW+:ByteW];
      neg_y[k*(ByteW+1)+:ByteW] = '0;
    end
    for (int unsigned k = 0; k < Seps; k++) begin
      neg_x[k*(ByteW+1)+ByteW] = 1'b1;
      neg_y[k*(ByteW+1)+ByteW] = ~neg_join[k];
    end
  end

  assign neg_sum = {1'b0, neg_x} + {1'b0, neg_y} + {{AddW{1'b0}}, 1'b1};

  always_comb begin
    for (int unsigned k = 0; k < Bytes; k++) begin
      neg[k*ByteW+:ByteW] = neg_sum[k*(ByteW+1)+:ByteW];
    end
  end

  word_t              abs32;
  word_t              abs16;
  word_t              abs8;
  logic               abs32_sat;
  logic  [Halves-1:0] abs16_sat;
  logic  [ Bytes-1:0] abs8_sat;

  always_comb begin
    abs32_sat = a_i[XLEN-1] & neg[XLEN-1];
    if (abs32_sat) begin
      abs32 = 32'h7FFF_FFFF;
    end else begin
      abs32 = a_i[XLEN-1] ? neg : a_i;
    end
    for (int unsigned h = 0; h < Halves; h++) begin
      abs16_sat[h] = a_i[h*HalfW+HalfW-1] & neg[h*HalfW+HalfW-1];
      if (abs16_sat[h]) begin
        abs16[h*HalfW+:HalfW] = 16'h7FFF;
      end else if (a_i[h*HalfW+HalfW-1]) begin
        abs16[h*HalfW+:HalfW] = neg[h*HalfW+:HalfW];
      end else begin
        abs16[h*HalfW+:HalfW] = a_i[h*HalfW+:HalfW];
      end
    end
    for (int unsigned k = 0; k < Bytes; k++) begin
      abs8_sat[k] = a_i[k*ByteW+ByteW-1] & neg[k*ByteW+ByteW-1];
      if (abs8_sat[k]) begin
        abs8[k*ByteW+:ByteW] = 8'h7F;
      end else if (a_i[k*ByteW+ByteW-1]) begin
        abs8[k*ByteW+:ByteW] = neg[k*ByteW+:ByteW];
      end else begin
        abs8[k*ByteW+:ByteW] = a_i[k*ByteW+:ByteW];
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // 32-bit shifters. The right shifter serves SRL, SRA, SRAR, QNT (amount b[4:0]) and the bit-
  // field extract (amount pos = b[12:8], logical). The left shifter serves SLL (a by b[4:0]) and
  // the BFINS value (b[31:16] by pos).
  // -----------------------------------------------------------------------------------------------
  logic            is_bitfield;
  logic            shr_arith;
  logic  [ShW-1:0] shr_amt;
  word_t           shr;  // right shift result
  logic  [ XLEN:0] shr_in;  // sign/zero fill bit and operand
  logic  [ XLEN:0] rnd_vec;  // {a, 0}: element sh is a[sh-1], element 0 is 0
  logic            rnd32;  // round bit of the 32-bit rounding shift
  word_t           srar32;  // rounding arithmetic shift right
  word_t           shl_in;
  logic  [ShW-1:0] shl_amt;
  word_t           shl;

  always_comb begin
    unique case (op_i)
      ALU_BFEXT, ALU_BFEXTU, ALU_BFINS: is_bitfield = 1'b1;
      default:                          is_bitfield = 1'b0;
    endcase
  end

  always_comb begin
    unique case (op_i)
      ALU_SRA, ALU_SRAR, ALU_QNT8, ALU_QNT16: shr_arith = 1'b1;
      default:                                shr_arith = 1'b0;
    endcase
  end

  assign shr_amt = is_bitfield ? b_i[BfPosLsb+:ShW] : b_i[ShW-1:0];
  assign shr_in  = {shr_arith & a_i[XLEN-1], a_i};

  /* verilator lint_off UNUSEDSIGNAL */
  // Bit XLEN of the shifted vector is the fill bit; only the low word is the result.
  logic [XLEN:0] shr_full;
  /* verilator lint_on UNUSEDSIGNAL */
  assign shr_full = $unsigned($signed(shr_in) >>> shr_amt);
  assign shr      = shr_full[XLEN-1:0];

  assign rnd_vec  = {a_i, 1'b0};
  assign rnd32    = rnd_vec[{1'b0, b_i[ShW-1:0]}];
  assign srar32   = shr + {{(XLEN - 1) {1'b0}}, rnd32};

  assign shl_in   = (op_i == ALU_BFINS) ? {{(XLEN - HalfW) {1'b0}}, b_i[BfValLsb+:HalfW]} : a_i;
  assign shl_amt  = is_bitfield ? b_i[BfPosLsb+:ShW] : b_i[ShW-1:0];
  assign shl      = shl_in << shl_amt;

  // -----------------------------------------------------------------------------------------------
  // 16-bit lane shifters (amount b[3:0]) with rounding
  // -----------------------------------------------------------------------------------------------
  logic  [Sh16W-1:0] sh16_amt;
  word_t             shl16;
  word_t             sra16;
  word_t             srar16;

  assign sh16_amt = b_i[Sh16W-1:0];

  always_comb begin
    for (int unsigned h = 0; h < Halves; h++) begin
      logic [HalfW-1:0] lane;
      logic [  HalfW:0] lane_rnd_vec;
      logic             lane_rnd;
      lane = a_i[h*HalfW+:HalfW];
      lane_rnd_vec = {lane, 1'b0};
      lane_rnd = lane_rnd_vec[{1'b0, sh16_amt}];
      shl16[h*HalfW+:HalfW] = lane << sh16_amt;
      sra16[h*HalfW+:HalfW] = $unsigned($signed(lane) >>> sh16_amt);
      srar16[h*HalfW+:HalfW] = $unsigned($signed(lane) >>> sh16_amt) +
          {{(HalfW - 1) {1'b0}}, lane_rnd};
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Quantize: t = srar32 = q + r with q = shr (arithmetic by n) and r = rnd32. The saturation
  // test uses q and r in parallel with the increment: q in the lane range, q at the lane maximum
  // (t overflows when r), q one below the lane minimum (t reaches the minimum when r).
  // -----------------------------------------------------------------------------------------------
  word_t qnt8;
  word_t qnt16;
  logic  qnt8_sat;
  logic  qnt16_sat;

  always_comb begin
    logic in8;
    logic in16;
    logic at_max8;
    logic at_max16;
    logic below_min8;
    logic below_min16;
    logic pos8;
    logic neg8;
    logic pos16;
    logic neg16;
    in8         = (shr[XLEN-1:ByteW-1] == '0) | (shr[XLEN-1:ByteW-1] == '1);
    in16        = (shr[XLEN-1:HalfW-1] == '0) | (shr[XLEN-1:HalfW-1] == '1);
    at_max8     = (shr[XLEN-1:ByteW-1] == '0) & (shr[ByteW-2:0] == '1);
    at_max16    = (shr[XLEN-1:HalfW-1] == '0) & (shr[HalfW-2:0] == '1);
    below_min8  = (shr[XLEN-1:ByteW] == '1) & ~shr[ByteW-1] & (shr[ByteW-2:0] == '1);
    below_min16 = (shr[XLEN-1:HalfW] == '1) & ~shr[HalfW-1] & (shr[HalfW-2:0] == '1);
    pos8        = (~shr[XLEN-1] & ~in8) | (at_max8 & rnd32);
    neg8        = shr[XLEN-1] & ~in8 & ~(below_min8 & rnd32);
    pos16       = (~shr[XLEN-1] & ~in16) | (at_max16 & rnd32);
    neg16       = shr[XLEN-1] & ~in16 & ~(below_min16 & rnd32);
    qnt8_sat    = pos8 | neg8;
    qnt16_sat   = pos16 | neg16;
    if (pos8) begin
      qnt8 = 32'h0000_007F;
    end else if (neg8) begin
      qnt8 = 32'hFFFF_FF80;
    end else begin
      qnt8 = {{(XLEN - ByteW) {srar32[ByteW-1]}}, srar32[ByteW-1:0]};
    end
    if (pos16) begin
      qnt16 = 32'h0000_7FFF;
    end else if (neg16) begin
      qnt16 = 32'hFFFF_8000;
    end else begin
      qnt16 = {{(XLEN - HalfW) {srar32[HalfW-1]}}, srar32[HalfW-1:0]};
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Clip: hi_mask = ~0 << n marks the bits that must all equal the sign for rs1 to be in range
  // -----------------------------------------------------------------------------------------------
  word_t hi_mask;
  word_t clip;
  word_t clipu;
  logic  clip_sat;
  logic  clipu_sat;

  assign hi_mask = {XLEN{1'b1}} << b_i[ShW-1:0];

  always_comb begin
    logic hi_zero;
    logic hi_ones;
    hi_zero  = (a_i & hi_mask) == '0;
    hi_ones  = (a_i & hi_mask) == hi_mask;
    clip_sat = ~(hi_zero | hi_ones);
    if (clip_sat) begin
      clip = a_i[XLEN-1] ? hi_mask : ~hi_mask;
    end else begin
      clip = a_i;
    end
    clipu_sat = a_i[XLEN-1] | ~hi_zero;
    if (a_i[XLEN-1]) begin
      clipu = '0;
    end else if (!hi_zero) begin
      clipu = ~hi_mask;
    end else begin
      clipu = a_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Bit fields: len mask (bits below len), extract from the right shifter, insert from the left
  // shifter with the insert mask shifted by pos
  // -----------------------------------------------------------------------------------------------
  logic  [ShW-1:0] bf_len;
  word_t           len_mask;  // 2^len - 1
  logic  [ XLEN:0] bf_sign_vec;  // {t, 0}: element len is t[len-1]
  logic            bf_sign;
  word_t           bfextu;
  word_t           bfext;
  word_t           ins_len_mask;  // 2^min(len, 16) - 1
  word_t           ins_mask;
  word_t           bfins;

  assign bf_len      = b_i[ShW-1:0];
  assign len_mask    = ~({XLEN{1'b1}} << bf_len);
  assign bf_sign_vec = {shr, 1'b0};
  assign bf_sign     = bf_sign_vec[{1'b0, bf_len}];
  assign bfextu      = shr & len_mask;
  assign bfext       = bfextu | (bf_sign ? ~len_mask : '0);

  always_comb begin
    if (bf_len >= ShW'(BfInsMax)) begin
      ins_len_mask = {{(XLEN - BfInsMax) {1'b0}}, {BfInsMax{1'b1}}};
    end else begin
      ins_len_mask = len_mask;
    end
  end

  assign ins_mask = ins_len_mask << b_i[BfPosLsb+:ShW];
  assign bfins    = (a_i & ~ins_mask) | (shl & ins_mask);

  // -----------------------------------------------------------------------------------------------
  // Leading sign counts: leading zeros of the bits below the sign XORed with the sign
  // -----------------------------------------------------------------------------------------------
  logic  [   ShW-1:0]            cls32_cnt;
  logic  [Halves-1:0][Sh16W-1:0] cls16_cnt;
  // An all-equal input counts Width (31 or 15), which is already the CLS result: the empty
  // outputs are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          cls32_empty;
  logic  [Halves-1:0]            cls16_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t                         cls32;
  word_t                         cls16;

  od_lzc #(
      .Width   (XLEN - 1),
      .Trailing(1'b0)
  ) u_lzc_cls32 (
      .in_i   (a_i[XLEN-2:0] ^ {(XLEN - 1) {a_i[XLEN-1]}}),
      .cnt_o  (cls32_cnt),
      .empty_o(cls32_empty)
  );

  for (genvar h = 0; h < Halves; h++) begin : g_cls16
    od_lzc #(
        .Width   (HalfW - 1),
        .Trailing(1'b0)
    ) u_lzc_cls16 (
        .in_i   (a_i[h*HalfW+:HalfW-1] ^ {(HalfW - 1) {a_i[h*HalfW+HalfW-1]}}),
        .cnt_o  (cls16_cnt[h]),
        .empty_o(cls16_empty[h])
    );
  end

  // An empty input gives an all-ones count, which is the full count (31 or 15) here.
  assign cls32 = {{(XLEN - ShW) {1'b0}}, cls32_cnt};
  always_comb begin
    for (int unsigned h = 0; h < Halves; h++) begin
      cls16[h*HalfW+:HalfW] = {{(HalfW - Sh16W) {1'b0}}, cls16_cnt[h]};
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Compares
  // -----------------------------------------------------------------------------------------------
  logic eq;

  assign eq = (a_i == b_i);

  always_comb begin
    unique case (op_i)
      ALU_CMPEQ:  cmp_o = eq;
      ALU_CMPNE:  cmp_o = ~eq;
      ALU_CMPLT:  cmp_o = lt32;
      ALU_CMPGE:  cmp_o = ~lt32;
      ALU_CMPLTU: cmp_o = ltu32;
      ALU_CMPGEU: cmp_o = ~ltu32;
      default:    cmp_o = 1'b0;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Result and V flag select
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    unique case (op_i)
      ALU_ADD, ALU_SUB: result_o = sum;
      ALU_SLL: result_o = shl;
      ALU_SLT: result_o = {{(XLEN - 1) {1'b0}}, lt32};
      ALU_SLTU: result_o = {{(XLEN - 1) {1'b0}}, ltu32};
      ALU_XOR: result_o = a_i ^ b_i;
      ALU_SRL, ALU_SRA: result_o = shr;
      ALU_OR: result_o = a_i | b_i;
      ALU_AND: result_o = a_i & b_i;
      ALU_PASSB: result_o = b_i;
      ALU_ADD16, ALU_SUB16, ALU_ADD8, ALU_SUB8: result_o = sum;
      ALU_ADDS16, ALU_SUBS16: result_o = sat16_sum;
      ALU_ADDS8, ALU_SUBS8: result_o = sat8_sum;
      ALU_MIN16: result_o = min16;
      ALU_MAX16: result_o = max16;
      ALU_MIN8: result_o = min8;
      ALU_MAX8: result_o = max8;
      ALU_PKLL16: result_o = {b_i[HalfW-1:0], a_i[HalfW-1:0]};
      ALU_PKHH16: result_o = {b_i[XLEN-1:HalfW], a_i[XLEN-1:HalfW]};
      ALU_SRAR16: result_o = srar16;
      ALU_SRAR: result_o = srar32;
      ALU_BFEXT: result_o = bfext;
      ALU_BFEXTU: result_o = bfextu;
      ALU_BFINS: result_o = bfins;
      ALU_ABS16: result_o = abs16;
      ALU_ABS8: result_o = abs8;
      ALU_ABS: result_o = abs32;
      ALU_CLS: result_o = cls32;
      ALU_CLS16: result_o = cls16;
      ALU_UNPKL8: result_o = {{ByteW{a_i[15]}}, a_i[15:8], {ByteW{a_i[7]}}, a_i[7:0]};
      ALU_UNPKH8: result_o = {{ByteW{a_i[31]}}, a_i[31:24], {ByteW{a_i[23]}}, a_i[23:16]};
      ALU_UNPKL8U: result_o = {{ByteW{1'b0}}, a_i[15:8], {ByteW{1'b0}}, a_i[7:0]};
      ALU_UNPKH8U: result_o = {{ByteW{1'b0}}, a_i[31:24], {ByteW{1'b0}}, a_i[23:16]};
      ALU_SWAP16: result_o = {a_i[HalfW-1:0], a_i[XLEN-1:HalfW]};
      ALU_SLL16: result_o = shl16;
      ALU_SRA16: result_o = sra16;
      ALU_CLIP: result_o = clip;
      ALU_CLIPU: result_o = clipu;
      ALU_QNT8: result_o = qnt8;
      ALU_QNT16: result_o = qnt16;
      ALU_CMPEQ, ALU_CMPNE, ALU_CMPLT, ALU_CMPGE, ALU_CMPLTU, ALU_CMPGEU:
      result_o = {{(XLEN - 1) {1'b0}}, cmp_o};
      default: result_o = '0;
    endcase
  end

  always_comb begin
    unique case (op_i)
      ALU_ADDS16, ALU_SUBS16: sat_o = |ovf16;
      ALU_ADDS8, ALU_SUBS8:   sat_o = |ovf8;
      ALU_ABS16:              sat_o = |abs16_sat;
      ALU_ABS8:               sat_o = |abs8_sat;
      ALU_ABS:                sat_o = abs32_sat;
      ALU_CLIP:               sat_o = clip_sat;
      ALU_CLIPU:              sat_o = clipu_sat;
      ALU_QNT8:               sat_o = qnt8_sat;
      ALU_QNT16:              sat_o = qnt16_sat;
      default:                sat_o = 1'b0;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions (combinational unit: deferred immediate assertions on settled values)
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    // The leading-count trees saturate exactly at the full count when the input is empty.
    a_alu_cls32_empty :
    assert final (!cls32_empty || (cls32_cnt == ShW'(XLEN - 1)))
    else $error("od_alu: CLS count of an all-sign operand is not 31");
    a_alu_cmp_only :
    assert final (cmp_o == 1'b0 || op_i inside {ALU_CMPEQ, ALU_CMPNE, ALU_CMPLT,
                                                              ALU_CMPGE, ALU_CMPLTU, ALU_CMPGEU})
    else $error("od_alu: cmp_o set by a non-compare operation");
    for (int unsigned h = 0; h < Halves; h++) begin
      a_alu_cls16_empty :
      assert final (!cls16_empty[h] || (cls16_cnt[h] == Sh16W'(HalfW - 1)))
      else $error("od_alu: CLS16 count of an all-sign lane is not 15");
    end
  end
`endif

endmodule
