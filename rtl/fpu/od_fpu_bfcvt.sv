// od_fpu_bfcvt: BF16 conversions and the special results of BFDOT, E1 (doc/fpu.rst, BF16).
// Function: BFCVT.BF16.S rounds two binary32 operands to BF16 by the rounding mode (one
// increment of the 15-bit exponent and fraction each, overflow by the mode, tininess after
// rounding) and packs them {bf16(b), bf16(a)}; BFCVT.S.BF16 widens the selected half of a with
// 16 zero bits (a NaN gives the canonical NaN). BFDOT specials: NaN inputs, inf * 0, infinities
// of opposite signs, infinite terms and the sum of three zero terms. BF16 and binary32 share the
// exponent field, so no exponent arithmetic is needed.
// Latency: combinational (two 15-bit increments in parallel, 0.7 ns). Handshakes: none.
module od_fpu_bfcvt
  import od_pkg::*;
  import od_fpu_pkg::*;
(
    // Operands of the E1 request
    input  word_t          a_i,       // f[rs1] (BFCVT.BF16.S) or x[rs1] (BFCVT.S.BF16, BFDOT)
    input  word_t          b_i,       // f[rs2] (BFCVT.BF16.S) or x[rs2] (BFDOT)
    // the class of c: BFDOT reads its NaN, infinity and zero bits and its sign
    /* verilator lint_off UNUSEDSIGNAL */
    input  od_fpu_class_t  cc_i,      // class of f[rd] (BFDOT addend)
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           hi_i,      // BFCVT.S.BF16 of the upper half
    input  od_fpu_rm_e     rm_i,      // resolved rounding mode
    // Results (bypass records)
    output od_fpu_bypass_t cvt_bs_o,  // BFCVT.BF16.S result and flags
    output od_fpu_bypass_t cvt_sb_o,  // BFCVT.S.BF16 result and flags
    output od_fpu_bypass_t special_o  // BFDOT special result (valid when special)
);

  localparam int unsigned BfW = 16;
  localparam int unsigned BfFracW = 7;
  localparam logic [FP_EXP_W-1:0] ExpMaxFinite = 8'hFE;
  localparam logic [BfW-1:0] BfCanonNan = 16'h7FC0;

  typedef struct packed {
    od_fpu_flags_t  flags;
    logic [BfW-1:0] value;
  } bf_res_t;

  // -----------------------------------------------------------------------------------------------
  // binary32 to BF16: round at fraction bit 16
  // -----------------------------------------------------------------------------------------------
  function automatic bf_res_t to_bf16(word_t x, od_fpu_rm_e rm);
    bf_res_t                        r;
    logic                           sign;
    logic    [        FP_EXP_W-1:0] e;
    logic                           g;
    logic                           st;
    logic                           inc;
    logic                           inc_unb;
    logic    [FP_EXP_W+BfFracW-1:0] sum;  // {exponent, fraction} (never wraps: below 0x7F80 + 1)
    logic                           tiny;
    sign    = x[31];
    e       = x[30:23];
    g       = x[15];
    st      = |x[14:0];
    inc     = fpu_round_up(rm, sign, x[16], g, st);
    sum     = x[30:16] + (FP_EXP_W + BfFracW)'(inc);
    // tiny: exponent field 0, unless the value rounded to 8 bits with an unbounded exponent
    // reaches 2^-126 (fraction bits 22..15 all ones and the rounding one bit lower carries)
    inc_unb = fpu_round_up(rm, sign, x[15], x[14], |x[13:0]);
    tiny    = (e == '0) && !((&x[22:15]) && inc_unb);
    r       = '0;
    if (e == FP_EXP_MAX) begin
      if (x[22:0] != '0) begin
        r.value    = BfCanonNan;
        r.flags.nv = ~x[22];
      end else begin
        r.value = {sign, FP_EXP_MAX, {BfFracW{1'b0}}};
      end
    end else if (sum[FP_EXP_W+BfFracW-1-:FP_EXP_W] == FP_EXP_MAX) begin
      r.value = fpu_ovf_inf(rm, sign) ?
          {sign, FP_EXP_MAX, {BfFracW{1'b0}}} : {sign, ExpMaxFinite, {BfFracW{1'b1}}};
      r.flags.of = 1'b1;
      r.flags.nx = 1'b1;
    end else begin
      r.value    = {sign, sum[FP_EXP_W+BfFracW-1:0]};
      r.flags.nx = g | st;
      r.flags.uf = tiny & (g | st);
    end
    return r;
  endfunction

  bf_res_t cvt_a;
  bf_res_t cvt_b;

  assign cvt_a = to_bf16(a_i, rm_i);
  assign cvt_b = to_bf16(b_i, rm_i);

  always_comb begin
    cvt_bs_o       = '0;
    cvt_bs_o.valid = 1'b1;
    cvt_bs_o.value = {cvt_b.value, cvt_a.value};
    cvt_bs_o.flags = cvt_a.flags | cvt_b.flags;
  end

  // -----------------------------------------------------------------------------------------------
  // BF16 to binary32: exact, NaN canonical
  // -----------------------------------------------------------------------------------------------
  logic [BfW-1:0] half;

  assign half = hi_i ? a_i[31:16] : a_i[15:0];

  always_comb begin
    cvt_sb_o       = '0;
    cvt_sb_o.valid = 1'b1;
    if ((half[14:7] == FP_EXP_MAX) && (half[BfFracW-1:0] != '0)) begin
      cvt_sb_o.value    = FP_CANON_NAN;
      cvt_sb_o.flags.nv = ~half[BfFracW-1];
    end else begin
      cvt_sb_o.value = {half, 16'h0000};
    end
  end

  // -----------------------------------------------------------------------------------------------
  // BFDOT special cases: index 0 = a.lo, 1 = a.hi (and b likewise); products p[0] = lo * lo,
  // p[1] = hi * hi
  // -----------------------------------------------------------------------------------------------
  logic [1:0][BfW-1:0] ha;
  logic [1:0][BfW-1:0] hb;
  logic [1:0]          a_nan;
  logic [1:0]          a_snan;
  logic [1:0]          a_inf;
  logic [1:0]          a_zero;
  logic [1:0]          b_nan;
  logic [1:0]          b_snan;
  logic [1:0]          b_inf;
  logic [1:0]          b_zero;
  logic [1:0]          p_nan;
  logic [1:0]          p_ixz;  // inf * 0
  logic [1:0]          p_inf;
  logic [1:0]          p_zero;
  logic [1:0]          p_sign;

  assign ha = a_i;
  assign hb = b_i;

  for (genvar k = 0; k < 2; k++) begin : g_bf
    assign a_nan[k]  = (ha[k][14:7] == FP_EXP_MAX) && (ha[k][BfFracW-1:0] != '0);
    assign a_snan[k] = a_nan[k] && !ha[k][BfFracW-1];
    assign a_inf[k]  = (ha[k][14:7] == FP_EXP_MAX) && (ha[k][BfFracW-1:0] == '0);
    assign a_zero[k] = (ha[k][14:0] == '0);
    assign b_nan[k]  = (hb[k][14:7] == FP_EXP_MAX) && (hb[k][BfFracW-1:0] != '0);
    assign b_snan[k] = b_nan[k] && !hb[k][BfFracW-1];
    assign b_inf[k]  = (hb[k][14:7] == FP_EXP_MAX) && (hb[k][BfFracW-1:0] == '0);
    assign b_zero[k] = (hb[k][14:0] == '0);
    assign p_nan[k]  = a_nan[k] | b_nan[k];
    assign p_ixz[k]  = (a_inf[k] & b_zero[k]) | (a_zero[k] & b_inf[k]);
    assign p_inf[k]  = (a_inf[k] | b_inf[k]) & ~p_nan[k] & ~p_ixz[k];
    assign p_zero[k] = (a_zero[k] | b_zero[k]) & ~p_nan[k] & ~p_ixz[k];
    assign p_sign[k] = ha[k][BfW-1] ^ hb[k][BfW-1];
  end

  logic any_nan;
  logic invalid;
  logic inf_cancel;
  logic any_inf;
  logic all_zero;
  logic inf_sign;

  assign any_nan = cc_i.nan | (|p_nan);
  // two infinite terms of opposite signs (also with a quiet NaN elsewhere)
  assign inf_cancel = (p_inf[0] & p_inf[1] & (p_sign[0] ^ p_sign[1])) |
                      (p_inf[0] & cc_i.infinite & (p_sign[0] ^ cc_i.sign)) |
                      (p_inf[1] & cc_i.infinite & (p_sign[1] ^ cc_i.sign));
  assign invalid = cc_i.snan | (|a_snan) | (|b_snan) | (|p_ixz) | inf_cancel;
  assign any_inf = (|p_inf) | cc_i.infinite;
  assign all_zero = (&p_zero) & cc_i.zero;
  assign inf_sign = p_inf[1] ? p_sign[1] : p_inf[0] ? p_sign[0] : cc_i.sign;

  always_comb begin
    special_o          = '0;
    special_o.valid    = any_nan | invalid | any_inf | all_zero;
    special_o.flags.nv = invalid;
    if (any_nan | invalid) begin
      special_o.value = FP_CANON_NAN;
    end else if (any_inf) begin
      special_o.value = {inf_sign, FP_EXP_MAX, {FP_FRAC_W{1'b0}}};
    end else if ((p_sign[0] == p_sign[1]) && (p_sign[0] == cc_i.sign)) begin
      special_o.value = {p_sign[0], {(XLEN - 1) {1'b0}}};
    end else begin
      special_o.value = {(rm_i == RM_RDN), {(XLEN - 1) {1'b0}}};
    end
  end

endmodule
