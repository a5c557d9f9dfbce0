// od_mul: two-stage 32 x 32 multiplier for MUL, MULH, MULHSU and MULHU (slot 1).
// Function: E1 extends both operands to 33 bits (signed or unsigned per operation), recodes the
// multiplier radix-4 Booth (17 digits) and reduces the 17 partial products, the negation row and
// the sign-extension constant row to a sum row and a carry row with the carry-save tree od_csa_tree
// (six levels of 3:2 compressors). E2 adds the two rows (one 64-bit carry-propagate add) and
// selects the low or high word.
// Latency: two cycles, fully pipelined. The E1 rows are captured when e1_adv_i and valid_i
// (enable-driven datapath registers that hold while E2 is held); result_o is combinational from
// them during E2 and is registered into W by od_core. valid_o marks an E2 multiply.
module od_mul
  import od_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    input  logic       clk_i,      // clock
    input  logic       rst_ni,     // asynchronous reset, active low
    // E1 operation (slot 1, operands after forwarding)
    input  logic       valid_i,    // E1 holds a multiply (masked with kill_e1 by od_core)
    input  od_mul_op_e op_i,       // operation
    input  word_t      a_i,        // rs1 value
    input  word_t      b_i,        // rs2 value
    // Pipeline control
    input  logic       e1_adv_i,   // E1 moves to E2 at the end of this cycle
    input  logic       e2_adv_i,   // E2 moves to W at the end of this cycle
    input  logic       kill_e2_i,  // E2 is discarded at the end of this cycle
    // E2 result
    output logic       valid_o,    // E2 holds a multiply
    output word_t      result_o    // low or high word of the product
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_mul: illegal configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // Geometry
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned OpW = XLEN + 1;  // operands extended to 33 bits
  localparam int unsigned Digits = (OpW + 1) / 2;  // radix-4 Booth digits: 17
  localparam int unsigned PpW = OpW + 1;  // partial product width: 34 (2A fits)
  localparam int unsigned ProdW = 2 * XLEN;  // product bits kept: 64
  localparam int unsigned Rows = Digits + 2;  // partial products, negation, constant

  // -----------------------------------------------------------------------------------------------
  // Operand extension: MULHSU and MULHU take rs2 unsigned, MULHU also rs1
  // -----------------------------------------------------------------------------------------------
  logic              a_signed;
  logic              b_signed;
  logic [   OpW-1:0] a_ext;
  logic [2*Digits:0] b_ext;  // bit 0 is the implicit 0 below the multiplier

  always_comb begin
    unique case (op_i)
      MUL_MULHSU: begin
        a_signed = 1'b1;
        b_signed = 1'b0;
      end
      MUL_MULHU: begin
        a_signed = 1'b0;
        b_signed = 1'b0;
      end
      default: begin
        a_signed = 1'b1;
        b_signed = 1'b1;
      end
    endcase
  end

  assign a_ext = {a_signed & a_i[XLEN-1], a_i};
  assign b_ext = {{(2 * Digits - XLEN) {b_signed & b_i[XLEN-1]}}, b_i, 1'b0};

  // -----------------------------------------------------------------------------------------------
  // Booth digits and partial products. Digit i from b_ext[2i+2:2i] in {-2..2}. Row i is the
  // 34-bit two's-complement selection (one's complement when negative) with its sign bit
  // flipped, placed at bit 2i; the flipped sign bits are compensated by the constant row and the
  // +1 of negative digits is collected in the negation row.
  // -----------------------------------------------------------------------------------------------
  // Sum over the rows of -2^(PpW-1+2i) modulo 2^ProdW: the value the sign-bit flips added
  function automatic logic [ProdW-1:0] sext_const();
    logic [ProdW-1:0] c;
    c = '0;
    for (int unsigned i = 0; i < Digits; i++) begin
      c = c - (ProdW'(1) << (PpW - 1 + 2 * i));
    end
    return c;
  endfunction

  localparam logic [ProdW-1:0] SextConst = sext_const();

  logic [Rows-1:0][ProdW-1:0] pp;

  always_comb begin
    logic [ProdW-1:0] neg_row;
    neg_row = '0;
    for (int unsigned i = 0; i < Digits; i++) begin
      logic [    2:0] dig;
      logic           one;
      logic           two;
      logic           neg;
      logic [PpW-1:0] mag;
      logic [PpW-1:0] row;
      dig = b_ext[2*i+:3];
      one = dig[0] ^ dig[1];
      two = (dig == 3'b011) | (dig == 3'b100);
      neg = dig[2];
      if (one) begin
        mag = {a_ext[OpW-1], a_ext};
      end else if (two) begin
        mag = {a_ext, 1'b0};
      end else begin
        mag = '0;
      end
      row          = neg ? ~mag : mag;
      row[PpW-1]   = ~row[PpW-1];
      pp[i]        = {{(ProdW - PpW) {1'b0}}, row} << (2 * i);
      neg_row[2*i] = neg;
    end
    pp[Digits]   = neg_row;
    pp[Digits+1] = SextConst;
  end

  // -----------------------------------------------------------------------------------------------
  // Carry-save reduction of the 19 rows to a sum and a carry row (od_csa_tree: six levels of 3:2
  // compressors); the rows add up modulo 2^ProdW
  // -----------------------------------------------------------------------------------------------
  logic [ProdW-1:0] tree_sum;
  logic [ProdW-1:0] tree_carry;

  od_csa_tree #(
      .Rows (Rows),
      .Width(ProdW)
  ) u_tree (
      .rows_i (pp),
      .sum_o  (tree_sum),
      .carry_o(tree_carry)
  );

  // -----------------------------------------------------------------------------------------------
  // E1/E2 registers: datapath with enable, valid bit reset
  // -----------------------------------------------------------------------------------------------
  logic             capture;
  logic [ProdW-1:0] sum_q;
  logic [ProdW-1:0] carry_q;
  logic             high_q;  // select the high word
  logic             valid_q;
  logic             valid_d;

  assign capture = e1_adv_i & valid_i;

  always_ff @(posedge clk_i) begin
    if (capture) begin
      sum_q   <= tree_sum;
      carry_q <= tree_carry;
      high_q  <= (op_i != MUL_MUL);
    end
  end

  always_comb begin
    if (kill_e2_i) begin
      valid_d = 1'b0;
    end else if (e1_adv_i) begin
      valid_d = valid_i;
    end else if (e2_adv_i) begin
      valid_d = 1'b0;
    end else begin
      valid_d = valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // E2: final carry-propagate add and word select
  // -----------------------------------------------------------------------------------------------
  logic [ProdW-1:0] prod;

  assign prod     = sum_q + carry_q;
  assign result_o = high_q ? prod[ProdW-1:XLEN] : prod[XLEN-1:0];
  assign valid_o  = valid_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // E1 and E2 advance in lockstep: E1 cannot move while E2 is held.
  a_mul_lockstep :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (e1_adv_i && valid_q && !kill_e2_i) |-> e2_adv_i
  )
  else $error("od_mul: E1 advanced into an occupied E2");

  // The E2 product is the product of the captured operands (checked against the behavioural
  // multiply; simulation only).
  logic [ProdW-1:0] ref_q;
  always_ff @(posedge clk_i) begin
    if (capture) begin
      ref_q <=
          ProdW'($signed({a_signed & a_i[XLEN-1], a_i}) * $signed({b_signed & b_i[XLEN-1], b_i}));
    end
  end
  a_mul_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> (prod == ref_q))
  else $error("od_mul: carry-save product differs from the operands' product");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
