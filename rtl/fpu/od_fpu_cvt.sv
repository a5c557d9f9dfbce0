// od_fpu_cvt: integer conversions of the FPU (doc/fpu.rst, FCVT tables).
// Function: FCVT.W.S / FCVT.WU.S: E1 shifts the significand right to the integer position and
// keeps the guard and sticky bits; E2 adds the rounding increment with the negation folded in
// (-(n + inc) = ~n + ~inc) and saturates per the RISC-V table (NaN and positive overflow to the
// maximum, negative overflow to the minimum, NV instead of NX). FCVT.S.W / FCVT.S.WU: E1 forms
// |x| and its window for the shared normalizer and rounder (i2f_rec_o).
// Latency: f2i: E1 registered into E2 at ld_e2_i, result combinational in E2 (GPR latency 2);
// i2f_rec_o combinational in E1.
// Handshakes: none. Clock gating: od_clk_gate on the E2 record, enabled with cg_e2_i (a registered
// superset of ld_e2_i, which stays the load enable).
module od_fpu_cvt
  import od_pkg::*;
  import od_fpu_pkg::*;
(
    // Clock and scan
    input  logic            clk_i,         // clock
    // Reset: only disables the assertions (the records here are datapath registers, not reset)
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            rst_ni,        // asynchronous reset, active low
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            test_en_i,     // scan enable: clock gate on
    // E1 operand
    input  logic            ld_e2_i,       // E1 moves to E2 with an FP operation
    input  logic            cg_e2_i,       // E2 clock enable: registered superset of ld_e2_i
    input  logic            uns_i,         // unsigned integer (FCVT.WU.S, FCVT.S.WU)
    input  od_fpu_rm_e      rm_i,          // rounding mode
    input  word_t           a_i,           // operand: binary32 (f2i) or integer (i2f)
    // The class struct is passed whole; the conversion reads the fields it needs.
    /* verilator lint_off UNUSEDSIGNAL */
    input  od_fpu_class_t   cls_i,         // class of a_i as binary32
    /* verilator lint_on UNUSEDSIGNAL */
    // E1 window of FCVT.S.W(U)
    output od_fpu_win_rec_t i2f_rec_o,     // |x| at [75:44]
    // E2 result of FCVT.W(U).S
    output word_t           f2i_result_o,  // saturated integer
    output od_fpu_flags_t   f2i_flags_o    // NV or NX
);

  // -----------------------------------------------------------------------------------------------
  // Constants: exponent range of the shift, window placement of the integer
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned ShiftW = FP_MANT_W + XLEN;  // {significand, 32 zero bits}
  localparam logic [FP_EXP_W-1:0] ExpHalf = 8'd126;  // 2^-1: the smallest exponent shifted
  localparam logic [FP_EXP_W-1:0] ExpTop = 8'd158;  // 2^31: the largest exponent shifted
  localparam int unsigned IntLsb = 44;  // window bit of the integer's bit 0
  localparam int unsigned IntEb = 127 - IntLsb;  // exponent of window bit 0

  // E1/E2 record of FCVT.W(U).S
  typedef struct packed {
    word_t      mag;     // integer part of |a|
    logic       guard;   // first bit below it
    logic       sticky;  // any further bit
    logic       sign;
    logic       nan;
    logic       big;     // |a| >= 2^32 or infinity
    logic       uns;
    od_fpu_rm_e rm;
  } f2i_rec_t;

  // -----------------------------------------------------------------------------------------------
  // E1: FCVT.W(U).S shift. For an exponent e in [-1, 31] the significand {m, 32 zeros} shifts
  // right by 31 - e: the integer lands in [55:24], the guard bit at 23.
  // -----------------------------------------------------------------------------------------------
  logic     [FP_EXP_W-1:0] exp_raw;
  logic     [  ShiftW-1:0] shifted;
  logic                    in_shift;  // exponent in [126, 158]
  logic     [         5:0] rsh;
  f2i_rec_t                e2_d;

  assign exp_raw  = a_i[30:FP_FRAC_W];
  assign in_shift = (exp_raw >= ExpHalf) & (exp_raw <= ExpTop);
  assign rsh      = 6'(ExpTop - exp_raw);
  assign shifted  = {cls_i.mant, {XLEN{1'b0}}} >> rsh;

  always_comb begin
    e2_d.sign = cls_i.sign;
    e2_d.nan  = cls_i.nan;
    e2_d.big  = cls_i.infinite | (~cls_i.nan & (exp_raw > ExpTop));
    e2_d.uns  = uns_i;
    e2_d.rm   = rm_i;
    if (in_shift) begin
      e2_d.mag    = shifted[ShiftW-1-:XLEN];
      e2_d.guard  = shifted[FP_MANT_W-1];
      e2_d.sticky = |shifted[FP_MANT_W-2:0];
    end else begin
      // below 2^-1 (or too large, handled by big): only a nonzero value leaves a sticky bit
      e2_d.mag    = '0;
      e2_d.guard  = 1'b0;
      e2_d.sticky = ~cls_i.zero;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // E1: FCVT.S.W(U) window
  // -----------------------------------------------------------------------------------------------
  logic  i2f_neg;
  word_t i2f_mag;

  assign i2f_neg = ~uns_i & a_i[XLEN-1];
  assign i2f_mag = i2f_neg ? (~a_i + 1'b1) : a_i;

  always_comb begin
    i2f_rec_o.win       = {i2f_mag, {IntLsb{1'b0}}};
    i2f_rec_o.sticky    = 1'b0;
    i2f_rec_o.eb        = fpu_exp_t'(IntEb);
    i2f_rec_o.lim       = '1;
    i2f_rec_o.sign      = i2f_neg;
    i2f_rec_o.zero_sign = 1'b0;
    i2f_rec_o.rm        = rm_i;
  end

  // -----------------------------------------------------------------------------------------------
  // E1/E2 register (datapath, gated clock)
  // -----------------------------------------------------------------------------------------------
  logic     clk_e2;
  f2i_rec_t e2_q;

  od_clk_gate u_cg_e2 (
      .clk_i    (clk_i),
      .en_i     (cg_e2_i),
      .test_en_i(test_en_i),
      .clk_o    (clk_e2)
  );

  always_ff @(posedge clk_e2) begin
    if (ld_e2_i) begin
      e2_q <= e2_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // E2: rounding with the negation folded in, range check on the rounded value
  // -----------------------------------------------------------------------------------------------
  logic  inc;
  logic  inc_n;  // the increment of the negated magnitude: -(n + inc) = ~n + ~inc
  word_t rounded;
  logic  ovf_pos;  // saturate to the maximum (NaN, too large positive)
  logic  ovf_neg;  // saturate to the minimum (too large negative)
  logic  mag_nz;

  always_comb begin
    unique case (e2_q.rm)
      RM_RNE:  inc = e2_q.guard & (e2_q.sticky | e2_q.mag[0]);
      RM_RTZ:  inc = 1'b0;
      RM_RDN:  inc = e2_q.sign & (e2_q.guard | e2_q.sticky);
      RM_RUP:  inc = ~e2_q.sign & (e2_q.guard | e2_q.sticky);
      RM_RMM:  inc = e2_q.guard;
      default: inc = 1'b0;
    endcase
  end

  // Values of 2^24 and above are integers (no increment), so the rounding never crosses a
  // range limit: the range checks use the unrounded magnitude, except for the negative
  // unsigned case, where any nonzero rounded magnitude is out of range.
  assign inc_n   = ~inc;
  assign rounded = e2_q.sign ? ((~e2_q.mag) + XLEN'(inc_n)) : (e2_q.mag + XLEN'(inc));
  assign mag_nz  = (e2_q.mag != '0);

  always_comb begin
    if (e2_q.uns) begin
      ovf_pos = e2_q.nan | (~e2_q.sign & e2_q.big);
      ovf_neg = ~e2_q.nan & e2_q.sign & (e2_q.big | mag_nz | inc);
    end else begin
      ovf_pos = e2_q.nan | (~e2_q.sign & (e2_q.big | e2_q.mag[XLEN-1]));
      ovf_neg = ~e2_q.nan & e2_q.sign &
          (e2_q.big | (e2_q.mag[XLEN-1] & (e2_q.mag[XLEN-2:0] != '0)));
    end
  end

  always_comb begin
    f2i_flags_o = '0;
    if (ovf_pos) begin
      f2i_result_o   = e2_q.uns ? 32'hFFFF_FFFF : 32'h7FFF_FFFF;
      f2i_flags_o.nv = 1'b1;
    end else if (ovf_neg) begin
      f2i_result_o   = e2_q.uns ? 32'h0000_0000 : 32'h8000_0000;
      f2i_flags_o.nv = 1'b1;
    end else begin
      f2i_result_o   = rounded;
      f2i_flags_o.nx = e2_q.guard | e2_q.sticky;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Values at or above 2^24 have no fraction bits, so they never round.
  a_cvt_no_round_large :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      ld_e2_i
  ) && (e2_q.mag >= 32'h0100_0000) |-> !e2_q.guard && !e2_q.sticky)
  else $error("od_fpu_cvt: fraction bits on an integer-valued operand");
`endif

endmodule
