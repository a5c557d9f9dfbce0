// od_fpu_kat: known answers of the testbench's reference arithmetic (test model_kat), each
// worked out by hand from the floating-point unit page and IEEE 754-2019: ties in every mode,
// RMM, after-rounding tininess at the 2^-126 boundary, overflow per mode, exact zero signs,
// invalid cases, the FCVT saturation table, FMIN/FMAX, compares and FCLASS. It also runs the
// host check of od_fpu_ref.cc (no flush-to-zero, rounding control, tininess after rounding).
class od_fpu_kat;
  local int unsigned n_pass;
  local int unsigned n_fail;

  function new();
    n_pass = 0;
    n_fail = 0;
  endfunction

  local function void k(od_fpu_op_e op, bit [2:0] rm, bit [31:0] a, bit [31:0] b, bit [31:0] c,
                        bit [31:0] res, bit [4:0] flags, string why);
    int unsigned r;
    int unsigned f;
    od_fpu_ref_calc(int'(op), int'(rm), a, b, c, r, f);
    if (r == res && f[4:0] == flags) begin
      n_pass++;
    end else begin
      n_fail++;
      $display("FAIL kat %s %s a=%08h b=%08h c=%08h: expected %08h/%05b got %08h/%05b (%s)",
               od_fpu_instr::op_name(op), od_fpu_instr::rm_name(rm), a, b, c, res, flags, r,
               f[4:0], why);
    end
  endfunction

  // Flags {NV, DZ, OF, UF, NX}
  localparam bit [4:0] NV = 5'b10000;
  localparam bit [4:0] DZ = 5'b01000;
  localparam bit [4:0] OF = 5'b00100;
  localparam bit [4:0] UF = 5'b00010;
  localparam bit [4:0] NX = 5'b00001;
  localparam bit [2:0] RNE = 3'd0;
  localparam bit [2:0] RTZ = 3'd1;
  localparam bit [2:0] RDN = 3'd2;
  localparam bit [2:0] RUP = 3'd3;
  localparam bit [2:0] RMM = 3'd4;
  localparam bit [31:0] QNAN = 32'h7FC0_0000;

  local function void arith();
    // 1 + 2^-24 lies halfway between 1 and 1 + 2^-23
    k(FOP_ADD, RNE, 32'h3F80_0000, 32'h3380_0000, 0, 32'h3F80_0000, NX, "tie to even");
    k(FOP_ADD, RMM, 32'h3F80_0000, 32'h3380_0000, 0, 32'h3F80_0001, NX, "tie away");
    k(FOP_ADD, RTZ, 32'h3F80_0000, 32'h3380_0000, 0, 32'h3F80_0000, NX, "tie toward zero");
    k(FOP_ADD, RDN, 32'h3F80_0000, 32'h3380_0000, 0, 32'h3F80_0000, NX, "tie down");
    k(FOP_ADD, RUP, 32'h3F80_0000, 32'h3380_0000, 0, 32'h3F80_0001, NX, "tie up");
    k(FOP_ADD, RMM, 32'hBF80_0000, 32'hB380_0000, 0, 32'hBF80_0001, NX, "negative tie away");
    k(FOP_ADD, RDN, 32'hBF80_0000, 32'hB380_0000, 0, 32'hBF80_0001, NX, "negative tie down");
    k(FOP_ADD, RUP, 32'hBF80_0000, 32'hB380_0000, 0, 32'hBF80_0000, NX, "negative tie up");
    // (1 + 2^-23) + 2^-24: halfway, the even neighbour is the upper one
    k(FOP_ADD, RNE, 32'h3F80_0001, 32'h3380_0000, 0, 32'h3F80_0002, NX, "tie to even (up)");
    k(FOP_ADD, RMM, 32'h3F80_0001, 32'h3380_0000, 0, 32'h3F80_0002, NX, "tie away (up)");
    // 1 + 1.5 * 2^-24 is above the midpoint: every nearest mode rounds up
    k(FOP_ADD, RNE, 32'h3F80_0000, 32'h33C0_0000, 0, 32'h3F80_0001, NX, "above the midpoint");
    k(FOP_ADD, RMM, 32'h3F80_0000, 32'h33C0_0000, 0, 32'h3F80_0001, NX, "above the midpoint");
    k(FOP_ADD, RTZ, 32'h3F80_0000, 32'h33C0_0000, 0, 32'h3F80_0000, NX, "above the midpoint");
    // 1 + 0.75 * 2^-24 is below it
    k(FOP_ADD, RNE, 32'h3F80_0000, 32'h3340_0000, 0, 32'h3F80_0000, NX, "below the midpoint");
    k(FOP_ADD, RMM, 32'h3F80_0000, 32'h3340_0000, 0, 32'h3F80_0000, NX, "below the midpoint");
    k(FOP_ADD, RUP, 32'h3F80_0000, 32'h3340_0000, 0, 32'h3F80_0001, NX, "below the midpoint");
    // exact zeros
    k(FOP_ADD, RNE, 32'h3FC0_0000, 32'hBFC0_0000, 0, 32'h0000_0000, 0, "x + -x = +0");
    k(FOP_ADD, RMM, 32'h3FC0_0000, 32'hBFC0_0000, 0, 32'h0000_0000, 0, "x + -x = +0");
    k(FOP_ADD, RUP, 32'h3FC0_0000, 32'hBFC0_0000, 0, 32'h0000_0000, 0, "x + -x = +0");
    k(FOP_ADD, RDN, 32'h3FC0_0000, 32'hBFC0_0000, 0, 32'h8000_0000, 0, "x + -x = -0 in RDN");
    k(FOP_SUB, RDN, 32'h3FC0_0000, 32'h3FC0_0000, 0, 32'h8000_0000, 0, "x - x = -0 in RDN");
    k(FOP_ADD, RNE, 32'h0000_0000, 32'h8000_0000, 0, 32'h0000_0000, 0, "+0 + -0");
    k(FOP_ADD, RDN, 32'h0000_0000, 32'h8000_0000, 0, 32'h8000_0000, 0, "+0 + -0 in RDN");
    k(FOP_ADD, RNE, 32'h8000_0000, 32'h8000_0000, 0, 32'h8000_0000, 0, "-0 + -0");
    k(FOP_ADD, RUP, 32'h8000_0000, 32'h8000_0000, 0, 32'h8000_0000, 0, "-0 + -0 in RUP");
    k(FOP_SUB, RNE, 32'h8000_0000, 32'h0000_0000, 0, 32'h8000_0000, 0, "-0 - +0");
    // subnormal sums: exact, no flag
    k(FOP_ADD, RNE, 32'h0000_0001, 32'h007F_FFFF, 0, 32'h0080_0000, 0, "sub + sub = min normal");
    k(FOP_SUB, RNE, 32'h0080_0000, 32'h0000_0001, 0, 32'h007F_FFFF, 0, "min normal - 2^-149");
    // specials
    k(FOP_ADD, RNE, 32'h7F80_0000, 32'hFF80_0000, 0, QNAN, NV, "inf - inf");
    k(FOP_SUB, RNE, 32'h7F80_0000, 32'h7F80_0000, 0, QNAN, NV, "inf - inf");
    k(FOP_ADD, RNE, 32'h7F80_0000, 32'h7F80_0000, 0, 32'h7F80_0000, 0, "inf + inf");
    k(FOP_ADD, RNE, 32'hFF80_0000, 32'h3F80_0000, 0, 32'hFF80_0000, 0, "-inf + 1");
    k(FOP_ADD, RNE, 32'h7F80_0001, 32'h3F80_0000, 0, QNAN, NV, "sNaN operand");
    k(FOP_ADD, RNE, 32'hFFC1_2345, 32'h3F80_0000, 0, QNAN, 0, "qNaN: canonical, no flag");
    k(FOP_ADD, RNE, 32'h7FC0_0000, 32'h7F80_0001, 0, QNAN, NV, "qNaN and sNaN");
    // overflow in each mode
    k(FOP_MUL, RNE, 32'h7F7F_FFFF, 32'h4000_0000, 0, 32'h7F80_0000, OF | NX, "overflow RNE");
    k(FOP_MUL, RTZ, 32'h7F7F_FFFF, 32'h4000_0000, 0, 32'h7F7F_FFFF, OF | NX, "overflow RTZ");
    k(FOP_MUL, RDN, 32'h7F7F_FFFF, 32'h4000_0000, 0, 32'h7F7F_FFFF, OF | NX, "overflow RDN");
    k(FOP_MUL, RUP, 32'h7F7F_FFFF, 32'h4000_0000, 0, 32'h7F80_0000, OF | NX, "overflow RUP");
    k(FOP_MUL, RMM, 32'h7F7F_FFFF, 32'h4000_0000, 0, 32'h7F80_0000, OF | NX, "overflow RMM");
    k(FOP_MUL, RUP, 32'hFF7F_FFFF, 32'h4000_0000, 0, 32'hFF7F_FFFF, OF | NX, "-overflow RUP");
    k(FOP_MUL, RDN, 32'hFF7F_FFFF, 32'h4000_0000, 0, 32'hFF80_0000, OF | NX, "-overflow RDN");
    k(FOP_MUL, RTZ, 32'hFF7F_FFFF, 32'h4000_0000, 0, 32'hFF7F_FFFF, OF | NX, "-overflow RTZ");
    // max + half an ulp of max (2^103): the RNE tie goes to the even 2^128, so it overflows
    k(FOP_ADD, RNE, 32'h7F7F_FFFF, 32'h7300_0000, 0, 32'h7F80_0000, OF | NX, "tie to overflow");
    k(FOP_ADD, RMM, 32'h7F7F_FFFF, 32'h7300_0000, 0, 32'h7F80_0000, OF | NX, "tie to overflow");
    // RTZ rounds it to the largest finite value: no overflow
    k(FOP_ADD, RTZ, 32'h7F7F_FFFF, 32'h7300_0000, 0, 32'h7F7F_FFFF, NX, "RTZ below overflow");
    k(FOP_ADD, RDN, 32'h7F7F_FFFF, 32'h7300_0000, 0, 32'h7F7F_FFFF, NX, "RDN below overflow");
    // max + 2^102 is below the midpoint: no overflow
    k(FOP_ADD, RNE, 32'h7F7F_FFFF, 32'h7280_0000, 0, 32'h7F7F_FFFF, NX, "below overflow");
    k(FOP_ADD, RUP, 32'h7F7F_FFFF, 32'h7280_0000, 0, 32'h7F80_0000, OF | NX, "RUP overflow");
    // Tininess after rounding: (1 + 2^-23) * 2^-126 (1 - 2^-23) = 2^-126 (1 - 2^-46). At 24
    // bits with an unbounded exponent it rounds (RNE, RUP, RMM) to 2^-126: not tiny, NX only.
    // RTZ and RDN round it to 2^-126 (1 - 2^-24): tiny and inexact, UF.
    k(FOP_MUL, RNE, 32'h3F80_0001, 32'h007F_FFFF, 0, 32'h0080_0000, NX, "not tiny after rnd");
    k(FOP_MUL, RUP, 32'h3F80_0001, 32'h007F_FFFF, 0, 32'h0080_0000, NX, "not tiny after rnd");
    k(FOP_MUL, RMM, 32'h3F80_0001, 32'h007F_FFFF, 0, 32'h0080_0000, NX, "not tiny after rnd");
    k(FOP_MUL, RTZ, 32'h3F80_0001, 32'h007F_FFFF, 0, 32'h007F_FFFF, UF | NX, "tiny in RTZ");
    k(FOP_MUL, RDN, 32'h3F80_0001, 32'h007F_FFFF, 0, 32'h007F_FFFF, UF | NX, "tiny in RDN");
    k(FOP_MUL, RUP, 32'hBF80_0001, 32'h007F_FFFF, 0, 32'h807F_FFFF, UF | NX, "-tiny in RUP");
    k(FOP_MUL, RDN, 32'hBF80_0001, 32'h007F_FFFF, 0, 32'h8080_0000, NX, "-not tiny in RDN");
    // (1 - 2^-24) * 2^-126 = 2^-126 (1 - 2^-24): 24 bits, so tiny in every mode; at subnormal
    // precision a tie between 0x7FFFFF and 0x800000
    k(FOP_MUL, RNE, 32'h3F7F_FFFF, 32'h0080_0000, 0, 32'h0080_0000, UF | NX, "tiny, tie even");
    k(FOP_MUL, RMM, 32'h3F7F_FFFF, 32'h0080_0000, 0, 32'h0080_0000, UF | NX, "tiny, tie away");
    k(FOP_MUL, RTZ, 32'h3F7F_FFFF, 32'h0080_0000, 0, 32'h007F_FFFF, UF | NX, "tiny, RTZ");
    k(FOP_MUL, RUP, 32'h3F7F_FFFF, 32'h0080_0000, 0, 32'h0080_0000, UF | NX, "tiny, RUP");
    // 2^-149 * 0.5 = 2^-150: halfway between 0 and the smallest subnormal
    k(FOP_MUL, RNE, 32'h0000_0001, 32'h3F00_0000, 0, 32'h0000_0000, UF | NX, "2^-150 RNE");
    k(FOP_MUL, RMM, 32'h0000_0001, 32'h3F00_0000, 0, 32'h0000_0001, UF | NX, "2^-150 RMM");
    k(FOP_MUL, RUP, 32'h0000_0001, 32'h3F00_0000, 0, 32'h0000_0001, UF | NX, "2^-150 RUP");
    k(FOP_MUL, RTZ, 32'h0000_0001, 32'h3F00_0000, 0, 32'h0000_0000, UF | NX, "2^-150 RTZ");
    k(FOP_MUL, RNE, 32'h0000_0001, 32'hBF00_0000, 0, 32'h8000_0000, UF | NX, "-2^-150 RNE");
    k(FOP_MUL, RDN, 32'h0000_0001, 32'hBF00_0000, 0, 32'h8000_0001, UF | NX, "-2^-150 RDN");
    k(FOP_MUL, RMM, 32'h0000_0001, 32'hBF00_0000, 0, 32'h8000_0001, UF | NX, "-2^-150 RMM");
    // 3 * 2^-149 * 0.5: halfway between 1 and 2 units
    k(FOP_MUL, RNE, 32'h0000_0003, 32'h3F00_0000, 0, 32'h0000_0002, UF | NX, "1.5 units RNE");
    k(FOP_MUL, RMM, 32'h0000_0003, 32'h3F00_0000, 0, 32'h0000_0002, UF | NX, "1.5 units RMM");
    k(FOP_MUL, RTZ, 32'h0000_0003, 32'h3F00_0000, 0, 32'h0000_0001, UF | NX, "1.5 units RTZ");
    // exact subnormal product: no flag
    k(FOP_MUL, RNE, 32'h0080_0000, 32'h3D00_0000, 0, 32'h0004_0000, 0, "exact subnormal");
    k(FOP_MUL, RNE, 32'h0000_0000, 32'h7F80_0000, 0, QNAN, NV, "0 * inf");
    k(FOP_MUL, RNE, 32'h8000_0000, 32'h40A0_0000, 0, 32'h8000_0000, 0, "-0 * 5");
    k(FOP_MUL, RDN, 32'h0000_0000, 32'h40A0_0000, 0, 32'h0000_0000, 0, "+0 * 5 in RDN");
    k(FOP_MUL, RNE, 32'hFF80_0000, 32'h0000_0001, 0, 32'hFF80_0000, 0, "-inf * sub");
  endfunction

  local function void fused();
    // 2^-126 - 2^-160: tiny before rounding, 2^-126 after (RNE): NX only; RTZ: tiny, UF
    k(FOP_MADD, RNE, 32'h1780_0000, 32'h9780_0000, 32'h0080_0000, 32'h0080_0000, NX,
      "not tiny after rnd");
    k(FOP_MADD, RTZ, 32'h1780_0000, 32'h9780_0000, 32'h0080_0000, 32'h007F_FFFF, UF | NX,
      "tiny in RTZ");
    k(FOP_MADD, RUP, 32'h1780_0000, 32'h9780_0000, 32'h0080_0000, 32'h0080_0000, NX,
      "not tiny in RUP");
    // one rounding: (1 + 2^-12)^2 - 1 = 2^-11 + 2^-24 exactly (a product rounded first would
    // give 1 + 2^-11, a tie to even, and then 2^-11)
    k(FOP_MADD, RNE, 32'h3F80_0800, 32'h3F80_0800, 32'hBF80_0000, 32'h3A00_0400, 0,
      "fused, exact");
    k(FOP_MSUB, RNE, 32'h3F80_0800, 32'h3F80_0800, 32'h3F80_0000, 32'h3A00_0400, 0,
      "fused a*b - c");
    k(FOP_NMSUB, RNE, 32'h3F80_0800, 32'h3F80_0800, 32'h3F80_0000, 32'hBA00_0400, 0,
      "-(a*b) + c");
    k(FOP_NMADD, RNE, 32'h3F80_0800, 32'h3F80_0800, 32'hBF80_0000, 32'hBA00_0400, 0,
      "-(a*b) - c");
    // 0 * inf + qNaN is invalid
    k(FOP_MADD, RNE, 32'h0000_0000, 32'h7F80_0000, 32'h7FC0_0000, QNAN, NV, "0*inf + qNaN");
    k(FOP_MADD, RNE, 32'h7F80_0000, 32'h8000_0000, 32'h3F80_0000, QNAN, NV, "inf*0 + 1");
    k(FOP_MADD, RNE, 32'h3F80_0000, 32'h3F80_0000, 32'h7FC0_0000, QNAN, 0, "qNaN addend");
    k(FOP_MADD, RNE, 32'h3F80_0000, 32'h3F80_0000, 32'h7F80_0001, QNAN, NV, "sNaN addend");
    k(FOP_MADD, RNE, 32'h7F80_0000, 32'h3F80_0000, 32'hFF80_0000, QNAN, NV, "inf - inf");
    k(FOP_MSUB, RNE, 32'h7F80_0000, 32'h3F80_0000, 32'h7F80_0000, QNAN, NV, "inf - inf");
    k(FOP_NMADD, RNE, 32'h7F80_0000, 32'h3F80_0000, 32'hFF80_0000, QNAN, NV, "-inf + inf");
    k(FOP_NMSUB, RNE, 32'h7F80_0000, 32'h3F80_0000, 32'h7F80_0000, QNAN, NV, "-inf + inf");
    k(FOP_NMSUB, RNE, 32'h7F80_0000, 32'h3F80_0000, 32'hFF80_0000, 32'hFF80_0000, 0,
      "-inf - inf");
    k(FOP_MADD, RNE, 32'h7F80_0000, 32'h3F80_0000, 32'h7F80_0000, 32'h7F80_0000, 0, "inf + inf");
    k(FOP_MADD, RNE, 32'h3F80_0000, 32'h3F80_0000, 32'hFF80_0000, 32'hFF80_0000, 0, "1 - inf");
    // exact zeros
    k(FOP_MADD, RNE, 32'h3F80_0000, 32'h3F80_0000, 32'hBF80_0000, 32'h0000_0000, 0, "1 - 1");
    k(FOP_MADD, RDN, 32'h3F80_0000, 32'h3F80_0000, 32'hBF80_0000, 32'h8000_0000, 0,
      "1 - 1 in RDN");
    k(FOP_MADD, RNE, 32'h0000_0000, 32'h3F80_0000, 32'h8000_0000, 32'h0000_0000, 0, "+0 + -0");
    k(FOP_MADD, RDN, 32'h0000_0000, 32'h3F80_0000, 32'h8000_0000, 32'h8000_0000, 0,
      "+0 + -0 in RDN");
    k(FOP_MADD, RNE, 32'h8000_0000, 32'h3F80_0000, 32'h8000_0000, 32'h8000_0000, 0, "-0 + -0");
    k(FOP_NMADD, RNE, 32'h0000_0000, 32'h3F80_0000, 32'h0000_0000, 32'h8000_0000, 0,
      "-(+0) - (+0)");
    k(FOP_MSUB, RNE, 32'h0000_0000, 32'h3F80_0000, 32'h0000_0000, 32'h0000_0000, 0, "+0 - +0");
    // tie of a fused result: 1 + 2^-24 from 2^-12 * 2^-12 + 1
    k(FOP_MADD, RNE, 32'h3980_0000, 32'h3980_0000, 32'h3F80_0000, 32'h3F80_0000, NX, "tie");
    k(FOP_MADD, RMM, 32'h3980_0000, 32'h3980_0000, 32'h3F80_0000, 32'h3F80_0001, NX, "tie");
    k(FOP_NMSUB, RMM, 32'h3980_0000, 32'h3980_0000, 32'hBF80_0000, 32'hBF80_0001, NX,
      "negative tie");
    // tie plus a far smaller product: not a tie any more (sticky)
    k(FOP_MADD, RNE, 32'h3380_0000, 32'h3F80_0001, 32'h3F80_0000, 32'h3F80_0001, NX,
      "just above the midpoint");
  endfunction

  local function void divsqrt();
    k(FOP_DIV, RNE, 32'h3F80_0000, 32'h0000_0000, 0, 32'h7F80_0000, DZ, "1/0");
    k(FOP_DIV, RNE, 32'hBF80_0000, 32'h0000_0000, 0, 32'hFF80_0000, DZ, "-1/0");
    k(FOP_DIV, RNE, 32'h3F80_0000, 32'h8000_0000, 0, 32'hFF80_0000, DZ, "1/-0");
    k(FOP_DIV, RNE, 32'h0000_0001, 32'h0000_0000, 0, 32'h7F80_0000, DZ, "sub/0");
    k(FOP_DIV, RNE, 32'h0000_0000, 32'h0000_0000, 0, QNAN, NV, "0/0");
    k(FOP_DIV, RNE, 32'h7F80_0000, 32'hFF80_0000, 0, QNAN, NV, "inf/inf");
    k(FOP_DIV, RNE, 32'h7F80_0000, 32'h0000_0000, 0, 32'h7F80_0000, 0, "inf/0");
    k(FOP_DIV, RNE, 32'hFF80_0000, 32'h4000_0000, 0, 32'hFF80_0000, 0, "-inf/2");
    k(FOP_DIV, RNE, 32'h3F80_0000, 32'hFF80_0000, 0, 32'h8000_0000, 0, "1/-inf");
    k(FOP_DIV, RNE, 32'h8000_0000, 32'h3F80_0000, 0, 32'h8000_0000, 0, "-0/1");
    k(FOP_DIV, RNE, 32'h0000_0000, 32'h7F80_0000, 0, 32'h0000_0000, 0, "0/inf");
    k(FOP_DIV, RNE, 32'h7FC0_0000, 32'h0000_0000, 0, QNAN, 0, "qNaN/0");
    k(FOP_DIV, RNE, 32'h3F80_0000, 32'hFF80_0001, 0, QNAN, NV, "1/sNaN");
    // 1/3 = 0x3EAAAAAA + 2/3 ulp
    k(FOP_DIV, RNE, 32'h3F80_0000, 32'h4040_0000, 0, 32'h3EAA_AAAB, NX, "1/3 RNE");
    k(FOP_DIV, RTZ, 32'h3F80_0000, 32'h4040_0000, 0, 32'h3EAA_AAAA, NX, "1/3 RTZ");
    k(FOP_DIV, RDN, 32'h3F80_0000, 32'h4040_0000, 0, 32'h3EAA_AAAA, NX, "1/3 RDN");
    k(FOP_DIV, RUP, 32'h3F80_0000, 32'h4040_0000, 0, 32'h3EAA_AAAB, NX, "1/3 RUP");
    k(FOP_DIV, RMM, 32'h3F80_0000, 32'h4040_0000, 0, 32'h3EAA_AAAB, NX, "1/3 RMM");
    k(FOP_DIV, RDN, 32'hBF80_0000, 32'h4040_0000, 0, 32'hBEAA_AAAB, NX, "-1/3 RDN");
    k(FOP_DIV, RNE, 32'h40C0_0000, 32'h4040_0000, 0, 32'h4000_0000, 0, "6/3 exact");
    // 3 * 2^-149 / 2: halfway between 1 and 2 units of 2^-149
    k(FOP_DIV, RNE, 32'h0000_0003, 32'h4000_0000, 0, 32'h0000_0002, UF | NX, "tie, even");
    k(FOP_DIV, RMM, 32'h0000_0003, 32'h4000_0000, 0, 32'h0000_0002, UF | NX, "tie, away");
    k(FOP_DIV, RTZ, 32'h0000_0003, 32'h4000_0000, 0, 32'h0000_0001, UF | NX, "tie, RTZ");
    k(FOP_DIV, RMM, 32'h0000_0001, 32'h4000_0000, 0, 32'h0000_0001, UF | NX, "2^-150 away");
    k(FOP_DIV, RNE, 32'h0000_0001, 32'h4000_0000, 0, 32'h0000_0000, UF | NX, "2^-150 even");
    k(FOP_DIV, RNE, 32'h0000_0001, 32'h3F00_0000, 0, 32'h0000_0002, 0, "sub/0.5 exact");
    k(FOP_DIV, RNE, 32'h7F7F_FFFF, 32'h3F00_0000, 0, 32'h7F80_0000, OF | NX, "max/0.5");
    k(FOP_DIV, RTZ, 32'h7F7F_FFFF, 32'h3F00_0000, 0, 32'h7F7F_FFFF, OF | NX, "max/0.5 RTZ");
    k(FOP_DIV, RNE, 32'h3F80_0000, 32'h0000_0001, 0, 32'h7F80_0000, OF | NX, "1/2^-149");
    k(FOP_SQRT, RNE, 32'h8000_0000, 0, 0, 32'h8000_0000, 0, "sqrt(-0)");
    k(FOP_SQRT, RNE, 32'h0000_0000, 0, 0, 32'h0000_0000, 0, "sqrt(+0)");
    k(FOP_SQRT, RNE, 32'hBF80_0000, 0, 0, QNAN, NV, "sqrt(-1)");
    k(FOP_SQRT, RNE, 32'h8000_0001, 0, 0, QNAN, NV, "sqrt(-sub)");
    k(FOP_SQRT, RNE, 32'hFF80_0000, 0, 0, QNAN, NV, "sqrt(-inf)");
    k(FOP_SQRT, RNE, 32'h7F80_0000, 0, 0, 32'h7F80_0000, 0, "sqrt(inf)");
    k(FOP_SQRT, RNE, 32'hFFC0_0000, 0, 0, QNAN, 0, "sqrt(-qNaN)");
    k(FOP_SQRT, RNE, 32'h7F80_0001, 0, 0, QNAN, NV, "sqrt(sNaN)");
    k(FOP_SQRT, RNE, 32'h4080_0000, 0, 0, 32'h4000_0000, 0, "sqrt(4)");
    // sqrt(2) = 1.0110101000001001111001100110011... : 0x3FB504F3 + 0.33 ulp
    k(FOP_SQRT, RNE, 32'h4000_0000, 0, 0, 32'h3FB5_04F3, NX, "sqrt(2) RNE");
    k(FOP_SQRT, RUP, 32'h4000_0000, 0, 0, 32'h3FB5_04F4, NX, "sqrt(2) RUP");
    k(FOP_SQRT, RMM, 32'h4000_0000, 0, 0, 32'h3FB5_04F3, NX, "sqrt(2) RMM");
    // sqrt(2^-148) = 2^-74 exact
    k(FOP_SQRT, RNE, 32'h0000_0002, 0, 0, 32'h1A80_0000, 0, "sqrt(2^-148)");
  endfunction

  local function void convert();
    k(FOP_CVT_W_S, RNE, 32'h4020_0000, 0, 0, 32'd2, NX, "2.5 RNE");
    k(FOP_CVT_W_S, RMM, 32'h4020_0000, 0, 0, 32'd3, NX, "2.5 RMM");
    k(FOP_CVT_W_S, RUP, 32'h4020_0000, 0, 0, 32'd3, NX, "2.5 RUP");
    k(FOP_CVT_W_S, RMM, 32'hC020_0000, 0, 0, 32'hFFFF_FFFD, NX, "-2.5 RMM");
    k(FOP_CVT_W_S, RDN, 32'hC020_0000, 0, 0, 32'hFFFF_FFFD, NX, "-2.5 RDN");
    k(FOP_CVT_W_S, RUP, 32'hC020_0000, 0, 0, 32'hFFFF_FFFE, NX, "-2.5 RUP");
    k(FOP_CVT_W_S, RTZ, 32'hC020_0000, 0, 0, 32'hFFFF_FFFE, NX, "-2.5 RTZ");
    k(FOP_CVT_W_S, RNE, 32'h3FC0_0000, 0, 0, 32'd2, NX, "1.5 RNE");
    k(FOP_CVT_W_S, RMM, 32'h3F00_0000, 0, 0, 32'd1, NX, "0.5 RMM");
    k(FOP_CVT_W_S, RNE, 32'h3F00_0000, 0, 0, 32'd0, NX, "0.5 RNE");
    k(FOP_CVT_W_S, RNE, 32'h0000_0001, 0, 0, 32'd0, NX, "subnormal");
    k(FOP_CVT_W_S, RUP, 32'h0000_0001, 0, 0, 32'd1, NX, "subnormal RUP");
    k(FOP_CVT_W_S, RDN, 32'h8000_0001, 0, 0, 32'hFFFF_FFFF, NX, "-subnormal RDN");
    k(FOP_CVT_W_S, RNE, 32'h8000_0000, 0, 0, 32'd0, 0, "-0");
    k(FOP_CVT_W_S, RNE, 32'h4F00_0000, 0, 0, 32'h7FFF_FFFF, NV, "2^31");
    k(FOP_CVT_W_S, RNE, 32'h4EFF_FFFF, 0, 0, 32'h7FFF_FF80, 0, "2^31 - 128");
    k(FOP_CVT_W_S, RNE, 32'hCF00_0000, 0, 0, 32'h8000_0000, 0, "-2^31 in range");
    k(FOP_CVT_W_S, RNE, 32'hCF00_0001, 0, 0, 32'h8000_0000, NV, "below -2^31");
    k(FOP_CVT_W_S, RNE, 32'h7FC0_0000, 0, 0, 32'h7FFF_FFFF, NV, "qNaN");
    k(FOP_CVT_W_S, RNE, 32'hFF80_0001, 0, 0, 32'h7FFF_FFFF, NV, "negative sNaN");
    k(FOP_CVT_W_S, RNE, 32'h7F80_0000, 0, 0, 32'h7FFF_FFFF, NV, "+inf");
    k(FOP_CVT_W_S, RNE, 32'hFF80_0000, 0, 0, 32'h8000_0000, NV, "-inf");
    k(FOP_CVT_WU_S, RNE, 32'hBE99_999A, 0, 0, 32'd0, NX, "-0.3 rounds to 0: NX only");
    k(FOP_CVT_WU_S, RNE, 32'hBF33_3333, 0, 0, 32'd0, NV, "-0.7 rounds to -1: NV");
    k(FOP_CVT_WU_S, RTZ, 32'hBF33_3333, 0, 0, 32'd0, NX, "-0.7 RTZ");
    k(FOP_CVT_WU_S, RUP, 32'hBF33_3333, 0, 0, 32'd0, NX, "-0.7 RUP");
    k(FOP_CVT_WU_S, RMM, 32'hBF00_0000, 0, 0, 32'd0, NV, "-0.5 RMM is -1");
    k(FOP_CVT_WU_S, RNE, 32'hBF00_0000, 0, 0, 32'd0, NX, "-0.5 RNE is -0");
    k(FOP_CVT_WU_S, RNE, 32'hBF80_0000, 0, 0, 32'd0, NV, "-1");
    k(FOP_CVT_WU_S, RNE, 32'h4F80_0000, 0, 0, 32'hFFFF_FFFF, NV, "2^32");
    k(FOP_CVT_WU_S, RNE, 32'h4F7F_FFFF, 0, 0, 32'hFFFF_FF00, 0, "2^32 - 256");
    k(FOP_CVT_WU_S, RNE, 32'h4F00_0000, 0, 0, 32'h8000_0000, 0, "2^31");
    k(FOP_CVT_WU_S, RNE, 32'h7FC0_0000, 0, 0, 32'hFFFF_FFFF, NV, "NaN");
    k(FOP_CVT_WU_S, RNE, 32'hFF80_0000, 0, 0, 32'h0000_0000, NV, "-inf");
    k(FOP_CVT_WU_S, RNE, 32'h7F80_0000, 0, 0, 32'hFFFF_FFFF, NV, "+inf");
    k(FOP_CVT_S_W, RNE, 32'h0100_0001, 0, 0, 32'h4B80_0000, NX, "2^24 + 1 RNE");
    k(FOP_CVT_S_W, RMM, 32'h0100_0001, 0, 0, 32'h4B80_0001, NX, "2^24 + 1 RMM");
    k(FOP_CVT_S_W, RUP, 32'h0100_0001, 0, 0, 32'h4B80_0001, NX, "2^24 + 1 RUP");
    k(FOP_CVT_S_W, RTZ, 32'h0100_0001, 0, 0, 32'h4B80_0000, NX, "2^24 + 1 RTZ");
    k(FOP_CVT_S_W, RNE, 32'h0100_0003, 0, 0, 32'h4B80_0002, NX, "2^24 + 3 RNE");
    k(FOP_CVT_S_W, RDN, 32'hFEFF_FFFF, 0, 0, 32'hCB80_0001, NX, "-(2^24 + 1) RDN");
    k(FOP_CVT_S_W, RNE, 32'hFEFF_FFFF, 0, 0, 32'hCB80_0000, NX, "-(2^24 + 1) RNE");
    k(FOP_CVT_S_W, RMM, 32'hFEFF_FFFF, 0, 0, 32'hCB80_0001, NX, "-(2^24 + 1) RMM");
    k(FOP_CVT_S_W, RNE, 32'h8000_0000, 0, 0, 32'hCF00_0000, 0, "-2^31");
    k(FOP_CVT_S_W, RNE, 32'hFFFF_FFFF, 0, 0, 32'hBF80_0000, 0, "-1");
    k(FOP_CVT_S_W, RDN, 32'h0000_0000, 0, 0, 32'h0000_0000, 0, "0 is +0");
    k(FOP_CVT_S_W, RNE, 32'h7FFF_FFFF, 0, 0, 32'h4F00_0000, NX, "2^31 - 1");
    k(FOP_CVT_S_W, RTZ, 32'h7FFF_FFFF, 0, 0, 32'h4EFF_FFFF, NX, "2^31 - 1 RTZ");
    k(FOP_CVT_S_WU, RNE, 32'hFFFF_FFFF, 0, 0, 32'h4F80_0000, NX, "2^32 - 1");
    k(FOP_CVT_S_WU, RTZ, 32'hFFFF_FFFF, 0, 0, 32'h4F7F_FFFF, NX, "2^32 - 1 RTZ");
    k(FOP_CVT_S_WU, RNE, 32'h8000_0000, 0, 0, 32'h4F00_0000, 0, "2^31 unsigned");
    k(FOP_CVT_S_WU, RMM, 32'h8000_0080, 0, 0, 32'h4F00_0001, NX, "2^31 + 128 RMM");
    k(FOP_CVT_S_WU, RNE, 32'h8000_0080, 0, 0, 32'h4F00_0000, NX, "2^31 + 128 RNE");
  endfunction

  local function void misc();
    k(FOP_MIN, 0, 32'h8000_0000, 32'h0000_0000, 0, 32'h8000_0000, 0, "min(-0, +0)");
    k(FOP_MIN, 0, 32'h0000_0000, 32'h8000_0000, 0, 32'h8000_0000, 0, "min(+0, -0)");
    k(FOP_MAX, 0, 32'h8000_0000, 32'h0000_0000, 0, 32'h0000_0000, 0, "max(-0, +0)");
    k(FOP_MAX, 0, 32'h0000_0000, 32'h8000_0000, 0, 32'h0000_0000, 0, "max(+0, -0)");
    k(FOP_MIN, 0, 32'h7FC1_0000, 32'h3F80_0000, 0, 32'h3F80_0000, 0, "min(qNaN, 1)");
    k(FOP_MAX, 0, 32'h3F80_0000, 32'hFFC0_0001, 0, 32'h3F80_0000, 0, "max(1, qNaN)");
    k(FOP_MIN, 0, 32'h7F80_0001, 32'h3F80_0000, 0, 32'h3F80_0000, NV, "min(sNaN, 1)");
    k(FOP_MAX, 0, 32'hBF80_0000, 32'hFF80_0001, 0, 32'hBF80_0000, NV, "max(-1, sNaN)");
    k(FOP_MIN, 0, 32'h7FC0_0001, 32'hFFC0_0000, 0, QNAN, 0, "min(qNaN, qNaN)");
    k(FOP_MAX, 0, 32'h7F80_0001, 32'h7FC0_0000, 0, QNAN, NV, "max(sNaN, qNaN)");
    k(FOP_MIN, 0, 32'hFF80_0000, 32'hFF7F_FFFF, 0, 32'hFF80_0000, 0, "min(-inf, -max)");
    k(FOP_MAX, 0, 32'h0000_0001, 32'h8080_0000, 0, 32'h0000_0001, 0, "max(sub, -normal)");
    k(FOP_EQ, 0, 32'h7FC0_0000, 32'h7FC0_0000, 0, 32'd0, 0, "feq(qNaN, qNaN)");
    k(FOP_EQ, 0, 32'h7F80_0001, 32'h3F80_0000, 0, 32'd0, NV, "feq(sNaN, 1)");
    k(FOP_EQ, 0, 32'h0000_0000, 32'h8000_0000, 0, 32'd1, 0, "feq(+0, -0)");
    k(FOP_EQ, 0, 32'h3F80_0000, 32'h3F80_0001, 0, 32'd0, 0, "feq(1, 1+ulp)");
    k(FOP_LT, 0, 32'h7FC0_0000, 32'h3F80_0000, 0, 32'd0, NV, "flt(qNaN, 1)");
    k(FOP_LE, 0, 32'h3F80_0000, 32'hFFC0_0000, 0, 32'd0, NV, "fle(1, qNaN)");
    k(FOP_LT, 0, 32'h8000_0000, 32'h0000_0000, 0, 32'd0, 0, "flt(-0, +0)");
    k(FOP_LE, 0, 32'h0000_0000, 32'h8000_0000, 0, 32'd1, 0, "fle(+0, -0)");
    k(FOP_LT, 0, 32'hFF80_0000, 32'hFF7F_FFFF, 0, 32'd1, 0, "flt(-inf, -max)");
    k(FOP_LT, 0, 32'h8000_0001, 32'h0000_0000, 0, 32'd1, 0, "flt(-sub, 0)");
    k(FOP_LE, 0, 32'h4000_0000, 32'h3F80_0000, 0, 32'd0, 0, "fle(2, 1)");
    k(FOP_CLASS, 0, 32'hFF80_0000, 0, 0, 32'h001, 0, "-inf");
    k(FOP_CLASS, 0, 32'hBF80_0000, 0, 0, 32'h002, 0, "-normal");
    k(FOP_CLASS, 0, 32'h807F_FFFF, 0, 0, 32'h004, 0, "-subnormal");
    k(FOP_CLASS, 0, 32'h8000_0000, 0, 0, 32'h008, 0, "-0");
    k(FOP_CLASS, 0, 32'h0000_0000, 0, 0, 32'h010, 0, "+0");
    k(FOP_CLASS, 0, 32'h0000_0001, 0, 0, 32'h020, 0, "+subnormal");
    k(FOP_CLASS, 0, 32'h0080_0000, 0, 0, 32'h040, 0, "+normal");
    k(FOP_CLASS, 0, 32'h7F80_0000, 0, 0, 32'h080, 0, "+inf");
    k(FOP_CLASS, 0, 32'hFFBF_FFFF, 0, 0, 32'h100, 0, "sNaN");
    k(FOP_CLASS, 0, 32'h7FC0_0000, 0, 0, 32'h200, 0, "qNaN");
    k(FOP_SGNJ, 0, 32'h7FC0_0001, 32'h8000_0000, 0, 32'hFFC0_0001, 0, "sgnj keeps a NaN");
    k(FOP_SGNJN, 0, 32'hFF80_0001, 32'h8000_0000, 0, 32'h7F80_0001, 0, "sgnjn of an sNaN");
    k(FOP_SGNJX, 0, 32'hBF80_0000, 32'h8000_0000, 0, 32'h3F80_0000, 0, "sgnjx");
    k(FOP_SGNJX, 0, 32'hBF80_0000, 32'h0000_0000, 0, 32'hBF80_0000, 0, "sgnjx");
    k(FOP_MV_X_W, 0, 32'h7F80_0001, 0, 0, 32'h7F80_0001, 0, "fmv.x.w of an sNaN");
    k(FOP_MV_W_X, 0, 32'hFFC1_2345, 0, 0, 32'hFFC1_2345, 0, "fmv.w.x of a NaN");
  endfunction

  function bit run();
    int hc;
    hc = od_fpu_ref_host_check();
    if (hc != 0) begin
      $display("FAIL kat: the host arithmetic is unfit as the reference (check %0d)", hc);
      n_fail++;
    end
    arith();
    fused();
    divsqrt();
    convert();
    misc();
    $display("model_kat: %0d known answers passed, %0d failed", n_pass, n_fail);
    return n_fail == 0;
  endfunction
endclass
