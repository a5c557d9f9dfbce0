// od_exec_tb: unit-test harness for od_alu, od_mul and od_div, driven from C++ (exec_test.cc).
// Function: exposes every port of the three units as a top-level port. The ALU operation is
// selected by a test code (index into the operation list shared with the C++ test, mapped by
// name below) so the test does not depend on the enum's numeric values.
// Latency: od_alu combinational, od_mul two stages, od_div DIV_CYCLES; see doc/exec.rst.
module od_exec_tb
  import od_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    // ALU
    input  logic  [5:0] alu_code_i,     // index into the test's operation list
    input  word_t       alu_a_i,
    input  word_t       alu_b_i,
    output word_t       alu_result_o,
    output logic        alu_cmp_o,
    output logic        alu_sat_o,
    output logic        alu_code_ok_o,  // alu_code_i names an operation
    // Multiplier
    input  logic        mul_valid_i,
    input  logic  [1:0] mul_code_i,     // 0 MUL, 1 MULH, 2 MULHSU, 3 MULHU
    input  word_t       mul_a_i,
    input  word_t       mul_b_i,
    input  logic        mul_e1_adv_i,
    input  logic        mul_e2_adv_i,
    input  logic        mul_kill_e2_i,
    output logic        mul_valid_o,
    output word_t       mul_result_o,
    // Divider
    input  logic        div_start_i,
    input  logic  [1:0] div_code_i,     // 0 DIV, 1 DIVU, 2 REM, 3 REMU
    input  word_t       div_a_i,
    input  word_t       div_b_i,
    input  logic        div_e1_adv_i,
    input  logic        div_cancel_i,
    output logic        div_busy_o,
    output logic        div_done_o,
    output word_t       div_result_o
);

  // -----------------------------------------------------------------------------------------------
  // Test code to operation, by name (order shared with kAluOps in exec_test.cc)
  // -----------------------------------------------------------------------------------------------
  od_alu_op_e alu_op;

  always_comb begin
    alu_code_ok_o = 1'b1;
    unique case (alu_code_i)
      6'd0:  alu_op = ALU_ADD;
      6'd1:  alu_op = ALU_SUB;
      6'd2:  alu_op = ALU_SLL;
      6'd3:  alu_op = ALU_SLT;
      6'd4:  alu_op = ALU_SLTU;
      6'd5:  alu_op = ALU_XOR;
      6'd6:  alu_op = ALU_SRL;
      6'd7:  alu_op = ALU_SRA;
      6'd8:  alu_op = ALU_OR;
      6'd9:  alu_op = ALU_AND;
      6'd10: alu_op = ALU_PASSB;
      6'd11: alu_op = ALU_ADD16;
      6'd12: alu_op = ALU_SUB16;
      6'd13: alu_op = ALU_ADDS16;
      6'd14: alu_op = ALU_SUBS16;
      6'd15: alu_op = ALU_ADD8;
      6'd16: alu_op = ALU_SUB8;
      6'd17: alu_op = ALU_ADDS8;
      6'd18: alu_op = ALU_SUBS8;
      6'd19: alu_op = ALU_MIN16;
      6'd20: alu_op = ALU_MAX16;
      6'd21: alu_op = ALU_MIN8;
      6'd22: alu_op = ALU_MAX8;
      6'd23: alu_op = ALU_PKLL16;
      6'd24: alu_op = ALU_PKHH16;
      6'd25: alu_op = ALU_SRAR16;
      6'd26: alu_op = ALU_SRAR;
      6'd27: alu_op = ALU_BFEXT;
      6'd28: alu_op = ALU_BFEXTU;
      6'd29: alu_op = ALU_BFINS;
      6'd30: alu_op = ALU_ABS16;
      6'd31: alu_op = ALU_ABS8;
      6'd32: alu_op = ALU_ABS;
      6'd33: alu_op = ALU_CLS;
      6'd34: alu_op = ALU_CLS16;
      6'd35: alu_op = ALU_UNPKL8;
      6'd36: alu_op = ALU_UNPKH8;
      6'd37: alu_op = ALU_UNPKL8U;
      6'd38: alu_op = ALU_UNPKH8U;
      6'd39: alu_op = ALU_SWAP16;
      6'd40: alu_op = ALU_SLL16;
      6'd41: alu_op = ALU_SRA16;
      6'd42: alu_op = ALU_CLIP;
      6'd43: alu_op = ALU_CLIPU;
      6'd44: alu_op = ALU_QNT8;
      6'd45: alu_op = ALU_QNT16;
      6'd46: alu_op = ALU_CMPEQ;
      6'd47: alu_op = ALU_CMPNE;
      6'd48: alu_op = ALU_CMPLT;
      6'd49: alu_op = ALU_CMPGE;
      6'd50: alu_op = ALU_CMPLTU;
      6'd51: alu_op = ALU_CMPGEU;
      default: begin
        alu_op        = ALU_ADD;
        alu_code_ok_o = 1'b0;
      end
    endcase
  end

  od_mul_op_e mul_op;
  od_div_op_e div_op;

  always_comb begin
    unique case (mul_code_i)
      2'd0:    mul_op = MUL_MUL;
      2'd1:    mul_op = MUL_MULH;
      2'd2:    mul_op = MUL_MULHSU;
      default: mul_op = MUL_MULHU;
    endcase
    unique case (div_code_i)
      2'd0:    div_op = DIV_DIV;
      2'd1:    div_op = DIV_DIVU;
      2'd2:    div_op = DIV_REM;
      default: div_op = DIV_REMU;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Units under test
  // -----------------------------------------------------------------------------------------------
  od_alu #(
      .Cfg(OD_CFG_SENSOR_HUB)
  ) u_alu (
      .op_i    (alu_op),
      .a_i     (alu_a_i),
      .b_i     (alu_b_i),
      .result_o(alu_result_o),
      .cmp_o   (alu_cmp_o),
      .sat_o   (alu_sat_o)
  );

  od_mul #(
      .Cfg(OD_CFG_SENSOR_HUB)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (mul_valid_i),
      .op_i     (mul_op),
      .a_i      (mul_a_i),
      .b_i      (mul_b_i),
      .e1_adv_i (mul_e1_adv_i),
      .e2_adv_i (mul_e2_adv_i),
      .kill_e2_i(mul_kill_e2_i),
      .valid_o  (mul_valid_o),
      .result_o (mul_result_o)
  );

  od_div #(
      .Cfg(OD_CFG_SENSOR_HUB)
  ) u_div (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (div_start_i),
      .op_i    (div_op),
      .a_i     (div_a_i),
      .b_i     (div_b_i),
      .e1_adv_i(div_e1_adv_i),
      .cancel_i(div_cancel_i),
      .busy_o  (div_busy_o),
      .done_o  (div_done_o),
      .result_o(div_result_o)
  );

endmodule
