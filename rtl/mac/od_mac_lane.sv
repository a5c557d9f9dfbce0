// od_mac_lane: one 16-bit lane of the MAC unit's E1 stage.
// Function: the lane's 16 x 16 signed product P(x, y) in carry-save form, negated on request
// (MSUD, MSUS); in fractional mode doubled, and 2^31 - 1 (negated: -(2^31 - 1)) when both
// operands are -32768, flagged on prod_sat_o. Beside it (Bytes = 1, multiplier lanes 0 and 1)
// the sum of the lane's two byte products (dot products), each byte sign- or zero-extended to 9
// bits, added with a 4:2 compressor; lanes 2 and 3 (Bytes = 0) have no byte products (dot_o = 0).
// Everything modulo 2^MAC_SUM_W. The -32768 compares run in parallel with the multiplier; the
// fractional shift and the saturation replace the pair after it (one 3:1 multiplexer).
// Latency: combinational (E1). Handshakes: none.
module od_mac_lane
  import od_pkg::*;
  import od_mac_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg   = od_pkg::OD_CFG_NPU_CONTROL,
    parameter bit              Bytes = 1'b1                         // byte multipliers present
) (
    // 16 x 16 product
    input  logic       [MAC_LANE_W-1:0] x_i,          // first operand (rs1 half)
    input  logic       [MAC_LANE_W-1:0] y_i,          // second operand (rs2 half, crossbar)
    input  logic                        neg_i,        // negate the product
    input  logic                        frac_i,       // Q15 x Q15 -> Q31 with saturation
    output od_mac_cs_t                  prod_o,       // the product
    output logic                        prod_sat_o,   // fractional -1 x -1 saturated
    // byte products of the lane
    input  logic       [MAC_LANE_W-1:0] xb_i,         // rs1 bytes of the lane
    input  logic       [MAC_LANE_W-1:0] yb_i,         // rs2 bytes of the lane
    input  logic                        xb_signed_i,  // rs1 bytes signed
    input  logic                        yb_signed_i,  // rs2 bytes signed
    output od_mac_cs_t                  dot_o         // sum of the two byte products
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_mac_lane: illegal configuration");
  end
  if (MAC_LANE_W != 2 * MAC_BYTE_W) begin : g_check_lane
    $error("od_mac_lane: a lane holds two bytes");
  end

  localparam int unsigned ByteOpW = MAC_BYTE_W + 1;  // byte extended by its sign or a zero
  localparam logic [MAC_LANE_W-1:0] LaneMin = {1'b1, {(MAC_LANE_W - 1) {1'b0}}};  // -32768
  localparam mac_sum_t FracMax = mac_sum_t'((64'd1 << (2 * MAC_LANE_W - 1)) - 64'd1);  // 2^31-1

  // -----------------------------------------------------------------------------------------------
  // 16 x 16 product
  // -----------------------------------------------------------------------------------------------
  od_mac_cs_t p16;
  logic       both_min;

  od_mac_mul #(
      .Cfg(Cfg),
      .OpW(MAC_LANE_W)
  ) u_mul16 (
      .a_i    (x_i),
      .b_i    (y_i),
      .neg_i  (neg_i),
      .sum_o  (p16.sum),
      .carry_o(p16.carry)
  );

  assign both_min   = (x_i == LaneMin) && (y_i == LaneMin);
  assign prod_sat_o = frac_i && both_min;

  always_comb begin : p_frac
    if (prod_sat_o) begin
      prod_o.sum   = neg_i ? -FracMax : FracMax;
      prod_o.carry = '0;
    end else if (frac_i) begin
      prod_o.sum   = p16.sum << 1;
      prod_o.carry = p16.carry << 1;
    end else begin
      prod_o = p16;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Byte products and their sum
  // -----------------------------------------------------------------------------------------------
  if (Bytes) begin : g_bytes
    od_mac_cs_t [1:0] pb;

    for (genvar j = 0; j < 2; j++) begin : g_byte
      logic [MAC_BYTE_W-1:0] xb;
      logic [MAC_BYTE_W-1:0] yb;
      assign xb = xb_i[MAC_BYTE_W*j+:MAC_BYTE_W];
      assign yb = yb_i[MAC_BYTE_W*j+:MAC_BYTE_W];

      od_mac_mul #(
          .Cfg(Cfg),
          .OpW(ByteOpW)
      ) u_mul8 (
          .a_i    ({xb_signed_i & xb[MAC_BYTE_W-1], xb}),
          .b_i    ({yb_signed_i & yb[MAC_BYTE_W-1], yb}),
          .neg_i  (1'b0),
          .sum_o  (pb[j].sum),
          .carry_o(pb[j].carry)
      );
    end

    assign dot_o = csa42(pb[0], pb[1]);
  end else begin : g_no_bytes
    // a complex-only lane: the byte inputs are not used
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_bytes;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_bytes = ^{xb_i, yb_i, xb_signed_i, yb_signed_i};
    assign dot_o        = '0;
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Behavioural reference of the lane product (simulation only)
  logic signed [MAC_SUM_W-1:0] ref_x;
  logic signed [MAC_SUM_W-1:0] ref_y;
  mac_sum_t                    ref_prod;
  mac_sum_t                    ref_dot;

  always_comb begin
    ref_x = MAC_SUM_W'($signed(x_i));
    ref_y = MAC_SUM_W'($signed(y_i));
    if (prod_sat_o) begin
      ref_prod = FracMax;
    end else begin
      ref_prod = $unsigned(ref_x * ref_y);
      if (frac_i) begin
        ref_prod = ref_prod << 1;
      end
    end
    if (neg_i) begin
      ref_prod = -ref_prod;
    end
    ref_dot = '0;
    for (int unsigned j = 0; j < 2; j++) begin
      logic signed [MAC_SUM_W-1:0] xs;
      logic signed [MAC_SUM_W-1:0] ys;
      xs = MAC_SUM_W'(
          $signed({xb_signed_i & xb_i[MAC_BYTE_W*j+MAC_BYTE_W-1], xb_i[MAC_BYTE_W*j+:MAC_BYTE_W]}));
      ys = MAC_SUM_W'(
          $signed({yb_signed_i & yb_i[MAC_BYTE_W*j+MAC_BYTE_W-1], yb_i[MAC_BYTE_W*j+:MAC_BYTE_W]}));
      ref_dot = ref_dot + $unsigned(xs * ys);
    end
    if (!Bytes) begin
      ref_dot = '0;
    end
  end

  // Deferred (final) immediate assertions: evaluated once the inputs have settled.
  always_comb begin
    a_mac_lane_product :
    assert final ($isunknown(
        {x_i, y_i, neg_i, frac_i}
    ) || ((prod_o.sum + prod_o.carry) == ref_prod))
    else $error("od_mac_lane: lane product differs from P(x, y)");
    a_mac_lane_dot :
    assert final ($isunknown(
        {xb_i, yb_i, xb_signed_i, yb_signed_i}
    ) || ((dot_o.sum + dot_o.carry) == ref_dot))
    else $error("od_mac_lane: byte product sum differs from the dot product");
  end
`endif

endmodule
