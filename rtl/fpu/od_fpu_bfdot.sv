// od_fpu_bfdot: BFDOT datapath, fd + a.hi * b.hi + a.lo * b.lo exact to one rounding (doc/fpu.rst,
// BF16 operations). E1: two exact 8 x 8 products, the top exponents of the three terms, their
// order, the mode (normal, far_m, floor, tiny) and the clamped right shift of each term into
// the 76-bit window of the multiply-add, selected from distances formed in parallel. E2: the
// shifts (field top at bit 73 of the reference, one out bit per term), the alternative window
// (C alone, or A alone in far mode) and the decremented field of A, then the 3:2 compressor
// with the inversions' carry-ins, compound adder, magnitude, zero detects. W: the window for
// od_fpu_round selected from registered values.
// Latency: E1 computation registered into E2 at ld_e2_i, E2 results into W at ld_w_i; w_rec_o
// is combinational from the W register (one multiplexer in front of the normalizer).
// Handshakes: none; the load enables come from od_fpu (BFDOT only). Clock gating: od_clk_gate
// on both records with the FMA's registered clock enables.
module od_fpu_bfdot
  import od_pkg::*;
  import od_fpu_pkg::*;
(
    // Clock and scan
    input  logic            clk_i,      // clock
    // datapath only: the reset disables the assertions after power-up and is not used otherwise
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            rst_ni,     // asynchronous reset, active low
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            test_en_i,  // scan enable: clock gates on
    // Stage loads
    input  logic            ld_e2_i,    // E1 moves to E2 with a BFDOT
    input  logic            ld_w_i,     // E2 moves to W with a BFDOT
    input  logic            cg_e2_i,    // E2 clock enable: registered superset of ld_e2_i
    input  logic            cg_w_i,     // W clock enable: registered superset of ld_w_i
    // E1 operands
    input  word_t           a_i,        // x[rs1]: packed BF16 {hi, lo}
    input  word_t           b_i,        // x[rs2]: packed BF16 {hi, lo}
    // the addend's class: sign, effective exponent, significand and zero bit are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  od_fpu_class_t   c_i,        // class of f[rd]
    /* verilator lint_on UNUSEDSIGNAL */
    input  od_fpu_rm_e      rm_i,       // rounding mode
    // W record
    output od_fpu_win_rec_t w_rec_o     // window of the W instruction for od_fpu_round
);

  // -----------------------------------------------------------------------------------------------
  // Geometry (doc/fpu.rst): field top of the reference at window bit 73; term order C, P, Q
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned NumT = 3;  // terms: 0 = c (fd), 1 = p1 (hi * hi), 2 = p2 (lo * lo)
  localparam int unsigned TC = 0;
  localparam int unsigned TP = 1;
  localparam int unsigned TQ = 2;
  localparam int unsigned FieldW = FP_MANT_W;  // 24-bit field; products sit in its top 16 bits
  localparam int unsigned BfMantW = 8;
  localparam int unsigned ProdW = 2 * BfMantW;
  localparam int unsigned ProdLsb = FieldW - ProdW;  // field bit of a product's bit 0
  localparam int unsigned TopBit = 73;  // window bit of the reference's field top
  localparam int unsigned ShClamp = 74;  // a shift of 74 already moves any field below bit 0
  localparam int unsigned ShW = 7;
  localparam int unsigned OutOff = FPU_WIN_W - 2 - FieldW;  // window bits below a field at shift 0
  localparam int unsigned SumW = FPU_WIN_W + 1;  // signed sum: bit 76 is the sign
  localparam int unsigned QW = 11;  // signed top exponents and their differences
  localparam int unsigned FarDist = 49;  // far mode from this distance of A and B
  localparam int unsigned TinyDist = 56;  // tiny mode beyond this floor shift of A
  localparam int unsigned SubstQ = 50;  // C-alone substitution from this top exponent of A
  localparam int unsigned SmallLsb = 30;  // the sum is small when bits [75:30] are zero
  localparam int signed FloorQ = -1;  // floor reference: the normalizer's limit is then 0

  if ((OutOff + FieldW) != ShClamp || (TopBit + 1) != ShClamp) begin : g_check_geom
    $error("od_fpu_bfdot: the field top must sit at window bit 73");
  end
  if ((1 << ShW) <= ShClamp) begin : g_check_sh
    $error("od_fpu_bfdot: the shift amount must hold the clamp value");
  end

  typedef logic signed [QW-1:0] q_t;
  typedef logic [FieldW-1:0] field_t;
  typedef logic [SumW-1:0] sum_t;

  // a distance to the reference: its sign and its shift clamped into [0, 74]
  typedef struct packed {
    logic           neg;
    logic [ShW-1:0] sh;
  } dist_t;

  // E1/E2 record: the term fields unshifted, with the shifts and the order and mode bits
  typedef struct packed {
    field_t                   fld_c;    // field of c
    logic [1:0][ProdW-1:0]    prod;     // products (index 0 = lo * lo, 1 = hi * hi)
    logic [NumT-1:0][ShW-1:0] sh;       // shift of each term to the reference
    logic [NumT-1:0]          excl;     // term left out (zero, or above the reference)
    logic [NumT-1:0]          inv;      // term inverted (sign differs from the reference)
    logic [NumT-1:0]          is_a;     // one-hot: term A
    logic [NumT-1:0]          is_alt;   // one-hot: term of the alternative window
    logic [ShW-1:0]           alt_sh;   // its shift to the floor reference
    q_t                       q_a;      // top exponent of A
    q_t                       alt_ref;  // reference of the alternative window: max(Q, F)
    logic                     sref;     // sign of the reference term
    logic                     sa;       // sign of A
    logic                     salt;     // sign of the alternative window's term
    logic                     far_m;
    logic                     floor_m;
    logic                     tiny;
    od_fpu_rm_e               rm;
  } e2_rec_t;

  // E2/W record
  typedef struct packed {
    fpu_win_t   mag;        // magnitude of the sum
    logic       neg;        // the sum is negative (relative to the reference sign)
    logic       out;
    logic       mag_zero;   // magnitude 0
    logic       mag_small;  // bits [75:30] of the magnitude 0
    logic       sref;
    logic       sa;
    logic       salt;
    logic       far_m;
    logic       tiny;
    logic       subst_ok;
    fpu_win_t   alt;
    logic       alt_out;
    field_t     adec;
    fpu_exp_t   eb_main;
    fpu_lim_t   lim_main;
    fpu_exp_t   eb_alt;
    fpu_lim_t   lim_alt;
    od_fpu_rm_e rm;
  } w_rec_t;

  // -----------------------------------------------------------------------------------------------
  // Helpers
  // -----------------------------------------------------------------------------------------------
  // window bits of a field shifted right by sh (top at bit 73 for shift 0; the bits that leave
  // bit 0 are below_win's)
  function automatic fpu_win_t place_win(field_t f, logic [ShW-1:0] sh);
    fpu_win_t x;
    x = {2'b00, f, {OutOff{1'b0}}};
    return x >> sh;
  endfunction

  // the OR of the field bits that the same shift moves below bit 0: bit i leaves the window
  // when sh > 50 + i, a decode of the shift beside the shifter rather than behind it
  function automatic logic below_win(field_t f, logic [ShW-1:0] sh);
    field_t m;
    for (int unsigned i = 0; i < FieldW; i++) begin
      m[i] = (sh > ShW'(OutOff + i));
    end
    return |(f & m);
  endfunction

  // a signed distance: its sign and its shift clamped into [0, 74]
  function automatic dist_t dist_of(q_t d);
    dist_t r;
    r.neg = d[QW-1];
    if (d[QW-1]) begin
      r.sh = '0;
    end else if (d > q_t'(ShClamp)) begin
      r.sh = ShW'(ShClamp);
    end else begin
      r.sh = d[ShW-1:0];
    end
    return r;
  endfunction

  // exponent of window bit 0 and the left-shift limit for a reference top exponent q >= -1
  function automatic fpu_exp_t ref_eb(q_t qr);
    return fpu_exp_t'(qr - q_t'(TopBit));
  endfunction

  function automatic fpu_lim_t ref_lim(q_t qr);
    q_t l;
    l = qr + q_t'(1);
    return (l > q_t'({FPU_LIM_W{1'b1}})) ? '1 : l[FPU_LIM_W-1:0];
  endfunction

  // significand and effective exponent of a BF16 value without its sign bit
  function automatic logic [BfMantW-1:0] bf_mant(logic [14:0] x);
    return {x[14:7] != 8'h00, x[6:0]};
  endfunction

  function automatic q_t bf_exp(logic [7:0] e);
    return (e == 8'h00) ? q_t'(1) : q_t'({3'b000, e});
  endfunction

  // -----------------------------------------------------------------------------------------------
  // E1: products (8 x 8 AND array, carry-save tree, 16-bit adder)
  // -----------------------------------------------------------------------------------------------
  logic [1:0][BfMantW-1:0] ma;  // index 0 = lo, 1 = hi
  logic [1:0][BfMantW-1:0] mb;
  logic [1:0][  ProdW-1:0] prod;
  q_t   [1:0]              ea;
  q_t   [1:0]              eb;

  for (genvar k = 0; k < 2; k++) begin : g_prod
    logic [BfMantW-1:0][ProdW-1:0] pp;
    logic [  ProdW-1:0]            ps;
    logic [  ProdW-1:0]            pc;

    assign ma[k] = bf_mant(a_i[16*k+:15]);
    assign mb[k] = bf_mant(b_i[16*k+:15]);
    assign ea[k] = bf_exp(a_i[16*k+7+:8]);
    assign eb[k] = bf_exp(b_i[16*k+7+:8]);

    for (genvar i = 0; i < BfMantW; i++) begin : g_pp
      assign pp[i] = ProdW'(mb[k] & {BfMantW{ma[k][i]}}) << i;
    end

    od_csa_tree #(
        .Rows (BfMantW),
        .Width(ProdW)
    ) u_tree (
        .rows_i (pp),
        .sum_o  (ps),
        .carry_o(pc)
    );

    assign prod[k] = ps + pc;
  end

  // -----------------------------------------------------------------------------------------------
  // E1: terms (signs, nonzero), top exponents, and the distance of every ordered pair of terms
  // straight from the exponent fields (three- and four-input adds, all in parallel)
  // -----------------------------------------------------------------------------------------------
  logic [NumT-1:0] nz;
  logic [NumT-1:0] sgn;
  q_t   [NumT-1:0] q;  // top exponents
  q_t   [NumT-1:0] fq;  // FloorQ - q
  q_t              ec;
  q_t              d_cp;  // q_c - q_p1: shift of p1 to the reference c
  q_t              d_pc;  // q_p1 - q_c: shift of c to the reference p1
  q_t              d_cq;  // q_c - q_p2
  q_t              d_qc;  // q_p2 - q_c
  q_t              d_pq;  // q_p1 - q_p2
  q_t              d_qp;  // q_p2 - q_p1

  assign ec      = q_t'({3'b000, c_i.exp});
  assign nz[TC]  = ~c_i.zero;
  assign nz[TP]  = (ma[1] != '0) && (mb[1] != '0);
  assign nz[TQ]  = (ma[0] != '0) && (mb[0] != '0);
  assign sgn[TC] = c_i.sign;
  assign sgn[TP] = a_i[31] ^ b_i[31];
  assign sgn[TQ] = a_i[15] ^ b_i[15];
  assign q[TC]   = ec;
  assign q[TP]   = ea[1] + eb[1] - q_t'(126);
  assign q[TQ]   = ea[0] + eb[0] - q_t'(126);
  assign d_cp    = ec - ea[1] - eb[1] + q_t'(126);
  assign d_pc    = ea[1] + eb[1] - ec - q_t'(126);
  assign d_cq    = ec - ea[0] - eb[0] + q_t'(126);
  assign d_qc    = ea[0] + eb[0] - ec - q_t'(126);
  assign d_pq    = ea[1] + eb[1] - ea[0] - eb[0];
  assign d_qp    = ea[0] + eb[0] - ea[1] - eb[1];
  assign fq[TC]  = q_t'(FloorQ) - ec;
  assign fq[TP]  = q_t'(FloorQ + 126) - ea[1] - eb[1];
  assign fq[TQ]  = q_t'(FloorQ + 126) - ea[0] - eb[0];

  // -----------------------------------------------------------------------------------------------
  // E1: order A >= B >= C of the terms (zero terms last; ties c, p1, p2) and the mode
  // -----------------------------------------------------------------------------------------------
  logic            ge_cp;
  logic            ge_cq;
  logic            ge_pq;
  logic [NumT-1:0] is_a;
  logic [NumT-1:0] is_c3;
  logic [NumT-1:0] is_b;
  logic            nz_b;
  logic            g_far;  // Q_A - Q_B >= 49
  logic            far_m;
  logic            floor_m;
  logic            tiny;
  q_t              q_a;
  q_t              fq_a;

  assign ge_cp = ~nz[TP] | (nz[TC] & ~d_cp[QW-1]);
  assign ge_cq = ~nz[TQ] | (nz[TC] & ~d_cq[QW-1]);
  assign ge_pq = ~nz[TQ] | (nz[TP] & ~d_pq[QW-1]);
  assign is_a  = {~ge_cq & ~ge_pq, ~ge_cp & ge_pq, ge_cp & ge_cq};
  assign is_c3 = {ge_cq & ge_pq, ge_cp & ~ge_pq, ~ge_cp & ~ge_cq};
  assign is_b  = ~is_a & ~is_c3;
  assign nz_b  = |(is_b & nz);

  // the distance of A over B is the pair's own difference, compared with 49 per pair
  always_comb begin
    g_far = 1'b0;
    unique case (1'b1)
      is_a[TC]: g_far = is_b[TP] ? (d_cp >= q_t'(FarDist)) : (d_cq >= q_t'(FarDist));
      is_a[TP]: g_far = is_b[TC] ? (d_pc >= q_t'(FarDist)) : (d_pq >= q_t'(FarDist));
      default:  g_far = is_b[TC] ? (d_qc >= q_t'(FarDist)) : (d_qp >= q_t'(FarDist));
    endcase
  end

  assign q_a     = is_a[TC] ? q[TC] : is_a[TP] ? q[TP] : q[TQ];
  assign fq_a    = is_a[TC] ? fq[TC] : is_a[TP] ? fq[TP] : fq[TQ];
  assign far_m   = nz[TC] & nz_b & g_far;
  // a nonzero c has q >= 1, so the floor and tiny modes have two product terms only
  assign floor_m = ~nz[TC] & ~fq_a[QW-1] & (fq_a != '0);
  assign tiny    = floor_m & (fq_a > q_t'(TinyDist));

  // -----------------------------------------------------------------------------------------------
  // E1: shift of each term: to the reference (A, or B in far mode) or to the floor; a negative
  // distance (A in far mode) leaves the term out. Every candidate distance is clamped in
  // parallel with the order, which then only selects.
  // -----------------------------------------------------------------------------------------------
  dist_t            s_cp;
  dist_t            s_pc;
  dist_t            s_cq;
  dist_t            s_qc;
  dist_t            s_pq;
  dist_t            s_qp;
  dist_t [NumT-1:0] s_fq;
  dist_t [NumT-1:0] tsh;  // selected distance of each term
  logic  [NumT-1:0] is_ref;
  logic  [NumT-1:0] excl;
  logic  [NumT-1:0] inv;
  logic             sref;
  logic  [NumT-1:0] is_alt;
  logic  [ ShW-1:0] alt_sh;
  q_t    [NumT-1:0] r_fq;  // max(q, FloorQ) of each term
  q_t               alt_ref;

  assign s_cp   = dist_of(d_cp);
  assign s_pc   = dist_of(d_pc);
  assign s_cq   = dist_of(d_cq);
  assign s_qc   = dist_of(d_qc);
  assign s_pq   = dist_of(d_pq);
  assign s_qp   = dist_of(d_qp);
  assign is_ref = far_m ? is_b : is_a;

  for (genvar t = 0; t < NumT; t++) begin : g_fq
    assign s_fq[t] = dist_of(fq[t]);
    assign r_fq[t] = fq[t][QW-1] ? q[t] : q_t'(FloorQ);
  end

  always_comb begin
    if (floor_m && !tiny) begin
      tsh = s_fq;
    end else begin
      tsh[TC] = is_ref[TC] ? '0 : is_ref[TP] ? s_pc : s_qc;
      tsh[TP] = is_ref[TP] ? '0 : is_ref[TC] ? s_cp : s_qp;
      tsh[TQ] = is_ref[TQ] ? '0 : is_ref[TC] ? s_cq : s_pq;
    end
  end

  assign sref = |(is_ref & sgn);

  for (genvar t = 0; t < NumT; t++) begin : g_term
    assign excl[t] = tsh[t].neg | ~nz[t];
    assign inv[t]  = ~excl[t] & (sgn[t] ^ sref);
  end

  // the alternative window: A alone in far mode, C alone otherwise, at the floor or its own top
  assign is_alt  = far_m ? is_a : is_c3;
  assign alt_sh  = is_alt[TC] ? s_fq[TC].sh : is_alt[TP] ? s_fq[TP].sh : s_fq[TQ].sh;
  assign alt_ref = is_alt[TC] ? r_fq[TC] : is_alt[TP] ? r_fq[TP] : r_fq[TQ];

  // -----------------------------------------------------------------------------------------------
  // E1: E2 record
  // -----------------------------------------------------------------------------------------------
  e2_rec_t e2_d;

  always_comb begin
    e2_d.fld_c = c_i.mant;
    e2_d.prod  = prod;
    for (int unsigned t = 0; t < NumT; t++) begin
      e2_d.sh[t] = tsh[t].sh;
    end
    e2_d.excl    = excl;
    e2_d.inv     = inv;
    e2_d.is_a    = is_a;
    e2_d.is_alt  = is_alt;
    e2_d.alt_sh  = alt_sh;
    e2_d.q_a     = q_a;
    e2_d.alt_ref = alt_ref;
    e2_d.sref    = sref;
    e2_d.sa      = |(is_a & sgn);
    e2_d.salt    = |(is_alt & sgn);
    e2_d.far_m   = far_m;
    e2_d.floor_m = floor_m;
    e2_d.tiny    = tiny;
    e2_d.rm      = rm_i;
  end

  // -----------------------------------------------------------------------------------------------
  // E1/E2 register (datapath, gated clock)
  // -----------------------------------------------------------------------------------------------
  logic    clk_e2;
  e2_rec_t e2_q;

  od_clk_gate u_cg_e2 (
      .clk_i    (clk_i),
      .en_i     (cg_e2_i),
      .test_en_i(test_en_i),
      .clk_o    (clk_e2)
  );

  always_ff @(posedge clk_e2) begin
    if (ld_e2_i) begin
      e2_q <= e2_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // E2: alignment. Each term's field is shifted into the window (an excluded term is zero) and
  // its out bit is decoded from the same shift; only one term can have an out bit.
  // -----------------------------------------------------------------------------------------------
  field_t   [NumT-1:0] fld;
  fpu_win_t [NumT-1:0] row;
  logic     [NumT-1:0] outb;

  assign fld[TC] = e2_q.fld_c;
  assign fld[TP] = {e2_q.prod[1], {ProdLsb{1'b0}}};
  assign fld[TQ] = {e2_q.prod[0], {ProdLsb{1'b0}}};

  for (genvar t = 0; t < NumT; t++) begin : g_align
    field_t fin;

    assign fin     = e2_q.excl[t] ? '0 : fld[t];
    assign row[t]  = place_win(fin, e2_q.sh[t]);
    assign outb[t] = below_win(fin, e2_q.sh[t]);
  end

  // Carry-ins: with an out bit the floor of the sum needs +1 for the inverted term without an out
  // bit; without one, +1 per inverted term (one in the carry row, one by the compound adder's
  // sum + 1)
  logic out_any;
  logic inv2;  // two terms inverted
  logic c0;  // carry-in of the carry row's bit 0
  logic cin;  // sum + 1 is the floor of the sum

  assign out_any = |outb;
  assign inv2    = (e2_q.inv[TC] & e2_q.inv[TP]) | (e2_q.inv[TC] & e2_q.inv[TQ]) |
                   (e2_q.inv[TP] & e2_q.inv[TQ]);
  assign c0 = out_any ? |(e2_q.inv & ~outb) : inv2;
  assign cin = ~out_any & (|e2_q.inv);

  // -----------------------------------------------------------------------------------------------
  // E2: alternative window, decremented A field, exponents of the references
  // -----------------------------------------------------------------------------------------------
  field_t alt_fld;
  field_t a_fld;
  q_t     main_ref;
  logic   subst_ok;  // normal mode with Q_A >= 50

  assign alt_fld  = e2_q.is_alt[TC] ? fld[TC] : e2_q.is_alt[TP] ? fld[TP] : fld[TQ];
  assign a_fld    = e2_q.is_a[TC] ? fld[TC] : e2_q.is_a[TP] ? fld[TP] : fld[TQ];
  assign main_ref = e2_q.floor_m ? q_t'(FloorQ) : e2_q.q_a;
  assign subst_ok = ~e2_q.far_m & ~e2_q.floor_m & (e2_q.q_a >= q_t'(SubstQ));

  // -----------------------------------------------------------------------------------------------
  // E2: 3:2 compressor, compound adder, magnitude (the floor X of the signed sum; a negative X
  // has the magnitude ~(X - 1) when exact and ~X with the sticky fraction)
  // -----------------------------------------------------------------------------------------------
  sum_t     [NumT-1:0] srow;
  sum_t                row_s;
  // the carry out of the top bit is dropped (the sum is taken modulo 2^77)
  /* verilator lint_off UNUSEDSIGNAL */
  sum_t                row_maj;
  /* verilator lint_on UNUSEDSIGNAL */
  sum_t                row_c;
  sum_t                sum0;
  sum_t                sum1;
  sum_t                sum_sel;
  logic                neg;
  fpu_win_t            mag;

  for (genvar t = 0; t < NumT; t++) begin : g_srow
    assign srow[t] = e2_q.inv[t] ? ~sum_t'(row[t]) : sum_t'(row[t]);
  end

  assign row_s   = srow[0] ^ srow[1] ^ srow[2];
  assign row_maj = (srow[0] & srow[1]) | (srow[0] & srow[2]) | (srow[1] & srow[2]);
  assign row_c   = {row_maj[SumW-2:0], c0};
  assign sum0    = row_s + row_c;
  // sum + 1 as the difference with the complement: its own carry chain with a carry-in of one
  // (an added constant would build it on top of sum0's adder, an increment behind the sum)
  assign sum1    = row_s - ~row_c;
  assign sum_sel = cin ? sum1 : sum0;
  assign neg     = sum_sel[SumW-1];
  assign mag     = neg ? ~sum0[FPU_WIN_W-1:0] : sum_sel[FPU_WIN_W-1:0];

  w_rec_t w_d;

  always_comb begin
    w_d.mag       = mag;
    w_d.neg       = neg;
    w_d.out       = out_any;
    w_d.mag_zero  = (mag == '0);
    w_d.mag_small = (mag[FPU_WIN_W-1:SmallLsb] == '0);
    w_d.sref      = e2_q.sref;
    w_d.sa        = e2_q.sa;
    w_d.salt      = e2_q.salt;
    w_d.far_m     = e2_q.far_m;
    w_d.tiny      = e2_q.tiny;
    w_d.subst_ok  = subst_ok;
    w_d.alt       = place_win(alt_fld, e2_q.alt_sh);
    w_d.alt_out   = below_win(alt_fld, e2_q.alt_sh);
    // one window unit below A: the field minus one with ones below it ({p - 1, 8'hFF} for a
    // product), completed with ones in W
    w_d.adec      = a_fld - field_t'(1);
    w_d.eb_main   = ref_eb(main_ref);
    w_d.lim_main  = ref_lim(main_ref);
    w_d.eb_alt    = ref_eb(e2_q.alt_ref);
    w_d.lim_alt   = ref_lim(e2_q.alt_ref);
    w_d.rm        = e2_q.rm;
  end

  // -----------------------------------------------------------------------------------------------
  // E2/W register (datapath, gated clock)
  // -----------------------------------------------------------------------------------------------
  logic   clk_w;
  w_rec_t w_q;

  od_clk_gate u_cg_w (
      .clk_i    (clk_i),
      .en_i     (cg_w_i),
      .test_en_i(test_en_i),
      .clk_o    (clk_w)
  );

  always_ff @(posedge clk_w) begin
    if (ld_w_i) begin
      w_q <= w_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // W: window selection (registered selects). far_m: A alone, exact, with sticky, or A - 1 window
  // unit with sticky when Y has the other sign; tiny: sticky only; normal with an exact
  // cancellation of A + B: C alone; else the sum.
  // -----------------------------------------------------------------------------------------------
  logic y_zero;  // the sum (Y in far mode, V in tiny mode) is exactly zero
  logic s_sum;  // sign of the sum
  logic subst;

  assign y_zero = w_q.mag_zero & ~w_q.out;
  assign s_sum  = w_q.sref ^ w_q.neg;
  assign subst  = w_q.subst_ok & w_q.out & w_q.mag_small;

  always_comb begin
    w_rec_o.rm        = w_q.rm;
    w_rec_o.zero_sign = (w_q.rm == RM_RDN);
    if (w_q.far_m) begin
      w_rec_o.win    = (y_zero || (s_sum == w_q.sa)) ? w_q.alt :
                       {2'b00, w_q.adec, {(FPU_WIN_W - 2 - FieldW) {1'b1}}};
      w_rec_o.sticky = ~y_zero;
      w_rec_o.eb = w_q.eb_alt;
      w_rec_o.lim = w_q.lim_alt;
      w_rec_o.sign = w_q.sa;
    end else if (w_q.tiny) begin
      w_rec_o.win    = '0;
      w_rec_o.sticky = ~y_zero;
      w_rec_o.eb     = w_q.eb_main;
      w_rec_o.lim    = w_q.lim_main;
      w_rec_o.sign   = s_sum;
    end else if (subst) begin
      w_rec_o.win    = w_q.alt;
      w_rec_o.sticky = w_q.alt_out;
      w_rec_o.eb     = w_q.eb_alt;
      w_rec_o.lim    = w_q.lim_alt;
      w_rec_o.sign   = w_q.salt;
    end else begin
      w_rec_o.win    = w_q.mag;
      w_rec_o.sticky = w_q.out;
      w_rec_o.eb     = w_q.eb_main;
      w_rec_o.lim    = w_q.lim_main;
      w_rec_o.sign   = s_sum;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // the out bits of the E1 request, from its fields and selected shifts (the E2 record of a
  // BFDOT holds the same values)
  logic [NumT-1:0] chk_out;

  always_comb begin
    chk_out[TC] = ~excl[TC] & below_win(c_i.mant, tsh[TC].sh);
    chk_out[TP] = ~excl[TP] & below_win({prod[1], {ProdLsb{1'b0}}}, tsh[TP].sh);
    chk_out[TQ] = ~excl[TQ] & below_win({prod[0], {ProdLsb{1'b0}}}, tsh[TQ].sh);
  end

  // the term order is a permutation: one A, one B, one C
  always_comb begin
    a_bfdot_order :
    assert final ($isunknown(
        {ge_cp, ge_cq, ge_pq}
    ) || ($onehot(
        is_a
    ) && $onehot(
        is_b
    ) && $onehot(
        is_c3
    )))
    else $error("od_fpu_bfdot: term order is not a permutation");
    // at most one term has bits below the window (the modes guarantee it)
    a_bfdot_one_out :
    assert final ($isunknown(chk_out) || $onehot0(chk_out))
    else $error("od_fpu_bfdot: more than one term below the window");
  end

  // the reference term fits the window: its shift leaves no out bit
  a_bfdot_ref_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_e2_i |-> !(|(is_ref & chk_out)))
  else $error("od_fpu_bfdot: the reference term does not fit the window");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
