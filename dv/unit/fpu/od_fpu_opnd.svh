// od_fpu_opnd: operand generator of the FPU unit testbench. Binary32 operands are biased to the
// special values and boundaries of IEEE 754 (signed zeros, infinities, quiet and signaling NaNs
// with random payloads, subnormals, the smallest and largest normal values, values next to 1),
// to values with few significant bits (exact results and rounding ties), and per operation to
// related operands: sums that cancel or sit half an ulp off a representable value, products
// and quotients in the underflow and overflow ranges, addends that cancel a product, perfect
// squares, integers next to the binary32 precision limit and floats next to the integer range
// limits and to halfway points. Probabilities are in 1/1000.
class od_fpu_opnd;
  local od_fpu_rng rng;
  int unsigned     p_special;  // an operand is one of the special values
  int unsigned     p_related;  // operands are related as described above
  int unsigned     p_under;    // products and quotients aimed at the underflow range
  int unsigned     p_over;     // ... at the overflow range

  function new(od_fpu_rng rng);
    this.rng  = rng;
    p_special = 250;
    p_related = 400;
    p_under   = 100;
    p_over    = 60;
  endfunction

  local function bit [31:0] sgn();
    return {rng.next()[7], 31'd0};
  endfunction

  // A significand field: random, or with structure (zero, all ones, only high bits, only the
  // lowest bit, 1.5, a random value with its low bits clear)
  local function bit [22:0] frac();
    bit [22:0] r;
    r = rng.next()[22:0];
    case (rng.below(12))
      0:       return 23'd0;
      1:       return 23'h7F_FFFF;
      2:       return r & ~(23'h7F_FFFF >> rng.below(8));  // few high bits
      3:       return 23'd1;
      4:       return 23'h40_0000;
      5:       return r & (23'h7F_FFFF << rng.below(23));  // low bits clear
      6:       return 23'h7F_FFFF ^ (23'd1 << rng.below(23));
      default: return r;
    endcase
  endfunction

  // A value with the unbiased exponent e (clamped to the normal range; below it a subnormal)
  function bit [31:0] with_exp(int e);
    bit [22:0] f;
    bit [31:0] m;
    f = frac();
    m = {9'd0, f | 23'h40_0000};
    if (e > 127) e = 127;
    if (e < -126) begin
      // subnormal of magnitude about 2^e: keep the bits from position e + 149 down
      if (e < -149) e = -149;
      return sgn() | (m >> (-127 - e));
    end
    return sgn() | {1'b0, 8'(e + 127), f};
  endfunction

  // +-2^e exactly (a subnormal below 2^-126; e >= -149)
  function bit [31:0] pow2(int e);
    if (e > 127) e = 127;
    if (e < -149) e = -149;
    if (e < -126) return sgn() | (32'd1 << (e + 149));
    return sgn() | {1'b0, 8'(e + 127), 23'd0};
  endfunction

  function bit [31:0] qnan();
    bit [21:0] p;
    p = (rng.below(3) == 0) ? 22'd0 : rng.next()[21:0];
    return sgn() | 32'h7FC0_0000 | {10'd0, p};
  endfunction

  function bit [31:0] snan();
    bit [21:0] p;
    p = rng.next()[21:0];
    if (rng.below(4) == 0) p = 22'd1;
    if (p == 22'd0) p = 22'h3F_FFFF;
    return sgn() | 32'h7F80_0000 | {10'd0, p};
  endfunction

  function bit [31:0] special();
    case (rng.below(22))
      0, 1:    return sgn();                                   // zero
      2, 3:    return sgn() | 32'h7F80_0000;                   // infinity
      4, 5:    return qnan();
      6, 7:    return snan();
      8:       return sgn() | 32'h0000_0001;                   // smallest subnormal
      9:       return sgn() | 32'h007F_FFFF;                   // largest subnormal
      10, 11:  return sgn() | {9'd0, rng.next()[22:0]};        // subnormal or zero
      12:      return sgn() | 32'h0080_0000;                   // smallest normal
      13:      return sgn() | 32'h0080_0001;
      14:      return sgn() | 32'h7F7F_FFFF;                   // largest normal
      15:      return sgn() | 32'h7F7F_FFFE;
      16:      return sgn() | 32'h3F80_0000;                   // 1
      17:      return sgn() | 32'h3F7F_FFFF;                   // 1 - 2^-24
      18:      return sgn() | 32'h3F80_0001;                   // 1 + 2^-23
      19:      return sgn() | {1'b0, 8'(127 + rng.below(4)), 23'h40_0000};  // 1.5, 3, 6, 12
      20:      return sgn() | {1'b0, 8'(1 + rng.below(24)), frac()};        // near underflow
      default: return sgn() | {1'b0, 8'(254 - rng.below(24)), frac()};      // near overflow
    endcase
  endfunction

  // One binary32 operand of no particular relation
  function bit [31:0] fp();
    if (rng.chance(p_special)) return special();
    case (rng.below(8))
      0:       return rng.next();                                           // any bits
      1, 2:    return with_exp(int'(rng.below(60)) - 30);                   // around 1
      3:       return with_exp(int'(rng.below(254)) - 126);                 // any normal
      4:       return with_exp(-126 - int'(rng.below(24)));                 // subnormal
      5:       return with_exp(int'(rng.below(16)) - 140);                  // around 2^-126
      6:       return with_exp(112 + int'(rng.below(16)));                  // large
      default: return with_exp(int'(rng.below(254)) - 126);
    endcase
  endfunction

  // Unbiased exponent of a finite nonzero operand (subnormals: their leading bit)
  static function int exp_of(bit [31:0] x);
    if (x[30:23] != 8'd0) return int'(x[30:23]) - 127;
    for (int i = 22; i >= 0; i--) begin
      if (x[i]) return i - 149;
    end
    return -150;
  endfunction

  static function bit finite_nonzero(bit [31:0] x);
    return x[30:23] != 8'hFF && x[30:0] != 31'd0;
  endfunction

  // The product a * b rounded to nearest, from the reference
  local function bit [31:0] ref_mul(bit [31:0] x, bit [31:0] y);
    int unsigned r;
    int unsigned f;
    od_fpu_ref_calc(int'(FOP_MUL), 0, x, y, 0, r, f);
    return r;
  endfunction

  // Unbiased exponent aimed at a range edge for a product or quotient with the other operand
  local function int edge_exp(int other, bit quotient);
    int target;
    target = rng.chance(500) ? (-126 - int'(rng.below(26))) : (-120 - int'(rng.below(8)));
    if (rng.below(p_under + p_over + 1) >= p_under) target = 125 + int'(rng.below(4));
    return quotient ? (other - target) : (target - other);
  endfunction

  function bit [31:0] int_val();
    bit [31:0] r;
    int        k;
    r = rng.next();
    case (rng.below(10))
      0:       return 32'(rng.below(5)) - 32'd2;            // -2 .. 2
      1:       return rng.chance(500) ? 32'h8000_0000 : 32'h7FFF_FFFF;
      2:       return 32'h0100_0000 + 32'(rng.below(8)) - 32'd4;  // around 2^24
      3: begin
        // 25 to 32 significant bits ending in 1 0...0: a rounding tie of FCVT.S.W(U)
        k = 1 + int'(rng.below(8));
        r = (r | 32'h8000_0000) >> (rng.below(8));
        r = (r >> k) << k;
        r[k-1] = 1'b1;
        return rng.chance(500) ? r : -r;
      end
      4:       return r >> rng.below(32);                   // any magnitude
      5:       return -(r >> rng.below(32));
      6:       return 32'hFFFF_FFFF - 32'(rng.below(300));
      default: return r;
    endcase
  endfunction

  // A float next to an integer, a halfway point or a range limit of FCVT.W(U).S
  function bit [31:0] cvt_src();
    bit [31:0] x;
    int        e;
    int        fb;
    if (rng.chance(200)) return fp();
    case (rng.below(6))
      0:       e = 29 + int'(rng.below(5));       // 2^29 .. 2^33: the range limits
      1:       e = -int'(rng.below(4)) - 1;       // below 1
      default: e = int'(rng.below(24));           // with a fraction
    endcase
    x = with_exp(e);
    fb = 23 - e;                                  // fraction bits below the binary point
    if (fb > 0 && fb <= 23) begin
      case (rng.below(4))
        0: x = (x >> fb) << fb;                                    // integral
        1: x = ((x >> fb) << fb) | (32'd1 << (fb - 1));            // halfway
        default: ;
      endcase
    end
    case (rng.below(16))
      0: x = sgn() | 32'h4F00_0000;             // 2^31
      1: x = sgn() | 32'h4F80_0000;             // 2^32
      2: x = sgn() | 32'h4EFF_FFFF;             // 2^31 - 128
      3: x = sgn() | 32'h4F7F_FFFF;             // 2^32 - 256
      4: x = rng.chance(500) ? 32'hBE99_999A : 32'hBF33_3333;  // -0.3, -0.7
      default: ;
    endcase
    return x;
  endfunction

  // Operands of one operation; unused operands get random bits (the unit must ignore them)
  function void pick(od_fpu_op_e op, output bit [31:0] a, output bit [31:0] b,
                     output bit [31:0] c);
    bit [31:0] p;
    int        ea;
    bit        rel;
    a   = fp();
    b   = fp();
    c   = fp();
    rel = rng.chance(p_related);
    case (op)
      FOP_ADD, FOP_SUB: begin
        if (rel && finite_nonzero(a)) begin
          ea = exp_of(a);
          case (rng.below(6))
            0: b = a ^ {op == FOP_ADD, 31'd0} ^ 32'(rng.below(4));  // cancellation
            1: b = with_exp(ea - 24);                                // about half an ulp
            2: b = pow2(ea - 24);                                    // exactly half an ulp
            3: b = with_exp(ea - int'(rng.below(30)));
            4: b = with_exp(ea + int'(rng.below(3)) - 1);
            default: b = with_exp(ea - 23 - int'(rng.below(4)));
          endcase
          if (ea - 24 < -126 && rng.chance(500)) b = with_exp(-140 + int'(rng.below(10)));
        end
      end
      FOP_MUL, FOP_DIV: begin
        if (rel && finite_nonzero(a)) begin
          ea = exp_of(a);
          case (rng.below(4))
            0: b = sgn() | {1'b0, 8'(127 + rng.below(3)), 23'h40_0000};  // 1.5 * 2^k: ties
            1: b = with_exp(edge_exp(ea, op == FOP_DIV));
            2: b = sgn() | {1'b0, 8'(127 + int'(rng.below(5)) - 2), frac() & 23'h7F_0000};
            default: b = with_exp(edge_exp(ea, op == FOP_DIV));
          endcase
          // an exact quotient: a = b * small integer
          if (op == FOP_DIV && rng.chance(200) && finite_nonzero(b)) begin
            a = ref_mul(b, {1'b0, 8'(127 + rng.below(3)), rng.next()[22:20], 20'd0});
          end
        end
      end
      FOP_MADD, FOP_MSUB, FOP_NMSUB, FOP_NMADD: begin
        if (rel && finite_nonzero(a) && finite_nonzero(b)) begin
          p = ref_mul(a, b);
          if (op == FOP_NMSUB || op == FOP_NMADD) p = p ^ 32'h8000_0000;
          if (op == FOP_MSUB || op == FOP_NMADD) p = p ^ 32'h8000_0000;
          case (rng.below(5))
            0: c = p ^ 32'h8000_0000 ^ 32'(rng.below(8));        // cancels the product
            1: if (finite_nonzero(p)) c = with_exp(exp_of(p) - int'(rng.below(50)));
            2: if (finite_nonzero(p)) c = with_exp(exp_of(p) + int'(rng.below(30)));
            3: b = with_exp(edge_exp(exp_of(a), 1'b0));
            default: c = with_exp(-126 - int'(rng.below(8)) + int'(rng.below(8)));
          endcase
        end
      end
      FOP_SQRT: begin
        if (rel) begin
          // a perfect square: (small integer * 2^k)^2
          p = {1'b0, 8'(127 + int'(rng.below(60)) - 30), rng.next()[22:18], 18'd0};
          a = ref_mul(p, p);
          if (rng.chance(200)) a = a ^ 32'h8000_0000;
        end
      end
      FOP_MIN, FOP_MAX, FOP_EQ, FOP_LT, FOP_LE, FOP_SGNJ, FOP_SGNJN, FOP_SGNJX: begin
        if (rel) begin
          case (rng.below(4))
            0: b = a;
            1: b = a ^ 32'h8000_0000;
            2: b = a + 32'(rng.below(3)) - 32'd1;
            default: begin
              a = sgn();
              b = sgn();
            end
          endcase
        end
      end
      FOP_CVT_W_S, FOP_CVT_WU_S: a = cvt_src();
      FOP_CVT_S_W, FOP_CVT_S_WU: a = int_val();
      FOP_MV_W_X: a = rng.next();
      default: ;
    endcase
    if (!od_fpu_instr::reads_b(op)) b = rng.next();
    if (!od_fpu_instr::reads_c(op)) c = rng.next();
  endfunction
endclass
