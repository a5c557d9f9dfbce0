// od_agu_upd: pointer update upd(a, s + Bias) of one address register, and the linear sum.
// Function: computes in parallel the candidates n = a + s + Bias, n - l, n + l and (Bias 0) the
// reverse-carry sum rev(rev(a) + rev(s)), and the compares n >= b + l and n >= b on the wrapped
// 32-bit n, each as one carry-save stage (and for Bias 2 one half-adder row that adds the
// constant) and one carry-propagate adder. Bias 2 gives the upper-halfword address of a 32-bit
// load in parallel with the access address. sel_o is the one-hot choice of
// the update rule (bit-reversed, else the single modulo correction, which for l = 0 adds or
// subtracts zero and so gives the linear sum); the caller muxes cand_o with it and decodes regions
// of the candidates in parallel. The end value e = b + l comes precomputed from the register file.
// Latency: combinational (one CSA level, with Bias one half-adder row, and one 34-bit adder).
module od_agu_upd
  import od_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg  = od_pkg::OD_CFG_NPU_CONTROL,
    parameter int unsigned     Bias = 0                            // constant added to the step
) (
    // Operands (forwarded values)
    input  word_t       a_i,     // pointer value
    input  word_t       s_i,     // signed step (modifier, scaled offset or index)
    input  word_t       b_i,     // modulo base
    input  word_t       l_i,     // modulo length
    input  word_t       e_i,     // precomputed end b + l (modulo 2^32)
    input  logic        brev_i,  // bit-reversed update enabled (Bias 0 only)
    // Candidates and rule select
    output word_t [3:0] cand_o,  // candidates, indexed by the UPD_* positions below
    output logic  [3:0] sel_o    // one-hot: which candidate is upd(a, s)
);


  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_agu_upd: illegal configuration");
  end
  if ((Bias != 0) && (Bias != 2)) begin : g_check_bias
    $error("od_agu_upd: Bias is 0 or 2");
  end

  // Candidate positions (shared with od_agu)
  localparam int unsigned UPD_N = 0;  // n = a + s
  localparam int unsigned UPD_NML = 1;  // n - l
  localparam int unsigned UPD_NPL = 2;  // n + l
  localparam int unsigned UPD_BREV = 3;  // reverse-carry a +r s

  localparam logic [33:0] BiasV = 34'(Bias);

  // -----------------------------------------------------------------------------------------------
  // Sum x + y + z + cin + Bias as one 3:2 carry-save level, for Bias 2 a half-adder row with the
  // constant, and one 34-bit adder
  // -----------------------------------------------------------------------------------------------
  function automatic logic [33:0] add3(word_t x, word_t y, word_t z, logic cin);
    logic [33:0] sv;
    logic [33:0] cv;
    logic [33:0] sb;
    logic [33:0] cb;
    sv = {2'b00, x ^ y ^ z};
    cv = {1'b0, (x & y) | (x & z) | (y & z), cin};
    if (Bias == 0) begin
      sb = sv;
      cb = cv;
    end else begin
      sb = sv ^ cv ^ BiasV;
      cb = ((sv & cv) | (sv & BiasV) | (cv & BiasV)) << 1;
    end
    return sb + cb;
  endfunction

  function automatic word_t bit_rev(word_t x);
    word_t r;
    for (int unsigned i = 0; i < XLEN; i++) begin
      r[i] = x[XLEN-1-i];
    end
    return r;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Parallel sums
  // -----------------------------------------------------------------------------------------------
  logic  [XLEN:0] n_full;  // a + s + Bias with its carry
  // Only the low 32 bits of the correction sums form the wrapped result; only the two top bits
  // of the compare sums are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [  33:0] n_sum;  // a + s + Bias (bit 33 always 0)
  logic  [  33:0] y_end;  // a + s + (2^32 - e)
  logic  [  33:0] y_base;  // a + s + (2^32 - b)
  logic  [  33:0] nml_full;  // a + s - l (low 32 bits used)
  logic  [  33:0] npl_full;  // a + s + l (low 32 bits used)
  /* verilator lint_on UNUSEDSIGNAL */
  word_t          brev_sum;  // reverse-carry sum
  logic           carry;  // carry out of a + s: the wrapped n is a + s - 2^32
  logic           ge_end;  // n >= e (unsigned, on the wrapped n)
  logic           ge_base;  // n >= b

  // The plain sum for Bias 0 (no carry-save row on the linear address); with the constant row
  // for Bias 2
  if (Bias == 0) begin : g_n_plain
    assign n_sum = {2'b00, a_i} + {2'b00, s_i};
  end else begin : g_n_bias
    assign n_sum = add3(a_i, s_i, '0, 1'b0);
  end
  assign n_full           = n_sum[XLEN:0];
  assign y_end            = add3(a_i, s_i, ~e_i, 1'b1);
  assign y_base           = add3(a_i, s_i, ~b_i, 1'b1);
  assign nml_full         = add3(a_i, s_i, ~l_i, 1'b1);
  assign npl_full         = add3(a_i, s_i, l_i, 1'b0);
  assign brev_sum         = bit_rev(bit_rev(a_i) + bit_rev(s_i));
  assign carry            = n_full[XLEN];

  // With u = n + 2^32 - e (1 <= u < 2^33), n >= e exactly when u[32] is set. The sum above is
  // carry * 2^32 + u, so u[32] is bit 32 of the sum without carry and bit 33 with carry.
  assign ge_end           = carry ? y_end[33] : y_end[32];
  assign ge_base          = carry ? y_base[33] : y_base[32];

  assign cand_o[UPD_N]    = n_full[XLEN-1:0];
  assign cand_o[UPD_NML]  = nml_full[XLEN-1:0];
  assign cand_o[UPD_NPL]  = npl_full[XLEN-1:0];
  assign cand_o[UPD_BREV] = brev_sum;

  // -----------------------------------------------------------------------------------------------
  // Rule select: bit-reversed, else one correction toward the buffer. With l = 0 (linear) the
  // corrections n - 0 and n + 0 equal n, so no separate test of l is needed.
  // -----------------------------------------------------------------------------------------------
  logic step_neg;  // s < 0
  logic wrap_dn;  // s >= 0 and n >= b + l: subtract l
  logic wrap_up;  // s < 0 and n < b: add l

  // The step is s + Bias: for Bias 2 negative unless s is -1 or -2 (no add on this path)
  if (Bias == 0) begin : g_sign
    assign step_neg = s_i[XLEN-1];
  end else begin : g_sign_bias
    assign step_neg = s_i[XLEN-1] & ~(&s_i[XLEN-1:1]);
  end
  assign wrap_dn         = ~brev_i & ~step_neg & ge_end;
  assign wrap_up         = ~brev_i & step_neg & ~ge_base;

  assign sel_o[UPD_BREV] = brev_i;
  assign sel_o[UPD_NML]  = wrap_dn;
  assign sel_o[UPD_NPL]  = wrap_up;
  assign sel_o[UPD_N]    = ~brev_i & ~wrap_dn & ~wrap_up;

endmodule
