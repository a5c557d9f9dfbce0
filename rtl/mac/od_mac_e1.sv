// od_mac_e1: E1 datapath of the MAC unit (doc/mac.rst, E1).
// Function: decodes the request into the E2 controls and computes, in carry-save form, the value
// each accumulate lane adds to its accumulator operand in E2: the operand crossbar (straight, or
// crossed for MACXS), four od_mac_lane multiplier lanes (0: lo1 x lo2, 1: hi1 x hi2 with the byte
// products; 2: lo1 x hi2, 3: hi1 x lo2 for the complex MAC when Cfg.cmac_en), a 4:2 reduction per
// accumulate lane (lane 0: product sums, dot products, the real part; lane 1: the imaginary part),
// and the move rows of the accumulator writes. Per-lane product negation gives the complex and
// conjugate signs. No carry-propagate adder and no accumulator value are used here: the
// multipliers are alone in the stage. wr_mask_o: accumulators the request writes (before
// predication).
// Latency: combinational (E1); od_mac registers e2_o at e1_adv. Handshakes: none.
module od_mac_e1
  import od_pkg::*;
  import od_mac_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    input  od_mac_req_t               req_i,     // E1 request
    output od_mac_e2_t                e2_o,      // E1/E2 record
    output logic        [NUM_ACC-1:0] wr_mask_o  // accumulators written
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_mac_e1: illegal configuration");
  end
  if ((MAC_LANES != 2) || (MAC_LANE_W * MAC_LANES != XLEN) ||
      (MAC_MUL_LANES != 2 * MAC_LANES)) begin : g_check_lanes
    $error("od_mac_e1: built for two 16-bit halves, four multiplier lanes, two accumulate lanes");
  end

  localparam int unsigned AccGuardW = ACC_W - XLEN;  // guard bits above the 32-bit value

  // -----------------------------------------------------------------------------------------------
  // Operation classes
  // -----------------------------------------------------------------------------------------------
  logic is_dual;  // MACD, MSUD, MULD: lanes into acc[a], acc[a+1]
  logic is_sum;  // MACS, MSUS, MULS, MACXS: both lane products into acc[a]
  logic is_macl;  // MACL: lane 0 product into acc[a]
  logic is_dot;  // DOTSS, DOTUU, DOTSU
  logic is_move;  // ACCWL, ACCWH, ACCCLR, ACCMV
  logic is_cmplx;  // CMAC, CMSU, CMUL (Cfg.cmac_en)
  logic cx_sub;  // CMSU
  logic cx_conj;  // conjugate form x * conj(y): instruction bit [7], acc_d[0]
  logic neg;  // MSUD, MSUS
  logic crossed;  // MACXS operand crossbar
  logic xb_signed;  // rs1 bytes signed
  logic yb_signed;  // rs2 bytes signed

  always_comb begin : p_class
    is_dual   = 1'b0;
    is_sum    = 1'b0;
    is_macl   = 1'b0;
    is_dot    = 1'b0;
    is_move   = 1'b0;
    is_cmplx  = 1'b0;
    cx_sub    = 1'b0;
    neg       = 1'b0;
    crossed   = 1'b0;
    xb_signed = 1'b0;
    yb_signed = 1'b0;
    unique case (req_i.op)
      MOP_MACD, MOP_MULD:                          is_dual = 1'b1;
      MOP_MSUD: begin
        is_dual = 1'b1;
        neg     = 1'b1;
      end
      MOP_MACS, MOP_MULS:                          is_sum = 1'b1;
      MOP_MSUS: begin
        is_sum = 1'b1;
        neg    = 1'b1;
      end
      MOP_MACXS: begin
        is_sum  = 1'b1;
        crossed = 1'b1;
      end
      MOP_MACL:                                    is_macl = 1'b1;
      MOP_DOTSS: begin
        is_dot    = 1'b1;
        xb_signed = 1'b1;
        yb_signed = 1'b1;
      end
      MOP_DOTUU:                                   is_dot = 1'b1;
      MOP_DOTSU: begin
        is_dot    = 1'b1;
        xb_signed = 1'b1;
      end
      MOP_ACCWL, MOP_ACCWH, MOP_ACCCLR, MOP_ACCMV: is_move = 1'b1;
      MOP_CMAC, MOP_CMUL:                          is_cmplx = Cfg.cmac_en;
      MOP_CMSU: begin
        is_cmplx = Cfg.cmac_en;
        cx_sub   = 1'b1;
      end
      // extracts and accumulator reads use no E1 arithmetic
      MOP_EXTR, MOP_EXTRH, MOP_EXTRP, MOP_ACCRL, MOP_ACCRH: begin
      end
      default: begin
      end
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Multiplier lanes: operand crossbar, 16 x 16 products, byte-product sums (lanes 0 and 1).
  // Complex product signs (doc/isa.rst, Complex MAC), negated as a whole for CMSU:
  //   x * y:       R = P(lo1, lo2) - P(hi1, hi2)   I = P(lo1, hi2) + P(hi1, lo2)
  //   x * conj(y): R = P(lo1, lo2) + P(hi1, hi2)   I = P(hi1, lo2) - P(lo1, hi2)
  // -----------------------------------------------------------------------------------------------
  logic       [   MAC_LANE_W-1:0] lo1;
  logic       [   MAC_LANE_W-1:0] hi1;
  logic       [   MAC_LANE_W-1:0] lo2;
  logic       [   MAC_LANE_W-1:0] hi2;
  logic       [   MAC_LANE_W-1:0] lane_x   [MAC_MUL_LANES];
  logic       [   MAC_LANE_W-1:0] lane_y   [MAC_MUL_LANES];
  logic       [MAC_MUL_LANES-1:0] lane_neg;
  logic       [   MAC_LANE_W-1:0] lane_xb  [    MAC_LANES];
  logic       [   MAC_LANE_W-1:0] lane_yb  [    MAC_LANES];
  od_mac_cs_t [MAC_MUL_LANES-1:0] prod;
  logic       [MAC_MUL_LANES-1:0] prod_sat;
  od_mac_cs_t [    MAC_LANES-1:0] dot;

  assign cx_conj     = req_i.acc_d[0];
  assign lo1         = req_i.rs1[MAC_LANE_W-1:0];
  assign hi1         = req_i.rs1[XLEN-1:MAC_LANE_W];
  assign lo2         = req_i.rs2[MAC_LANE_W-1:0];
  assign hi2         = req_i.rs2[XLEN-1:MAC_LANE_W];
  assign lane_x[0]   = lo1;
  assign lane_y[0]   = crossed ? hi2 : lo2;
  assign lane_x[1]   = hi1;
  assign lane_y[1]   = crossed ? lo2 : hi2;
  assign lane_x[2]   = lo1;
  assign lane_y[2]   = hi2;
  assign lane_x[3]   = hi1;
  assign lane_y[3]   = lo2;
  assign lane_neg[0] = is_cmplx ? cx_sub : neg;
  assign lane_neg[1] = is_cmplx ? !(cx_sub ^ cx_conj) : neg;
  assign lane_neg[2] = cx_sub ^ cx_conj;
  assign lane_neg[3] = cx_sub;
  assign lane_xb[0]  = lo1;
  assign lane_yb[0]  = lo2;
  assign lane_xb[1]  = hi1;
  assign lane_yb[1]  = hi2;

  for (genvar k = 0; k < MAC_LANES; k++) begin : g_lane
    od_mac_lane #(
        .Cfg  (Cfg),
        .Bytes(1'b1)
    ) u_lane (
        .x_i        (lane_x[k]),
        .y_i        (lane_y[k]),
        .neg_i      (lane_neg[k]),
        .frac_i     (req_i.frac && !is_dot),
        .prod_o     (prod[k]),
        .prod_sat_o (prod_sat[k]),
        .xb_i       (lane_xb[k]),
        .yb_i       (lane_yb[k]),
        .xb_signed_i(xb_signed),
        .yb_signed_i(yb_signed),
        .dot_o      (dot[k])
    );
  end

  // Lanes 2 and 3 serve only the complex MAC; without Cfg.cmac_en they are not built.
  if (Cfg.cmac_en) begin : g_cmplx
    for (genvar k = MAC_LANES; k < MAC_MUL_LANES; k++) begin : g_cx_lane
      /* verilator lint_off PINCONNECTEMPTY */
      od_mac_lane #(
          .Cfg  (Cfg),
          .Bytes(1'b0)
      ) u_lane (
          .x_i        (lane_x[k]),
          .y_i        (lane_y[k]),
          .neg_i      (lane_neg[k]),
          .frac_i     (req_i.frac),
          .prod_o     (prod[k]),
          .prod_sat_o (prod_sat[k]),
          .xb_i       ('0),
          .yb_i       ('0),
          .xb_signed_i(1'b0),
          .yb_signed_i(1'b0),
          .dot_o      ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  end else begin : g_no_cmplx
    assign prod[MAC_MUL_LANES-1:MAC_LANES]     = '0;
    assign prod_sat[MAC_MUL_LANES-1:MAC_LANES] = '0;
  end

  // -----------------------------------------------------------------------------------------------
  // Accumulate lane 0: 4:2 reduction of term A (lane-0 product or byte sum) and term B (lane-1
  // product for the summed operations and the real part, lane-1 byte sum for the dot products,
  // else zero); moves replace it. Accumulate lane 1: the lane-1 product (dual operations) or the
  // 4:2 reduction of lanes 2 and 3 (the imaginary part).
  // -----------------------------------------------------------------------------------------------
  od_mac_cs_t term_a;
  od_mac_cs_t term_b;
  od_mac_cs_t lane0_sum;
  od_mac_cs_t lane1_sum;
  od_mac_cs_t move_row;

  always_comb begin : p_terms
    term_a = is_dot ? dot[0] : prod[0];
    if (is_dot) begin
      term_b = dot[1];
    end else if (is_sum || is_cmplx) begin
      term_b = prod[1];
    end else begin
      term_b = '0;
    end
  end

  assign lane0_sum = csa42(term_a, term_b);
  assign lane1_sum = csa42(prod[2], prod[3]);

  always_comb begin : p_move
    move_row = '0;
    if (req_i.op == MOP_ACCWL) begin
      move_row.sum = mac_sum_t'($signed(req_i.rs1));
    end else if (req_i.op == MOP_ACCWH) begin
      move_row.sum = mac_sum_t'($signed({req_i.rs1[AccGuardW-1:0], {XLEN{1'b0}}}));
    end
  end

  // -----------------------------------------------------------------------------------------------
  // E1/E2 record
  // -----------------------------------------------------------------------------------------------
  always_comb begin : p_record
    e2_o.rows[0] = is_move ? move_row : lane0_sum;
    e2_o.rows[1] = is_cmplx ? lane1_sum : prod[1];
    // product saturations used by each lane's result
    e2_o.vpre[0] = (is_dual || is_macl) ? prod_sat[0] :
        ((is_sum || is_cmplx) && (prod_sat[0] || prod_sat[1]));
    e2_o.vpre[1] = (is_dual && prod_sat[1]) || (is_cmplx && (prod_sat[2] || prod_sat[3]));
    if (req_i.op inside {MOP_MULD, MOP_MULS, MOP_CMUL, MOP_ACCWL, MOP_ACCCLR}) begin
      e2_o.opnd = OPND_ZERO;
    end else if (req_i.op == MOP_ACCWH) begin
      e2_o.opnd = OPND_LOW;
    end else begin
      e2_o.opnd = OPND_FULL;
    end
    if (req_i.op inside {MOP_EXTR, MOP_EXTRH, MOP_EXTRP, MOP_ACCRL, MOP_ACCRH, MOP_ACCMV}) begin
      e2_o.src = req_i.acc_s;
    end else if (is_cmplx) begin
      e2_o.src = {req_i.acc_d[1], 1'b0};
    end else begin
      e2_o.src = req_i.acc_d;
    end
    // a complex MAC writes the pair {p, 0}, {p, 1}: bit [7] of acc_d is its conjugate bit
    e2_o.dst   = is_cmplx ? {req_i.acc_d[1], 1'b0} : req_i.acc_d;
    e2_o.we[0] = is_dual || is_sum || is_macl || is_dot || is_move || is_cmplx;
    e2_o.we[1] = is_dual || is_cmplx;
    if (req_i.op == MOP_EXTR) begin
      e2_o.res = RES_EXTR;
    end else if (req_i.op == MOP_EXTRH) begin
      e2_o.res = RES_EXTRH;
    end else if (req_i.op == MOP_EXTRP) begin
      e2_o.res = RES_EXTRP;
    end else if (req_i.op == MOP_ACCRL) begin
      e2_o.res = RES_ACCRL;
    end else if (req_i.op == MOP_ACCRH) begin
      e2_o.res = RES_ACCRH;
    end else begin
      e2_o.res = RES_NONE;
    end
    e2_o.sh  = req_i.sh;
    e2_o.rnd = req_i.rnd;
    e2_o.sat = req_i.sat;
  end

  always_comb begin : p_wr_mask
    wr_mask_o = '0;
    if (req_i.valid && e2_o.we[0]) begin
      wr_mask_o[e2_o.dst] = 1'b1;
    end
    if (req_i.valid && e2_o.we[1]) begin
      wr_mask_o[e2_o.dst|2'd1] = 1'b1;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions (combinational unit: deferred immediate assertions on the settled values)
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // P(x, y) of the instruction-set page, modulo 2^MAC_SUM_W (simulation only)
  function automatic mac_sum_t ref_p(logic [MAC_LANE_W-1:0] x, logic [MAC_LANE_W-1:0] y,
                                     logic frac);
    logic signed [MAC_SUM_W-1:0] xs;
    logic signed [MAC_SUM_W-1:0] ys;
    xs = MAC_SUM_W'($signed(x));
    ys = MAC_SUM_W'($signed(y));
    if (frac && (x == 16'h8000) && (y == 16'h8000)) begin
      return mac_sum_t'(32'h7FFF_FFFF);
    end
    return frac ? $unsigned((xs * ys) <<< 1) : $unsigned(xs * ys);
  endfunction

  // sum of the four byte products, bytes signed or unsigned per operand
  function automatic mac_sum_t ref_dot(word_t a, word_t b, logic as, logic bs);
    mac_sum_t d;
    d = '0;
    for (int unsigned j = 0; j < 4; j++) begin
      logic signed [MAC_SUM_W-1:0] x;
      logic signed [MAC_SUM_W-1:0] y;
      x = MAC_SUM_W'($signed({as & a[8*j+7], a[8*j+:8]}));
      y = MAC_SUM_W'($signed({bs & b[8*j+7], b[8*j+:8]}));
      d = d + $unsigned(x * y);
    end
    return d;
  endfunction

  mac_sum_t ref_lane0;  // value lane 0 adds to its accumulator operand
  mac_sum_t ref_re;  // complex product x * y or x * conj(y), real and imaginary parts
  mac_sum_t ref_im;

  always_comb begin
    if (req_i.acc_d[0]) begin
      ref_re = ref_p(lo1, lo2, req_i.frac) + ref_p(hi1, hi2, req_i.frac);
      ref_im = ref_p(hi1, lo2, req_i.frac) - ref_p(lo1, hi2, req_i.frac);
    end else begin
      ref_re = ref_p(lo1, lo2, req_i.frac) - ref_p(hi1, hi2, req_i.frac);
      ref_im = ref_p(lo1, hi2, req_i.frac) + ref_p(hi1, lo2, req_i.frac);
    end
    if (req_i.op == MOP_CMSU) begin
      ref_re = -ref_re;
      ref_im = -ref_im;
    end
  end

  always_comb begin
    ref_lane0 = '0;
    unique case (req_i.op)
      MOP_MACD, MOP_MULD, MOP_MACL: ref_lane0 = ref_p(lo1, lo2, req_i.frac);
      MOP_MSUD: ref_lane0 = -ref_p(lo1, lo2, req_i.frac);
      MOP_MACS, MOP_MULS: ref_lane0 = ref_p(lo1, lo2, req_i.frac) + ref_p(hi1, hi2, req_i.frac);
      MOP_MSUS: ref_lane0 = -(ref_p(lo1, lo2, req_i.frac) + ref_p(hi1, hi2, req_i.frac));
      MOP_MACXS: ref_lane0 = ref_p(lo1, hi2, req_i.frac) + ref_p(hi1, lo2, req_i.frac);
      MOP_DOTSS: ref_lane0 = ref_dot(req_i.rs1, req_i.rs2, 1'b1, 1'b1);
      MOP_DOTUU: ref_lane0 = ref_dot(req_i.rs1, req_i.rs2, 1'b0, 1'b0);
      MOP_DOTSU: ref_lane0 = ref_dot(req_i.rs1, req_i.rs2, 1'b1, 1'b0);
      MOP_ACCWL: ref_lane0 = mac_sum_t'($signed(req_i.rs1));
      MOP_CMAC, MOP_CMSU, MOP_CMUL: ref_lane0 = ref_re;
      // extracts and the other moves: lane 0 is not used or adds zero
      default: ref_lane0 = e2_o.rows[0].sum + e2_o.rows[0].carry;
    endcase
  end

  always_comb begin
    a_mac_e1_class :
    assert final ($isunknown(
        req_i.op
    ) || $onehot0(
        {is_dual, is_sum, is_macl, is_dot, is_move, is_cmplx}
    ))
    else $error("od_mac_e1: operation in more than one class");
    a_mac_e1_lane_we :
    assert final ($isunknown(req_i.op) || !e2_o.we[1] || e2_o.we[0])
    else $error("od_mac_e1: lane 1 writes without lane 0");
    a_mac_e1_lane0 :
    assert final ($isunknown(
        {req_i.op, req_i.frac, req_i.rs1, req_i.rs2}
    ) || ((e2_o.rows[0].sum + e2_o.rows[0].carry) == ref_lane0))
    else $error("od_mac_e1: lane-0 sum differs from the operation's product sum");
    a_mac_e1_cmplx_im :
    assert final ($isunknown(
        {req_i.op, req_i.frac, req_i.acc_d, req_i.rs1, req_i.rs2}
    ) || !is_cmplx || ((e2_o.rows[1].sum + e2_o.rows[1].carry) == ref_im))
    else $error("od_mac_e1: lane-1 sum differs from the complex imaginary part");
  end
`endif

endmodule
