// od_fpu_classify: class and unpacked form of one binary32 operand.
// Function: decodes sign, effective exponent max(exp, 1), significand with the hidden bit, and
// the one-hot class (zero, subnormal, normal, infinity, signaling NaN, quiet NaN); fclass_o is
// the FCLASS.S mask. Subnormals keep their exponent of 1 and a significand without the hidden
// bit, so every later stage handles them at full precision without normalization.
// Latency: combinational (one 8-bit and one 23-bit zero detect).
module od_fpu_classify
  import od_pkg::*;
  import od_fpu_pkg::*;
(
    // Operand
    input  word_t               x_i,      // binary32 bits
    // Class
    output od_fpu_class_t       cls_o,    // unpacked operand and class bits
    output logic          [9:0] fclass_o  // FCLASS.S mask
);

  // -----------------------------------------------------------------------------------------------
  // Fields
  // -----------------------------------------------------------------------------------------------
  logic                 sign;
  logic [ FP_EXP_W-1:0] exp;
  logic [FP_FRAC_W-1:0] frac;
  logic                 exp_zero;
  logic                 exp_max;
  logic                 frac_zero;

  assign sign      = x_i[31];
  assign exp       = x_i[30:FP_FRAC_W];
  assign frac      = x_i[FP_FRAC_W-1:0];
  assign exp_zero  = (exp == '0);
  assign exp_max   = (exp == FP_EXP_MAX);
  assign frac_zero = (frac == '0);

  // -----------------------------------------------------------------------------------------------
  // Class and unpacked values
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    cls_o.sign     = sign;
    cls_o.exp      = exp_zero ? FP_EXP_W'(1) : exp;
    cls_o.mant     = {~exp_zero, frac};
    cls_o.zero     = exp_zero & frac_zero;
    cls_o.sub      = exp_zero & ~frac_zero;
    cls_o.norm     = ~exp_zero & ~exp_max;
    cls_o.infinite = exp_max & frac_zero;
    cls_o.nan      = exp_max & ~frac_zero;
    cls_o.snan     = exp_max & ~frac_zero & ~frac[FP_FRAC_W-1];
    cls_o.qnan     = exp_max & frac[FP_FRAC_W-1];
  end

  assign fclass_o = {
    cls_o.qnan,
    cls_o.snan,
    cls_o.infinite & ~sign,
    cls_o.norm & ~sign,
    cls_o.sub & ~sign,
    cls_o.zero & ~sign,
    cls_o.zero & sign,
    cls_o.sub & sign,
    cls_o.norm & sign,
    cls_o.infinite & sign
  };

  // -----------------------------------------------------------------------------------------------
  // Assertions (combinational cell: deferred immediate assertions)
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    a_classify_onehot :
    assert final ($isunknown(x_i) || $onehot(fclass_o))
    else $error("od_fpu_classify: class of %h not one-hot", x_i);
  end
`endif

endmodule
