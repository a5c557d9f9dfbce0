// od_agu_upd: pointer update upd(a, s) of one address register, and the linear sum a + s.
// Function: computes in parallel the candidates n = a + s, n - l, n + l and the reverse-carry
// sum rev(rev(a) + rev(s)), and the compares n >= b + l and n >= b on the wrapped 32-bit n,
// each as one carry-save stage and one carry-propagate adder. sel_o is the one-hot choice of
// the update rule (bit-reversed, else the single modulo correction, which for l = 0 adds or
// subtracts zero and so gives the linear sum); the caller muxes cand_o with it and decodes regions
// of the candidates in parallel. The end value e = b + l comes precomputed from the register file.
// Latency: combinational (one CSA level and one 34-bit adder deep).
module od_agu_upd
  import od_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // Operands (forwarded values)
    input  word_t       a_i,     // pointer value
    input  word_t       s_i,     // signed step (modifier, scaled offset or index)
    input  word_t       b_i,     // modulo base
    input  word_t       l_i,     // modulo length
    input  word_t       e_i,     // precomputed end b + l (modulo 2^32)
    input  logic        brev_i,  // bit-reversed update enabled for this register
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

  // Candidate positions (shared with od_agu)
  localparam int unsigned UPD_N = 0;  // n = a + s
  localparam int unsigned UPD_NML = 1;  // n - l
  localparam int unsigned UPD_NPL = 2;  // n + l
  localparam int unsigned UPD_BREV = 3;  // reverse-carry a +r s

  // -----------------------------------------------------------------------------------------------
  // Three-operand sum x + y + z + cin as one 3:2 carry-save level and one 34-bit adder
  // -----------------------------------------------------------------------------------------------
  function automatic logic [33:0] add3(word_t x, word_t y, word_t z, logic cin);
    logic [33:0] sv;
    logic [33:0] cv;
    sv = {2'b00, x ^ y ^ z};
    cv = {1'b0, (x & y) | (x & z) | (y & z), cin};
    return sv + cv;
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
  logic  [XLEN:0] n_full;  // a + s with its carry
  // Only the low 32 bits of the correction sums form the wrapped result; only the two top bits
  // of the compare sums are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [  33:0] y_end;  // a + s + (2^32 - e)
  logic  [  33:0] y_base;  // a + s + (2^32 - b)
  logic  [  33:0] nml_full;  // a + s - l (low 32 bits used)
  logic  [  33:0] npl_full;  // a + s + l (low 32 bits used)
  /* verilator lint_on UNUSEDSIGNAL */
  word_t          brev_sum;  // reverse-carry sum
  logic           carry;  // carry out of a + s: the wrapped n is a + s - 2^32
  logic           ge_end;  // n >= e (unsigned, on the wrapped n)
  logic           ge_base;  // n >= b

  assign n_full           = {1'b0, a_i} + {1'b0, s_i};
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

  assign step_neg        = s_i[XLEN-1];
  assign wrap_dn         = ~brev_i & ~step_neg & ge_end;
  assign wrap_up         = ~brev_i & step_neg & ~ge_base;

  assign sel_o[UPD_BREV] = brev_i;
  assign sel_o[UPD_NML]  = wrap_dn;
  assign sel_o[UPD_NPL]  = wrap_up;
  assign sel_o[UPD_N]    = ~brev_i & ~wrap_dn & ~wrap_up;

endmodule
