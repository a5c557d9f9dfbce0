// od_fdivsqrt: iterative binary32 divide and square root of the FPU (doc/fpu.rst).
// Function: radix-2 restoring digit recurrence, one result bit per cycle. FDIV: quotient of the
// normalized significands ma / mb with weights 2^0 .. 2^-26; FSQRT: root of the normalized
// significand (doubled for an odd exponent) with weights 2^0 .. 2^-26. The remainder being
// nonzero is the sticky bit. The result leaves as a window for od_fma (direct request) and the
// shared rounder; special operands (NaN, zero, infinity, negative square root) give special_o.
// Latency: od_fpu_pkg::FPU_DS_CYCLES = 30 cycles in E1 for every operand: cycle 1 the accepted
// start captures the operands; cycle 2 normalizes subnormal significands and forms the exponent;
// cycles 3 to 29 iterate (27 bits); from cycle 30 done_o is set and rec_o/special_o hold until
// the instruction leaves E1 (e1_adv_i).
// Handshakes: start_i is a level ("E1 holds an FDIV/FSQRT"), sampled only while idle. cancel_i
// (kill of E1) returns the unit to idle at the end of any cycle and has priority over start_i;
// a start in the next cycle is accepted. busy_o and done_o are registered (od_iter_ctrl).
// Clock gating: od_clk_gate on the datapath registers, enabled while they load.
module od_fdivsqrt
  import od_pkg::*;
  import od_fpu_pkg::*;
(
    // Clock, reset and scan
    input  logic            clk_i,      // clock
    input  logic            rst_ni,     // asynchronous reset, active low
    input  logic            test_en_i,  // scan enable: clock gate on
    // E1 operation
    input  logic            start_i,    // E1 holds an FDIV or FSQRT; sampled while idle
    input  logic            sqrt_i,     // square root (else divide), sampled with the start
    input  word_t           a_i,        // dividend or radicand, sampled with the start
    input  word_t           b_i,        // divisor, sampled with the start
    // Pipeline control
    input  logic            e1_adv_i,   // E1 moves to E2: the finished operation leaves
    input  logic            cancel_i,   // kill of E1: abandon the operation
    // Status and result
    output logic            busy_o,     // accepted and not left (cycle 2 onward)
    output logic            done_o,     // rec_o and special_o final (cycle 30 onward)
    output od_fpu_win_rec_t rec_o,      // result window (rm field RNE: od_fpu supplies rm)
    output od_fpu_bypass_t  special_o   // special-operand result
);

  // -----------------------------------------------------------------------------------------------
  // Parameters and checks
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned LzW = $clog2(FP_MANT_W);
  localparam int unsigned QW = FPU_DS_ITERS;  // quotient or root bits
  localparam int unsigned RemW = 30;  // partial remainder (root: below 2^28 before the shift)
  localparam int unsigned DW = FP_MANT_W + 2;  // divisor, or radicand bit pairs
  localparam int unsigned DivEbOff = 101;  // eb of window bit 0: ea - eb + 101 (quotient at 26)
  localparam int unsigned SqrtEbOff = 101;  // eb: (ea - 127) / 2 + 101 (root at 26)
  localparam int unsigned LimOff = 74;  // left-shift limit: eb + 74
  localparam int unsigned TinyEb = 74;  // eb of a sticky-only window: -74 (limit 0)

  if (FPU_DS_CYCLES != FPU_DS_ITERS + 3) begin : g_check_cycles
    $error("od_fdivsqrt: FPU_DS_CYCLES must be the iterations plus capture, setup and done");
  end
  if (RemW < QW + 3) begin : g_check_rem
    $error("od_fdivsqrt: the remainder must hold the root recurrence");
  end

  // -----------------------------------------------------------------------------------------------
  // Sequencer (od_iter_ctrl): capture, one set-up cycle, FPU_DS_ITERS iterations, then done until
  // E1 advances
  // -----------------------------------------------------------------------------------------------
  logic idle;  // no operation accepted
  logic accept;  // start accepted this cycle (cycle 1)
  logic setup;  // normalize and set up (cycle 2)
  logic run;  // iteration cycle (cycles 3 to 29)
  // The last-iteration mark is not needed (DONE follows)
  /* verilator lint_off UNUSEDSIGNAL */
  logic last_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  od_iter_ctrl #(
      .Iters(FPU_DS_ITERS),
      .Setup(1)
  ) u_seq (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (start_i),
      .cancel_i(cancel_i),
      .leave_i (e1_adv_i),
      .idle_o  (idle),
      .accept_o(accept),
      .setup_o (setup),
      .run_o   (run),
      .last_o  (last_unused),
      .busy_o  (busy_o),
      .done_o  (done_o)
  );

  // -----------------------------------------------------------------------------------------------
  // Cycle 2: classify and normalize the captured operands
  // -----------------------------------------------------------------------------------------------
  word_t                   a_q;
  word_t                   b_q;
  logic                    sqrt_q;
  // The classifier outputs are used in part: subnormal and normal operands need no special
  // handling here, and the FCLASS masks are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  od_fpu_class_t           ca;
  od_fpu_class_t           cb;
  logic          [    9:0] fclass_a_unused;
  logic          [    9:0] fclass_b_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [LzW-1:0] lz_a;
  logic          [LzW-1:0] lz_b;
  logic                    empty_a_unused;
  logic                    empty_b_unused;
  fpu_mant_t               ma_n;
  fpu_mant_t               mb_n;
  fpu_exp_t                ea_n;
  fpu_exp_t                eb_n;

  od_fpu_classify u_cls_a (
      .x_i     (a_q),
      .cls_o   (ca),
      .fclass_o(fclass_a_unused)
  );

  od_fpu_classify u_cls_b (
      .x_i     (b_q),
      .cls_o   (cb),
      .fclass_o(fclass_b_unused)
  );

  od_lzc #(
      .Width   (FP_MANT_W),
      .Trailing(1'b0)
  ) u_lzc_a (
      .in_i   (ca.mant),
      .cnt_o  (lz_a),
      .empty_o(empty_a_unused)
  );

  od_lzc #(
      .Width   (FP_MANT_W),
      .Trailing(1'b0)
  ) u_lzc_b (
      .in_i   (cb.mant),
      .cnt_o  (lz_b),
      .empty_o(empty_b_unused)
  );

  // A zero significand only occurs for special operands; its normalized value is unused.
  assign ma_n = ca.mant << lz_a;
  assign mb_n = cb.mant << lz_b;
  assign ea_n = fpu_exp_t'(ca.exp) - fpu_exp_t'(lz_a);
  assign eb_n = fpu_exp_t'(cb.exp) - fpu_exp_t'(lz_b);

  // -----------------------------------------------------------------------------------------------
  // Cycle 2: result exponent (of window bit 0), recurrence start values
  // -----------------------------------------------------------------------------------------------
  fpu_exp_t            u_sqrt;  // unbiased radicand exponent
  logic                odd;
  fpu_exp_t            half_u;  // (u - odd) / 2
  fpu_exp_t            eb_res;
  fpu_exp_t            lim_full;
  logic     [RemW-1:0] rem_init;
  logic     [  DW-1:0] d_init;

  assign u_sqrt = ea_n - fpu_exp_t'(127);
  assign odd = u_sqrt[0];
  assign half_u = fpu_exp_t'($signed(u_sqrt - fpu_exp_t'(odd)) >>> 1);
  assign eb_res = sqrt_q ? (half_u + fpu_exp_t'(SqrtEbOff)) : (ea_n - eb_n + fpu_exp_t'(DivEbOff));
  assign lim_full = eb_res + fpu_exp_t'(LimOff);
  assign rem_init = sqrt_q ? '0 : RemW'(ma_n);
  assign d_init = sqrt_q ? (odd ? {ma_n, 2'b00} : {1'b0, ma_n, 1'b0}) : DW'(mb_n);

  // -----------------------------------------------------------------------------------------------
  // Cycle 2: special operands
  // -----------------------------------------------------------------------------------------------
  od_fpu_bypass_t spec_d;
  logic           res_sign;

  assign res_sign = sqrt_q ? 1'b0 : (ca.sign ^ cb.sign);

  always_comb begin
    spec_d = '0;
    if (sqrt_q) begin
      spec_d.flags.nv = ca.snan | (ca.sign & ~ca.zero & ~ca.nan);
      if (ca.nan | spec_d.flags.nv) begin
        spec_d.valid = 1'b1;
        spec_d.value = FP_CANON_NAN;
      end else if (ca.zero | ca.infinite) begin
        spec_d.valid = 1'b1;
        spec_d.value = a_q;
      end
    end else begin
      spec_d.flags.nv = ca.snan | cb.snan | (ca.zero & cb.zero) | (ca.infinite & cb.infinite);
      spec_d.flags.dz = cb.zero & ~ca.zero & ~ca.infinite & ~ca.nan;
      if (ca.nan | cb.nan | spec_d.flags.nv) begin
        spec_d.valid = 1'b1;
        spec_d.value = FP_CANON_NAN;
      end else if (ca.infinite | cb.zero) begin
        spec_d.valid = 1'b1;
        spec_d.value = {res_sign, FP_EXP_MAX, {FP_FRAC_W{1'b0}}};
      end else if (ca.zero | cb.infinite) begin
        spec_d.valid = 1'b1;
        spec_d.value = {res_sign, {(XLEN - 1) {1'b0}}};
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Cycles 3 to 29: one recurrence step
  // -----------------------------------------------------------------------------------------------
  logic [     RemW-1:0] rem_q;
  logic [       QW-1:0] q_q;
  logic [       DW-1:0] d_q;
  logic [     RemW-1:0] rem_step;
  logic [       DW-1:0] d_step;
  logic                 bit_step;

  // Divide: the remainder stays below twice the divisor, so a 26-bit trial subtraction decides.
  logic [FP_MANT_W+2:0] div_diff;
  logic                 div_fits;

  assign div_diff = {1'b0, rem_q[FP_MANT_W+1:0]} - {3'b000, d_q[FP_MANT_W-1:0]};
  assign div_fits = ~div_diff[FP_MANT_W+2];

  // Square root: bring down the next radicand bit pair, try (root << 2) | 1.
  logic [RemW-1:0] sq_rem;
  logic [RemW-1:0] sq_trial;
  logic [  RemW:0] sq_diff;
  logic            sq_fits;

  assign sq_rem   = {rem_q[RemW-3:0], d_q[DW-1-:2]};
  assign sq_trial = RemW'({q_q[QW-2:0], 2'b01});
  assign sq_diff  = {1'b0, sq_rem} - {1'b0, sq_trial};
  assign sq_fits  = ~sq_diff[RemW];

  always_comb begin
    if (sqrt_q) begin
      bit_step = sq_fits;
      rem_step = sq_fits ? sq_diff[RemW-1:0] : sq_rem;
      d_step   = d_q << 2;
    end else begin
      bit_step = div_fits;
      rem_step = RemW'({(div_fits ? div_diff[FP_MANT_W:0] : rem_q[FP_MANT_W:0]), 1'b0});
      d_step   = d_q;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Datapath registers (gated clock): operands at the start, set-up in cycle 2, steps after
  // -----------------------------------------------------------------------------------------------
  logic           clk_dp;
  logic           dp_en;
  fpu_exp_t       eb_q;
  fpu_lim_t       lim_q;
  logic           tiny_q;  // quotient far below the subnormal range: sticky only
  logic           sign_q;
  od_fpu_bypass_t spec_q;

  // The clock enable leaves out the cancel (a late E1 kill): a cancelled start pulses the clock
  // without loading (accept stays the load enable); set-up and steps of a cancelled operation
  // load values nobody reads
  assign dp_en = (idle & start_i) | setup | run;

  od_clk_gate u_cg_dp (
      .clk_i    (clk_i),
      .en_i     (dp_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_dp)
  );

  always_ff @(posedge clk_dp) begin
    if (accept) begin
      a_q    <= a_i;
      b_q    <= b_i;
      sqrt_q <= sqrt_i;
    end
  end

  always_ff @(posedge clk_dp) begin
    if (setup) begin
      rem_q  <= rem_init;
      q_q    <= '0;
      d_q    <= d_init;
      eb_q   <= eb_res;
      lim_q  <= (lim_full > fpu_exp_t'({FPU_LIM_W{1'b1}})) ? '1 : lim_full[FPU_LIM_W-1:0];
      tiny_q <= lim_full[FPU_EXP_W-1];
      sign_q <= res_sign;
      spec_q <= spec_d;
    end else if (run) begin
      rem_q <= rem_step;
      q_q   <= {q_q[QW-2:0], bit_step};
      d_q   <= d_step;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Result window (cycle 30 onward): the quotient or root at [26:0]
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    rec_o.rm        = RM_RNE;
    rec_o.sign      = sign_q;
    rec_o.zero_sign = sign_q;
    if (tiny_q) begin
      rec_o.win    = '0;
      rec_o.sticky = 1'b1;
      rec_o.eb     = '0 - fpu_exp_t'(TinyEb);
      rec_o.lim    = '0;
    end else begin
      rec_o.win    = fpu_win_t'(q_q);
      rec_o.sticky = (rem_q != '0);
      rec_o.eb     = eb_q;
      rec_o.lim    = lim_q;
    end
  end

  assign special_o = spec_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // The sequencer asserts the E1 hold, the fixed latency and the cancel (od_iter_ctrl).
  // The operation stays in E1 until it leaves: a finished result always has its request.
  a_ds_done_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> start_i)
  else $error("od_fdivsqrt: result waiting without its E1 instruction");

  // The divide recurrence keeps its partial remainder below twice the divisor.
  a_ds_div_rem :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    run && !sqrt_q && !spec_q.valid |->
        (rem_q < RemW'({d_q[FP_MANT_W-1:0], 1'b0}))
  )
  else $error("od_fdivsqrt: divide remainder out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
