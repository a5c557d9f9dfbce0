// od_mac_acc: E2 accumulate of one MAC lane.
// Function: t = opnd + rows.sum + rows.carry (modulo 2^MAC_SUM_W, exact for every MAC operand
// range), where opnd is the accumulator read (already forwarded) under the operand mode: zero,
// the full sign-extended value, or its low 32 bits zero-extended (ACCWH). One 3:2 compressor and
// one MAC_SUM_W-bit carry-propagate adder; the result is saturated to 40 bits: t[40] != t[39]
// selects -2^39 or 2^39 - 1. v_o is that saturation or the lane's product saturation (vpre_i).
// This is the accumulator feedback path: the operand comes from the W register or the
// accumulator file through a multiplexer on registered selects.
// Latency: combinational (E2). Handshakes: none.
module od_mac_acc
  import od_pkg::*;
  import od_mac_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    input  acc_t         acc_i,     // accumulator operand (forwarded read)
    input  od_mac_opnd_e opnd_i,    // operand mode
    input  od_mac_cs_t   rows_i,    // value to add, carry-save
    input  logic         vpre_i,    // a product of the lane saturated
    output acc_t         result_o,  // saturated 40-bit result
    output logic         v_o        // V flag of the write
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_mac_acc: illegal configuration");
  end
  if (MAC_SUM_W != ACC_W + 1) begin : g_check_width
    $error("od_mac_acc: the sum is one bit wider than the accumulator");
  end

  localparam acc_t AccMax = {1'b0, {(ACC_W - 1) {1'b1}}};  // 2^39 - 1
  localparam acc_t AccMin = {1'b1, {(ACC_W - 1) {1'b0}}};  // -2^39

  // -----------------------------------------------------------------------------------------------
  // Operand mode, 3:2 compressor, adder, saturation
  // -----------------------------------------------------------------------------------------------
  mac_sum_t   opnd;
  od_mac_cs_t cs;
  mac_sum_t   t;
  logic       ovf;

  always_comb begin : p_opnd
    unique case (opnd_i)
      OPND_FULL: opnd = mac_sum_t'($signed(acc_i));
      OPND_LOW:  opnd = mac_sum_t'(acc_i[XLEN-1:0]);
      OPND_ZERO: opnd = '0;
      default:   opnd = '0;
    endcase
  end

  assign cs  = csa3(opnd, rows_i.sum, rows_i.carry);
  assign t   = cs.sum + cs.carry;
  assign ovf = t[MAC_SUM_W-1] ^ t[ACC_W-1];

  always_comb begin : p_sat
    if (ovf) begin
      result_o = t[MAC_SUM_W-1] ? AccMin : AccMax;
    end else begin
      result_o = t[ACC_W-1:0];
    end
  end

  assign v_o = ovf || vpre_i;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Deferred (final) immediate assertion: the compressed sum equals the plain three-operand sum.
  always_comb begin
    a_mac_acc_sum :
    assert final ($isunknown({opnd, rows_i}) || (t == opnd + rows_i.sum + rows_i.carry))
    else $error("od_mac_acc: 3:2 compressed sum differs from the operand sum");
  end
`endif

endmodule
