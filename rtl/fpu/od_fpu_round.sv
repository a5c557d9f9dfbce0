// od_fpu_round: normalization (W) and rounding (FW) of a window to binary32 (doc/fpu.rst).
// Function: W: leading-zero count of the 76-bit window, left shift by the smaller of the count
// and the limit that gives the minimum exponent (subnormal results keep exponent field 0), and
// the exponent before rounding. FW: guard and sticky bits, the rounding increment of the packed
// exponent and fraction (a carry moves a subnormal to the minimum normal and the largest normal
// to overflow), the overflow result of the rounding mode, tininess after rounding (the rounding
// decision repeated one bit lower, as with an unbounded exponent) and the OF, UF, NX flags.
// Latency: the W computation is registered into FW at ld_fw_i; result_o and flags_o are
// combinational from the FW register.
// Handshakes: none. Clock gating: od_clk_gate on the FW record, enabled with cg_fw_i (a registered
// superset of ld_fw_i, which stays the load enable).
module od_fpu_round
  import od_pkg::*;
  import od_fpu_pkg::*;
(
    // Clock and scan
    input  logic            clk_i,      // clock
    // datapath only: the reset disables the assertions after power-up and is not used otherwise
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            rst_ni,     // asynchronous reset, active low
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            test_en_i,  // scan enable: clock gate on
    // W window and FW load
    input  od_fpu_win_rec_t w_rec_i,    // window of the W instruction (registered by od_fma)
    input  logic            ld_fw_i,    // W moves to FW
    input  logic            cg_fw_i,    // FW clock enable: registered superset of ld_fw_i
    // FW result
    output word_t           result_o,   // rounded binary32 result
    output od_fpu_flags_t   flags_o     // OF, UF, NX (NV, DZ always 0)
);

  // -----------------------------------------------------------------------------------------------
  // Window fields after normalization: hidden bit, fraction, guard bit (doc/fpu.rst)
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned HidBit = FPU_WIN_W - 1;  // 75
  localparam int unsigned FracLsb = HidBit - FP_FRAC_W;  // 52
  localparam int unsigned GuardBit = FracLsb - 1;  // 51
  localparam int unsigned CntW = $clog2(FPU_WIN_W);  // 7
  localparam logic [FP_EXP_W-1:0] ExpMaxFinite = 8'hFE;

  if (CntW != FPU_LIM_W) begin : g_check_cnt
    $error("od_fpu_round: the shift limit must have the width of the zero count");
  end

  // FW record
  typedef struct packed {
    fpu_win_t   m;          // normalized window
    logic       sticky;     // bits below the window
    fpu_exp_t   exp;        // exponent of bit 75 (1 when the shift was limited)
    logic       zero;       // exact zero
    logic       sign;
    logic       zero_sign;
    od_fpu_rm_e rm;
  } fw_rec_t;

  // -----------------------------------------------------------------------------------------------
  // W: leading-zero count, limited shift amount, left shift, exponent
  // -----------------------------------------------------------------------------------------------
  logic    [CntW-1:0] lz;
  logic               empty;
  logic    [CntW-1:0] sh;
  fw_rec_t            fw_d;

  od_lzc #(
      .Width   (FPU_WIN_W),
      .Trailing(1'b0)
  ) u_lzc (
      .in_i   (w_rec_i.win),
      .cnt_o  (lz),
      .empty_o(empty)
  );

  // An empty window counts all ones, above any limit, so it takes the limit (a zero or a
  // sticky-only value then has exponent field 0).
  assign sh = (lz < w_rec_i.lim) ? lz : w_rec_i.lim;

  always_comb begin
    fw_d.m         = w_rec_i.win << sh;
    fw_d.sticky    = w_rec_i.sticky;
    fw_d.exp       = w_rec_i.eb + fpu_exp_t'(HidBit) - fpu_exp_t'(sh);
    fw_d.zero      = empty & ~w_rec_i.sticky;
    fw_d.sign      = w_rec_i.sign;
    fw_d.zero_sign = w_rec_i.zero_sign;
    fw_d.rm        = w_rec_i.rm;
  end

  // -----------------------------------------------------------------------------------------------
  // W/FW register (datapath, gated clock)
  // -----------------------------------------------------------------------------------------------
  logic    clk_fw;
  fw_rec_t fw_q;

  od_clk_gate u_cg_fw (
      .clk_i    (clk_i),
      .en_i     (cg_fw_i),
      .test_en_i(test_en_i),
      .clk_o    (clk_fw)
  );

  always_ff @(posedge clk_fw) begin
    if (ld_fw_i) begin
      fw_q <= fw_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // FW: rounding decision (shared function for the bounded and the unbounded position)
  // -----------------------------------------------------------------------------------------------
  function automatic logic round_up(od_fpu_rm_e rm, logic sign, logic lsb, logic g, logic s);
    logic up;
    unique case (rm)
      RM_RNE:  up = g & (s | lsb);
      RM_RTZ:  up = 1'b0;
      RM_RDN:  up = sign & (g | s);
      RM_RUP:  up = ~sign & (g | s);
      RM_RMM:  up = g;
      default: up = 1'b0;
    endcase
    return up;
  endfunction

  logic                          hidden;
  logic                          guard;
  logic                          sticky_lo;  // bits below the unbounded guard bit
  logic                          sticky;  // bits below the guard bit
  logic                          inc;
  logic                          inexact;
  logic                          ovf_pre;  // exponent above the largest before rounding
  logic [          FP_EXP_W-1:0] exp_field;
  logic [FP_EXP_W+FP_FRAC_W-1:0] packed_r;  // rounded {exponent, fraction}
  logic                          ovf;
  logic                          inc_unb;  // rounding increment with an unbounded exponent
  logic                          tiny;
  logic                          ovf_inf;  // overflow gives infinity in this rounding mode

  assign hidden    = fw_q.m[HidBit];
  assign guard     = fw_q.m[GuardBit];
  assign sticky_lo = (|fw_q.m[GuardBit-2:0]) | fw_q.sticky;
  assign sticky    = sticky_lo | fw_q.m[GuardBit-1];
  assign inc       = round_up(fw_q.rm, fw_q.sign, fw_q.m[FracLsb], guard, sticky);
  assign inexact   = guard | sticky;
  assign ovf_pre   = hidden & ($signed(fw_q.exp) > $signed(fpu_exp_t'(ExpMaxFinite)));
  assign exp_field = hidden ? fw_q.exp[FP_EXP_W-1:0] : '0;
  assign packed_r  = {exp_field, fw_q.m[HidBit-1:FracLsb]} + (FP_EXP_W + FP_FRAC_W)'(inc);
  assign ovf       = ovf_pre | (packed_r[FP_EXP_W+FP_FRAC_W-1:FP_FRAC_W] == FP_EXP_MAX);

  // Tininess after rounding: a value with exponent field 0 is tiny unless its 24 bits below the
  // hidden position are all ones and rounding them at that precision carries into 2^-126.
  assign inc_unb   = round_up(fw_q.rm, fw_q.sign, fw_q.m[GuardBit], fw_q.m[GuardBit-1], sticky_lo);
  assign tiny      = ~hidden & ~((&fw_q.m[HidBit-1:GuardBit]) & inc_unb);

  always_comb begin
    unique case (fw_q.rm)
      RM_RTZ:  ovf_inf = 1'b0;
      RM_RDN:  ovf_inf = fw_q.sign;
      RM_RUP:  ovf_inf = ~fw_q.sign;
      default: ovf_inf = 1'b1;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // FW: result and flags
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    flags_o = '0;
    if (fw_q.zero) begin
      result_o = {fw_q.zero_sign, {(XLEN - 1) {1'b0}}};
    end else if (ovf) begin
      result_o   = ovf_inf ? {fw_q.sign, FP_EXP_MAX, {FP_FRAC_W{1'b0}}}
                           : {fw_q.sign, ExpMaxFinite, {FP_FRAC_W{1'b1}}};
      flags_o.of = 1'b1;
      flags_o.nx = 1'b1;
    end else begin
      result_o   = {fw_q.sign, packed_r};
      flags_o.uf = tiny & inexact;
      flags_o.nx = inexact;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // A limited shift leaves exactly the minimum exponent.
  a_round_limited_exp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ld_fw_i && !empty && (lz > w_rec_i.lim) |=> (fw_q.exp == fpu_exp_t'(1)))
  else $error("od_fpu_round: limited shift does not give the minimum exponent");

  // A normalized window never has an exponent below the minimum.
  a_round_exp_min :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_fw_i && !empty |=> ($signed(
      fw_q.exp
  ) >= 1))
  else $error("od_fpu_round: exponent below the minimum");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
