// od_fpu_cmp: FEQ, FLT, FLE, FMIN and FMAX (doc/fpu.rst, per-operation table).
// Function: one total-order magnitude compare of the sign-magnitude encodings (-0 below +0),
// from which the compares (with +0 = -0, false on NaN) and the IEEE 754-2019 minimumNumber /
// maximumNumber selections follow. FEQ is quiet (NV only for a signaling NaN); FLT and FLE are
// signaling (NV for any NaN); FMIN/FMAX raise NV for a signaling NaN and return the other
// operand for one NaN, the canonical NaN for two.
// Latency: combinational (a 31-bit magnitude compare and two multiplexer levels), in E1.
module od_fpu_cmp
  import od_pkg::*;
  import od_fpu_pkg::*;
(
    // Operation and operands
    input  od_fpu_op_e    op_i,      // FOP_EQ, FOP_LT, FOP_LE, FOP_MIN or FOP_MAX
    input  word_t         a_i,       // rs1
    input  word_t         b_i,       // rs2
    // The class structs are passed whole; the compare reads the fields it needs.
    /* verilator lint_off UNUSEDSIGNAL */
    input  od_fpu_class_t ca_i,      // class of a_i
    input  od_fpu_class_t cb_i,      // class of b_i
    /* verilator lint_on UNUSEDSIGNAL */
    // Results
    output logic          cmp_o,     // FEQ, FLT, FLE result
    output word_t         minmax_o,  // FMIN, FMAX result
    output logic          nv_o       // invalid operation
);

  // -----------------------------------------------------------------------------------------------
  // Total order of the encodings: a below b
  // -----------------------------------------------------------------------------------------------
  logic mag_lt;  // |a| < |b| as encodings
  logic a_below;  // a < b with -0 < +0
  logic both_zero;
  logic any_nan;
  logic any_snan;

  assign mag_lt    = a_i[XLEN-2:0] < b_i[XLEN-2:0];
  assign both_zero = ca_i.zero & cb_i.zero;
  assign any_nan   = ca_i.nan | cb_i.nan;
  assign any_snan  = ca_i.snan | cb_i.snan;

  always_comb begin
    if (ca_i.sign != cb_i.sign) begin
      a_below = ca_i.sign;
    end else if (ca_i.sign) begin
      a_below = ~mag_lt & (a_i != b_i);
    end else begin
      a_below = mag_lt;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Compares
  // -----------------------------------------------------------------------------------------------
  logic eq;
  logic lt;

  assign eq = ~any_nan & ((a_i == b_i) | both_zero);
  assign lt = ~any_nan & a_below & ~both_zero;

  always_comb begin
    unique case (op_i)
      FOP_EQ:  cmp_o = eq;
      FOP_LT:  cmp_o = lt;
      FOP_LE:  cmp_o = lt | eq;
      default: cmp_o = 1'b0;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Minimum and maximum
  // -----------------------------------------------------------------------------------------------
  logic take_a;

  always_comb begin
    if (op_i == FOP_MIN) begin
      take_a = a_below;
    end else begin
      take_a = ~a_below;
    end
  end

  always_comb begin
    if (ca_i.nan & cb_i.nan) begin
      minmax_o = FP_CANON_NAN;
    end else if (ca_i.nan) begin
      minmax_o = b_i;
    end else if (cb_i.nan) begin
      minmax_o = a_i;
    end else begin
      minmax_o = take_a ? a_i : b_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Invalid operation
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    unique case (op_i)
      FOP_LT, FOP_LE: nv_o = any_nan;
      default:        nv_o = any_snan;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions (combinational cell: deferred immediate assertions)
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    a_cmp_eq_lt :
    assert final ($isunknown({a_i, b_i}) || !(eq && lt))
    else $error("od_fpu_cmp: %h both equal to and below %h", a_i, b_i);
  end
`endif

endmodule
