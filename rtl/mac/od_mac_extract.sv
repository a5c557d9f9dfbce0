// od_mac_extract: E2 extract of one accumulator (EXTR, EXTRH, one half of EXTRP).
// Function: q = t >>> sh and the round bit t[sh-1] from one arithmetic shift of {t, 0}; the
// sticky bit t[sh-2:0] != 0 from a thermometer mask in parallel; r = q + inc (exact, 41 bits)
// with inc = 0 (truncate), t[sh-1] (two's-complement rounding, equal to (t + 2^(sh-1)) >>> sh)
// or t[sh-1] & (sticky | q[0]) (convergent rounding, round half to even). Then r saturated to
// 32 bits and to 16 bits when sat_i (r outside the range: r[40:31] or r[40:15] not all equal),
// else truncated; each saturation is flagged.
// Latency: combinational (E2). Handshakes: none.
module od_mac_extract
  import od_pkg::*;
  import od_mac_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    input  acc_t                   acc_i,    // accumulator value (forwarded read)
    input  logic  [  MAC_SH_W-1:0] sh_i,     // shift right 0..31
    input  logic  [           1:0] rnd_i,    // od_mac_rnd_e
    input  logic                   sat_i,    // saturate
    output word_t                  ext32_o,  // ext32(r)
    output logic                   sat32_o,  // ext32 saturated
    output logic  [MAC_LANE_W-1:0] ext16_o,  // ext16(r)
    output logic                   sat16_o   // ext16 saturated
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_mac_extract: illegal configuration");
  end
  if (MAC_SUM_W != ACC_W + 1) begin : g_check_width
    $error("od_mac_extract: the rounded value is one bit wider than the accumulator");
  end

  localparam word_t Max32 = {1'b0, {(XLEN - 1) {1'b1}}};
  localparam word_t Min32 = {1'b1, {(XLEN - 1) {1'b0}}};
  localparam logic [MAC_LANE_W-1:0] Max16 = {1'b0, {(MAC_LANE_W - 1) {1'b1}}};
  localparam logic [MAC_LANE_W-1:0] Min16 = {1'b1, {(MAC_LANE_W - 1) {1'b0}}};

  // -----------------------------------------------------------------------------------------------
  // Shift with the round bit, sticky bit, rounding increment
  // -----------------------------------------------------------------------------------------------
  logic signed [ACC_W:0] shifted;  // {q, round bit}
  acc_t                  q;
  logic                  round_bit;
  acc_t                  sticky_mask;  // bits below sh - 1
  logic                  sticky;
  logic                  inc;
  mac_sum_t              r;

  assign shifted   = $signed({acc_i, 1'b0}) >>> sh_i;
  assign q         = shifted[ACC_W:1];
  assign round_bit = shifted[0];

  always_comb begin : p_sticky
    for (int unsigned i = 0; i < ACC_W; i++) begin
      sticky_mask[i] = (32'(sh_i) > i + 1);
    end
  end

  assign sticky = |(acc_i & sticky_mask);

  always_comb begin : p_inc
    unique case (od_mac_rnd_e'(rnd_i))
      MRND_TWOS:  inc = round_bit;
      MRND_CONV:  inc = round_bit && (sticky || q[0]);
      MRND_TRUNC: inc = 1'b0;
      default:    inc = 1'b0;
    endcase
  end

  assign r = mac_sum_t'($signed(q)) + mac_sum_t'(inc);

  // -----------------------------------------------------------------------------------------------
  // Saturation to 32 and 16 bits
  // -----------------------------------------------------------------------------------------------
  logic out32;  // r outside the 32-bit range
  logic out16;  // r outside the 16-bit range

  assign out32   = !((&r[MAC_SUM_W-1:XLEN-1]) || !(|r[MAC_SUM_W-1:XLEN-1]));
  assign out16   = !((&r[MAC_SUM_W-1:MAC_LANE_W-1]) || !(|r[MAC_SUM_W-1:MAC_LANE_W-1]));

  assign sat32_o = sat_i && out32;
  assign sat16_o = sat_i && out16;

  always_comb begin : p_sat
    if (sat32_o) begin
      ext32_o = r[MAC_SUM_W-1] ? Min32 : Max32;
    end else begin
      ext32_o = r[XLEN-1:0];
    end
    if (sat16_o) begin
      ext16_o = r[MAC_SUM_W-1] ? Min16 : Max16;
    end else begin
      ext16_o = r[MAC_LANE_W-1:0];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Two's-complement rounding by its defining formula (t + 2^(sh-1)) >>> sh (simulation only)
  logic signed [ACC_W+1:0] ref_twos;
  always_comb begin
    ref_twos = $signed({acc_i[ACC_W-1], acc_i, 1'b0}) + (42'sd1 << sh_i);
    ref_twos = ref_twos >>> (6'(sh_i) + 6'd1);
  end
  // Deferred (final) immediate assertion, evaluated once the inputs have settled.
  always_comb begin
    a_mac_extract_twos :
    assert final ($isunknown(
        {acc_i, sh_i, rnd_i}
    ) || (rnd_i != MRND_TWOS) || (sh_i == '0) || (r == mac_sum_t'(ref_twos)))
    else $error("od_mac_extract: two's-complement rounding differs from (t + 2^(sh-1)) >>> sh");
  end
`endif

endmodule
