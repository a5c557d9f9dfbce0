// od_mac_mul: signed OpW x OpW multiplier of the MAC unit, radix-4 Booth, result in carry-save
// form modulo 2^MAC_SUM_W. Instances: 16 x 16 (lane products) and 9 x 9 (byte products, bytes
// sign- or zero-extended to 9 bits).
// Function: sum_o + carry_o = (neg_i ? -(a_i * b_i) : a_i * b_i) modulo 2^MAC_SUM_W. The
// multiplier b_i is recoded into (OpW + 1) / 2 Booth digits; negation inverts the sign of every
// digit, so it needs no extra row. Each row has its sign bit flipped and one constant row
// compensates the flips (sign extension without extension bits); the +1 of a negative digit is
// placed in the free low bits of the next row, the last one in the constant row. Digits + 1
// rows are reduced to two by od_csa_tree.
// Latency: combinational (E1). Handshakes: none.
module od_mac_mul
  import od_pkg::*;
  import od_mac_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL,
    parameter int unsigned     OpW = 16                           // operand width, two's complement
) (
    input  logic     [OpW-1:0] a_i,     // multiplicand (signed)
    input  logic     [OpW-1:0] b_i,     // multiplier (signed)
    input  logic               neg_i,   // negate the product
    output mac_sum_t           sum_o,   // sum row
    output mac_sum_t           carry_o  // carry row
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_mac_mul: illegal configuration");
  end
  if ((OpW < 4) || (2 * OpW + 1 > MAC_SUM_W)) begin : g_check_width
    $error("od_mac_mul: OpW must be 4 or more and the product must fit MAC_SUM_W");
  end

  // -----------------------------------------------------------------------------------------------
  // Geometry
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned Digits = (OpW + 1) / 2;  // Booth digits
  localparam int unsigned PpW = OpW + 1;  // partial product width (2a fits)
  localparam int unsigned Rows = Digits + 1;  // partial products and the constant row
  localparam int unsigned W = MAC_SUM_W;

  // the +1 of the last row goes into a zero bit of the constant row
  if (2 * (Digits - 1) >= PpW - 1) begin : g_check_geometry
    $error("od_mac_mul: no free constant-row bit for the last negation");
  end

  // Sum over the rows of -2^(PpW-1+2i) modulo 2^W: the value the sign-bit flips added
  function automatic mac_sum_t sext_const();
    mac_sum_t c;
    c = '0;
    for (int unsigned i = 0; i < Digits; i++) begin
      c = c - (mac_sum_t'(1'b1) << (PpW - 1 + 2 * i));
    end
    return c;
  endfunction

  localparam mac_sum_t SextConst = sext_const();

  // -----------------------------------------------------------------------------------------------
  // Booth digits and partial product rows. Digit i from b_ext[2i+2:2i] in {-2..2}; row i is the
  // PpW-bit selection of 0, a or 2a, inverted when the digit (after negation) is negative, with
  // its sign bit flipped, placed at bit 2i. The +1 of row i sits at bit 2i of row i+1 (bits 2i
  // and 2i+1 of row i+1 are below its start) or, for the last row, of the constant row (whose
  // bits below PpW-1 are zero, and 2(Digits-1) < PpW-1).
  // -----------------------------------------------------------------------------------------------
  logic     [2*Digits:0] b_ext;  // bit 0 is the implicit 0 below the multiplier
  mac_sum_t [  Rows-1:0] pp;

  assign b_ext = {{(2 * Digits - OpW) {b_i[OpW-1]}}, b_i, 1'b0};

  always_comb begin
    logic [Digits-1:0] inv;  // row i is inverted (negative digit after negation)
    for (int unsigned i = 0; i < Digits; i++) begin
      logic [    2:0] dig;
      logic           one;
      logic           two;
      logic [PpW-1:0] mag;
      logic [PpW-1:0] row;
      dig    = b_ext[2*i+:3];
      one    = dig[0] ^ dig[1];
      two    = (dig == 3'b011) | (dig == 3'b100);
      inv[i] = dig[2] ^ neg_i;
      if (one) begin
        mag = {a_i[OpW-1], a_i};
      end else if (two) begin
        mag = {a_i, 1'b0};
      end else begin
        mag = '0;
      end
      row        = inv[i] ? ~mag : mag;
      row[PpW-1] = ~row[PpW-1];
      pp[i]      = {{(W - PpW) {1'b0}}, row} << (2 * i);
      if (i > 0) begin
        pp[i][2*(i-1)] = inv[i-1];
      end
    end
    pp[Digits]               = SextConst;
    pp[Digits][2*(Digits-1)] = inv[Digits-1];
  end

  // -----------------------------------------------------------------------------------------------
  // Carry-save reduction of the rows to two (od_csa_tree: levels of 3:2 compressors); the
  // rows add up modulo 2^MAC_SUM_W
  // -----------------------------------------------------------------------------------------------
  od_csa_tree #(
      .Rows (Rows),
      .Width(W)
  ) u_tree (
      .rows_i (pp),
      .sum_o  (sum_o),
      .carry_o(carry_o)
  );

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The carry-save pair is the (negated) product modulo 2^W (behavioural multiply, simulation
  // only). Checked whenever an operand changes.
  logic signed [W-1:0] ref_a;
  logic signed [W-1:0] ref_b;
  mac_sum_t            ref_prod;
  always_comb begin
    ref_a    = W'($signed(a_i));
    ref_b    = W'($signed(b_i));
    ref_prod = $unsigned(ref_a * ref_b);
    if (neg_i) begin
      ref_prod = -ref_prod;
    end
  end
  // Deferred (final) immediate assertion: evaluated once the inputs have settled.
  always_comb begin
    a_mac_mul_product :
    assert final ($isunknown({a_i, b_i, neg_i}) || ((sum_o + carry_o) == ref_prod))
    else $error("od_mac_mul: carry-save pair differs from the product");
  end
`endif

endmodule
