// od_fma: fused multiply-add datapath of the FPU, E1 and E2 (doc/fpu.rst, Datapath).
// Function: x * y + z with the signs sp_i (product) and sz_i (addend) already adjusted by the
// operation, exact until the single rounding in od_fpu_round. E1: 24 x 24 AND array reduced by
// od_csa_tree to two product rows; in parallel the alignment distance, the right shift of the
// addend into the 76-bit window by the distance's low bits and its sticky bit decoded from the
// distance beside the shifter; the operand special cases. E2: one
// 3:2 compressor and a compound adder (sum and sum + 1) give the magnitude and sign of the
// window. A direct request (dir_i: FCVT.S.W(U), FDIV, FSQRT) passes a preformed window through
// the same E2 adder with a zero product.
// Latency: E1 computation registered into E2 at ld_e2_i; E2 result registered at ld_w_i;
// w_rec_o is the W-stage record. special_o is combinational in E1.
// Handshakes: none; the load enables come from od_fpu (stage advance with a valid FP op).
// Clock gating: od_clk_gate on each of the two records, enabled exactly with its load enable.
module od_fma
  import od_pkg::*;
  import od_fpu_pkg::*;
(
    // Clock and scan
    input  logic            clk_i,      // clock
    // datapath only: the reset disables the assertions after power-up and is not used otherwise
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            rst_ni,     // asynchronous reset, active low
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            test_en_i,  // scan enable: clock gates on
    // Stage loads
    input  logic            ld_e2_i,    // E1 moves to E2 with an FP operation
    input  logic            ld_w_i,     // E2 moves to W with an FP operation
    input  logic            cg_e2_i,    // E2 clock enable: registered superset of ld_e2_i
    input  logic            cg_w_i,     // W clock enable: registered superset of ld_w_i
    // E1 operands (classes after operand substitution). The class structs are passed whole;
    // the datapath reads the fields it needs.
    /* verilator lint_off UNUSEDSIGNAL */
    input  od_fpu_class_t   x_i,        // multiplicand
    input  od_fpu_class_t   y_i,        // multiplier
    input  od_fpu_class_t   z_i,        // addend
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            sp_i,       // sign of the product term
    input  logic            sz_i,       // sign of the addend term
    input  od_fpu_rm_e      rm_i,       // rounding mode
    // E1 direct window (instead of the multiply-add)
    input  logic            dir_i,      // use dir_rec_i
    input  od_fpu_win_rec_t dir_rec_i,  // preformed window
    // E1 special result of the multiply-add
    output od_fpu_bypass_t  special_o,  // NaN, infinity or invalid (combinational)
    // W record
    output od_fpu_win_rec_t w_rec_o     // window of the W instruction (registered)
);

  // -----------------------------------------------------------------------------------------------
  // Window geometry (doc/fpu.rst): product at [49:2], addend at [75:52] for a distance of 0
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned ProdLsb = 2;  // window bit of the product's bit 0
  localparam int unsigned AddLsb = 52;  // window bit of the addend's bit 0 at distance 0
  localparam int unsigned ShMax = FPU_WIN_W;  // distance that shifts the addend out entirely
  localparam int unsigned ShW = $clog2(ShMax + 1);
  localparam int unsigned SumW = FPU_WIN_W + 1;  // signed sum: bit 76 is the sign
  // Distance and exponent offsets: sh = ea + eb - ec - DistOff; eb(bit 0) = ea + eb - ProdExpOff
  // or ec - AddExpOff; the left-shift limit is ea + eb - ProdLimOff or ec - AddLimOff.
  localparam int unsigned DistOff = 100;
  localparam int unsigned ProdExpOff = 175;
  localparam int unsigned AddExpOff = 75;
  localparam int unsigned ProdLimOff = 101;
  localparam int unsigned AddLimOff = 1;

  if (ProdLsb + FPU_PROD_W + 2 != AddLsb) begin : g_check_gap
    $error("od_fma: the addend must sit two bits above the product");
  end
  if (AddLsb + FP_MANT_W != FPU_WIN_W) begin : g_check_win
    $error("od_fma: the addend must end at the top of the window");
  end
  if (FPU_EXP_W - 2 < ShW) begin : g_check_dist
    $error("od_fma: the distance must have bits above the shift amount");
  end

  typedef logic [SumW-1:0] sum_t;

  // E1/E2 record
  typedef struct packed {
    logic [FPU_PROD_W-1:0] ps;         // product sum row
    logic [FPU_PROD_W-1:0] pc;         // product carry row
    logic                  psticky;    // product replaced by its sticky value (bit 0)
    fpu_win_t              addend;     // aligned addend
    logic                  sticky;     // addend bits below the window
    logic                  eff_sub;    // effective subtraction
    fpu_exp_t              eb;         // biased exponent of window bit 0
    fpu_lim_t              lim;        // left-shift limit
    logic                  sign;       // sign when the sum is positive
    logic                  zero_sign;  // sign of an exact zero
    od_fpu_rm_e            rm;
  } e2_rec_t;

  // -----------------------------------------------------------------------------------------------
  // E1: product rows (all partial products non-negative, so the rows never wrap)
  // -----------------------------------------------------------------------------------------------
  logic [ FP_MANT_W-1:0][FPU_PROD_W-1:0] pp;
  logic [FPU_PROD_W-1:0]                 prod_s;
  logic [FPU_PROD_W-1:0]                 prod_c;

  for (genvar i = 0; i < FP_MANT_W; i++) begin : g_pp
    assign pp[i] = FPU_PROD_W'(y_i.mant & {FP_MANT_W{x_i.mant[i]}}) << i;
  end

  od_csa_tree #(
      .Rows (FP_MANT_W),
      .Width(FPU_PROD_W)
  ) u_tree (
      .rows_i (pp),
      .sum_o  (prod_s),
      .carry_o(prod_c)
  );

  // -----------------------------------------------------------------------------------------------
  // E1: alignment distance, exponent of window bit 0, left-shift limit
  // -----------------------------------------------------------------------------------------------
  fpu_exp_t exp_xy;  // ea + eb
  fpu_exp_t align_d;  // sh = ea + eb - ec - DistOff
  logic     prod_zero;
  logic     add_top;  // the addend stays at the top, the product is sticky
  logic     add_out;  // sh >= 128: no addend bit stays in the window
  fpu_exp_t lim_full;

  assign exp_xy = fpu_exp_t'(x_i.exp) + fpu_exp_t'(y_i.exp);
  assign align_d = exp_xy - fpu_exp_t'(z_i.exp) - fpu_exp_t'(DistOff);
  assign prod_zero = x_i.zero | y_i.zero;
  assign add_top = align_d[FPU_EXP_W-1] | prod_zero;
  assign add_out = |align_d[FPU_EXP_W-2:ShW];
  assign lim_full  = add_top ? (fpu_exp_t'(z_i.exp) - fpu_exp_t'(AddLimOff))
                             : (exp_xy - fpu_exp_t'(ProdLimOff));

  // -----------------------------------------------------------------------------------------------
  // E1: addend alignment. The shifter takes the low bits of the distance as they leave the adder:
  // a distance of 76 to 127 already moves every addend bit below the window, 128 or more clears
  // it, so the clamp to 76 only matters for the sticky bit. That bit is decoded from the distance
  // beside the shifter rather than ORed behind it: addend bit i leaves the window when
  // sh > 52 + i (every nonzero bit when add_out).
  // -----------------------------------------------------------------------------------------------
  fpu_win_t                 add_shifted;  // the window part of the shift
  logic     [FP_MANT_W-1:0] out_mask;  // addend bits below the window
  fpu_win_t                 addend;
  logic                     sticky;

  assign add_shifted = {z_i.mant, {AddLsb{1'b0}}} >> align_d[ShW-1:0];

  for (genvar i = 0; i < FP_MANT_W; i++) begin : g_out_mask
    assign out_mask[i] = add_out | (align_d[ShW-1:0] > ShW'(AddLsb + i));
  end

  always_comb begin
    if (add_top) begin
      addend = {z_i.mant, {AddLsb{1'b0}}};
      sticky = 1'b0;
    end else begin
      addend = add_out ? '0 : add_shifted;
      sticky = |(z_i.mant & out_mask);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // E1: E2 record of the multiply-add or of the direct window
  // -----------------------------------------------------------------------------------------------
  e2_rec_t e2_d;
  logic    eff_sub;

  assign eff_sub = sp_i ^ sz_i;

  always_comb begin
    e2_d.rm = dir_i ? dir_rec_i.rm : rm_i;
    if (dir_i) begin
      e2_d.ps        = '0;
      e2_d.pc        = '0;
      e2_d.psticky   = 1'b0;
      e2_d.addend    = dir_rec_i.win;
      e2_d.sticky    = dir_rec_i.sticky;
      e2_d.eff_sub   = 1'b0;
      e2_d.eb        = dir_rec_i.eb;
      e2_d.lim       = dir_rec_i.lim;
      e2_d.sign      = dir_rec_i.sign;
      e2_d.zero_sign = dir_rec_i.zero_sign;
    end else begin
      e2_d.ps = prod_s;
      e2_d.pc = prod_c;
      e2_d.psticky = add_top & ~prod_zero;
      e2_d.addend = addend;
      e2_d.sticky = sticky;
      e2_d.eff_sub = eff_sub;
      e2_d.eb        = add_top ? (fpu_exp_t'(z_i.exp) - fpu_exp_t'(AddExpOff))
                               : (exp_xy - fpu_exp_t'(ProdExpOff));
      e2_d.lim = (lim_full > fpu_exp_t'({FPU_LIM_W{1'b1}})) ? '1 : lim_full[FPU_LIM_W-1:0];
      e2_d.sign = sp_i;
      // x + (-x) is +0 except when rounding down; zeros of one sign keep it
      e2_d.zero_sign = eff_sub ? (rm_i == RM_RDN) : sp_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // E1: special cases of the multiply-add (NaN operands, 0 * inf, inf - inf, infinities)
  // -----------------------------------------------------------------------------------------------
  logic any_nan;
  logic any_snan;
  logic inf_x_zero;
  logic prod_inf;
  logic inf_cancel;
  logic invalid;

  assign any_nan    = x_i.nan | y_i.nan | z_i.nan;
  assign any_snan   = x_i.snan | y_i.snan | z_i.snan;
  assign inf_x_zero = (x_i.infinite & y_i.zero) | (x_i.zero & y_i.infinite);
  assign prod_inf   = (x_i.infinite | y_i.infinite) & ~x_i.nan & ~y_i.nan & ~inf_x_zero;
  assign inf_cancel = prod_inf & z_i.infinite & eff_sub;
  assign invalid    = any_snan | inf_x_zero | inf_cancel;

  always_comb begin
    special_o          = '0;
    special_o.valid    = any_nan | inf_x_zero | prod_inf | z_i.infinite;
    special_o.flags.nv = invalid;
    if (any_nan | invalid) begin
      special_o.value = FP_CANON_NAN;
    end else if (prod_inf) begin
      special_o.value = {sp_i, FP_EXP_MAX, {FP_FRAC_W{1'b0}}};
    end else begin
      special_o.value = {sz_i, FP_EXP_MAX, {FP_FRAC_W{1'b0}}};
    end
  end

  // -----------------------------------------------------------------------------------------------
  // E1/E2 register (datapath, gated clock)
  // -----------------------------------------------------------------------------------------------
  logic    clk_e2;
  e2_rec_t e2_q;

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
  // E2: 3:2 compressor of the product rows and the addend, compound adder
  // -----------------------------------------------------------------------------------------------
  sum_t row_ps;
  sum_t row_pc;
  sum_t row_add;
  sum_t row_s;
  sum_t row_c;
  sum_t sum0;  // rows added
  sum_t sum1;  // rows added plus one
  logic cin;  // two's-complement +1 of an exact subtraction
  sum_t sum_sel;
  logic neg;

  always_comb begin
    if (e2_q.psticky) begin
      row_ps = sum_t'(1);
      row_pc = '0;
    end else begin
      row_ps = sum_t'(e2_q.ps) << ProdLsb;
      row_pc = sum_t'(e2_q.pc) << ProdLsb;
    end
  end

  assign row_add = e2_q.eff_sub ? ~sum_t'(e2_q.addend) : sum_t'(e2_q.addend);
  assign row_s   = csa_sum(row_ps, row_pc, row_add);
  assign row_c   = csa_carry(row_ps, row_pc, row_add);
  assign sum0    = row_s + row_c;
  // sum + 1 as the difference with the complement: its own carry chain with a carry-in of one
  // (an added constant would build it on top of sum0's adder, an increment behind the sum)
  assign sum1    = row_s - ~row_c;
  // With a nonzero addend sticky the subtraction keeps the one's complement (the missing +1 is
  // the positive fraction below the window), so the carry-in is the exact-subtraction case only.
  assign cin     = e2_q.eff_sub & ~e2_q.sticky;
  assign sum_sel = cin ? sum1 : sum0;
  assign neg     = sum_sel[SumW-1];

  // -----------------------------------------------------------------------------------------------
  // E2: magnitude and sign. A negative sum S = sum0 + cin has |S| = ~sum0 (integer part), with
  // the sticky fraction unchanged.
  // -----------------------------------------------------------------------------------------------
  od_fpu_win_rec_t w_d;

  always_comb begin
    w_d.win       = neg ? ~sum0[FPU_WIN_W-1:0] : sum_sel[FPU_WIN_W-1:0];
    w_d.sticky    = e2_q.sticky;
    w_d.eb        = e2_q.eb;
    w_d.lim       = e2_q.lim;
    w_d.sign      = e2_q.sign ^ neg;
    w_d.zero_sign = e2_q.zero_sign;
    w_d.rm        = e2_q.rm;
  end

  // -----------------------------------------------------------------------------------------------
  // E2/W register (datapath, gated clock)
  // -----------------------------------------------------------------------------------------------
  logic clk_w;

  od_clk_gate u_cg_w (
      .clk_i    (clk_i),
      .en_i     (cg_w_i),
      .test_en_i(test_en_i),
      .clk_o    (clk_w)
  );

  always_ff @(posedge clk_w) begin
    if (ld_w_i) begin
      w_rec_o <= w_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // The left-shift limit is never negative (doc/fpu.rst): no right shift is ever needed.
  always_comb begin
    a_fma_lim_positive :
    assert final (dir_i || $isunknown(lim_full) || !lim_full[FPU_EXP_W-1])
    else $error("od_fma: negative left-shift limit");
  end

  // An effective addition never produces a negative sum.
  a_fma_add_positive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(ld_e2_i) && !e2_q.eff_sub |-> !neg)
  else $error("od_fma: negative sum of an effective addition");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
