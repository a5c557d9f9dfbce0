// od_agu: address generation unit: the eight address registers (a, m, b, l, the precomputed end
// b + l, the odarmode bit-reverse enables), pointer forwarding and the address arithmetic of every
// addressing mode.
// Function: D reads the committed view of the decoded registers (with the write-through of the W
// record) and compares their indices with the records that will be in E2 and W, into the AGU's
// own D/E1 register (d_i, with GPR operand A, its forwarding select and copies of the core's E2
// and W result registers). E1 applies only the E2 and W records flagged by the registered match
// bits, then computes the access address (X half or single access, the Y half of the dual load),
// the upper-halfword addresses and up to two register writes; the writes travel through E2 and W
// records and become architectural at W with commit_i. A write of a predicated-off, faulting or
// killed instruction is dropped and never forwarded. While E1 is held the register keeps the
// forwarded view and operand and clears the match bits. CSR reads (E1) return committed values;
// CSR writes take effect at W (CSR instructions are serializing, so they need no forwarding).
// Latency: D/E1 register, address combinational in E1 from it; pointer results forwarded from
// the next cycle on. req_i is the E1 request of od_core_ex: its valid bit enters the E2 record,
// the other fields only the assertions that the AGU's copy matches it.
// Timing: every E1 path starts at a flop of this unit: forwarding AND-OR, one CSA level and one
// adder, the region decoded on each candidate in parallel and selected with the address.
/* verilator lint_off UNUSEDSIGNAL */
module od_agu
  import od_pkg::*;
  import od_isa_pkg::*;
  import od_dec_pkg::FWD_OPND;
#(
    parameter od_pkg::od_cfg_t Cfg          = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             lsu_req_t    = od_pkg::od_lsu_req_t,
    parameter type             agu_d_t      = od_dec_pkg::od_agu_d_t,
    parameter type             agu_fwd_t    = od_dec_pkg::od_agu_fwd_t,
    parameter type             csr_rd_req_t = od_pkg::od_csr_rd_req_t,
    parameter type             csr_rd_rsp_t = od_pkg::od_csr_rd_rsp_t,
    parameter type             csr_wr_t     = od_pkg::od_csr_wr_t
) (
    // Clock and reset
    input  logic              clk_i,          // clock
    input  logic              rst_ni,         // asynchronous reset, active low
    // Pipeline control
    input  logic              e1_adv_i,       // E1 moves to E2
    input  logic              e2_adv_i,       // E2 moves to W
    input  logic              w_adv_i,        // W leaves
    input  logic              kill_e1_i,      // discard E1
    input  logic              kill_e2_i,      // discard E2
    input  logic              commit_i,       // the W instruction commits
    // D stage: slot-0 record entering E1 (loaded with e1_adv_i)
    input  agu_d_t            d_i,            // addressing fields, offset, operand A
    // GPR forwarding sources, copied into this unit as od_core_ex registers them
    input  agu_fwd_t          fwd_i,          // results entering E2 and W
    // E1 request
    input  lsu_req_t          req_i,          // slot-0 LSU instruction in E1
    input  logic              e1_pred_off_i,  // predicated off (registered only)
    input  logic              e1_fault_i,     // the access faults (registered only)
    output word_t             addr_x_o,       // access address (X half or single)
    output od_region_e        region_x_o,     // its region
    output word_t             addr_x2_o,      // upper-halfword address of the X/single access
    output od_region_e        region_x2_o,    // its region
    output word_t             addr_y_o,       // Y half of the dual load
    output od_region_e        region_y_o,     // its region
    output word_t             addr_y2_o,      // upper-halfword address of the Y half
    output od_region_e        region_y2_o,    // its region
    output word_t             rd_value_o,     // ARRD: the selected field
    // E2 pointer updates for the retire record
    output logic        [1:0] e2_ar_we_o,     // update of a at commit
    output ar_idx_t     [1:0] e2_ar_idx_o,    // register
    output word_t       [1:0] e2_ar_wdata_o,  // new pointer value
    output logic              e2_arwr_we_o,   // ARWR of m, b or l at commit (index, value [0])
    output logic        [1:0] e2_arwr_sel_o,  // its field (ARWR sel encoding)
    // CSR bus
    input  csr_rd_req_t       csr_rd_req_i,   // read in E1
    output csr_rd_rsp_t       csr_rd_rsp_o,   // hit and data
    input  csr_wr_t           csr_wr_i        // write at W
);
  /* verilator lint_on UNUSEDSIGNAL */


  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_agu: illegal configuration");
  end
  if (NUM_AR != 8) begin : g_check_ar
    $error("od_agu: eight address registers");
  end

  // Register fields, encoded as the ARWR/ARRD sel field and the CSR number bits [5:3] - 2
  localparam logic [1:0] F_A = 2'd0;
  localparam logic [1:0] F_M = 2'd1;
  localparam logic [1:0] F_B = 2'd2;
  localparam logic [1:0] F_L = 2'd3;

  // Candidate positions of the linear sum a + s and of the reverse-carry sum in od_agu_upd
  localparam int unsigned UPD_N = 0;
  localparam int unsigned UPD_BREV = 3;

  // One address-register write travelling with its instruction
  typedef struct packed {
    logic       valid;
    ar_idx_t    idx;
    logic [1:0] field;  // F_A, F_M, F_B, F_L
    word_t      value;
    word_t      e;      // new b + l (fields b and l)
  } ar_wr_t;

  // Forwarded view of one register
  typedef struct packed {
    word_t a;
    word_t m;
    word_t b;
    word_t l;
    word_t e;
    logic  brev;
  } ar_view_t;

  // -----------------------------------------------------------------------------------------------
  // Committed state
  // -----------------------------------------------------------------------------------------------
  word_t  [NUM_AR-1:0] a_q;
  word_t  [NUM_AR-1:0] m_q;
  word_t  [NUM_AR-1:0] b_q;
  word_t  [NUM_AR-1:0] l_q;
  word_t  [NUM_AR-1:0] e_q;  // b + l
  logic   [NUM_AR-1:0] brev_q;  // odarmode

  // Records of E2 and W
  ar_wr_t [       1:0] e2_wr_q;
  logic                e2_cancel_q;  // E2 instruction predicated off or faulting
  ar_wr_t [       1:0] w_wr_q;

  // -----------------------------------------------------------------------------------------------
  // Records that take effect
  // -----------------------------------------------------------------------------------------------
  ar_wr_t [       1:0] e2_wr_eff;  // E2 records that will take effect

  always_comb begin
    for (int unsigned i = 0; i < 2; i++) begin
      e2_wr_eff[i]       = e2_wr_q[i];
      e2_wr_eff[i].valid = e2_wr_q[i].valid & ~e2_cancel_q;
    end
  end

  // The caller matches the index (hit); the function reads the other fields of the record.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ar_view_t apply_wr(ar_view_t v, ar_wr_t w, logic hit);
    /* verilator lint_on UNUSEDSIGNAL */
    ar_view_t r;
    r = v;
    if (w.valid && hit) begin
      unique case (w.field)
        F_A: r.a = w.value;
        F_M: r.m = w.value;
        F_B: r.b = w.value;
        F_L: r.l = w.value;
      endcase
      if ((w.field == F_B) || (w.field == F_L)) begin
        r.e = w.e;
      end
    end
    return r;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // D read: the committed registers with the write-through of the W record, which commits at the
  // end of this cycle whenever D issues (a W instruction that leaves without committing flushes
  // D). A dual load writes two different registers, so the two records of a stage never collide.
  // -----------------------------------------------------------------------------------------------
  function automatic ar_view_t read_d(
      ar_idx_t idx, word_t [NUM_AR-1:0] a, word_t [NUM_AR-1:0] m, word_t [NUM_AR-1:0] b,
      word_t [NUM_AR-1:0] l, word_t [NUM_AR-1:0] e, logic [NUM_AR-1:0] brev, ar_wr_t [1:0] w_wr);
    ar_view_t v;
    v.a    = a[idx];
    v.m    = m[idx];
    v.b    = b[idx];
    v.l    = l[idx];
    v.e    = e[idx];
    v.brev = brev[idx];
    v      = apply_wr(v, w_wr[0], w_wr[0].idx == idx);
    v      = apply_wr(v, w_wr[1], w_wr[1].idx == idx);
    return v;
  endfunction

  // Match bits of one register against the records that are in W and E2 in the next cycle: the
  // E2 records now (W next) and the writes of the E1 instruction now (E2 next)
  localparam int unsigned NumMatch = 4;
  localparam int unsigned M_W0 = 0;
  localparam int unsigned M_W1 = 1;
  localparam int unsigned M_E20 = 2;
  localparam int unsigned M_E21 = 3;

  typedef logic [NumMatch-1:0] match_t;

  agu_d_t   e1_q;  // D/E1 register: addressing fields, offset, operand A and its select
  ar_view_t e1_vx_q;  // view of ar read in D
  ar_view_t e1_vy_q;  // view of ar_y read in D
  match_t   e1_mx_q;  // match bits of ar
  match_t   e1_my_q;  // match bits of ar_y

  function automatic match_t match_d(ar_idx_t idx, ar_wr_t [1:0] e2_wr, ar_idx_t e1_x,
                                     ar_idx_t e1_y);
    match_t r;
    r[M_W0]  = (e2_wr[0].idx == idx);
    r[M_W1]  = (e2_wr[1].idx == idx);
    r[M_E20] = (e1_x == idx);
    r[M_E21] = (e1_y == idx);
    return r;
  endfunction

  ar_view_t d_vx;
  ar_view_t d_vy;
  match_t   d_mx;
  match_t   d_my;

  assign d_vx = read_d(d_i.ar, a_q, m_q, b_q, l_q, e_q, brev_q, w_wr_q);
  assign d_vy = read_d(d_i.ar_y, a_q, m_q, b_q, l_q, e_q, brev_q, w_wr_q);
  assign d_mx = match_d(d_i.ar, e2_wr_q, e1_q.ar, e1_q.ar_y);
  assign d_my = match_d(d_i.ar_y, e2_wr_q, e1_q.ar, e1_q.ar_y);

  // -----------------------------------------------------------------------------------------------
  // E1 view: the registered view with the W and then the E2 records that the match bits flag
  // (younger wins)
  // -----------------------------------------------------------------------------------------------
  function automatic ar_view_t fwd_view(ar_view_t v0, match_t m, ar_wr_t [1:0] w_wr,
                                        ar_wr_t [1:0] e2_wr);
    ar_view_t r;
    r = v0;
    r = apply_wr(r, w_wr[0], m[M_W0]);
    r = apply_wr(r, w_wr[1], m[M_W1]);
    r = apply_wr(r, e2_wr[0], m[M_E20]);
    r = apply_wr(r, e2_wr[1], m[M_E21]);
    return r;
  endfunction

  ar_view_t vx;  // register ar
  ar_view_t vy;  // register ar_y

  assign vx = fwd_view(e1_vx_q, e1_mx_q, w_wr_q, e2_wr_eff);
  assign vy = fwd_view(e1_vy_q, e1_my_q, w_wr_q, e2_wr_eff);

  // -----------------------------------------------------------------------------------------------
  // GPR operand A (base of the RV forms and ARWR, index of IDXR): the AND-OR forwarding of
  // od_core_ex over copies of its E2 result and W forwarding registers, loaded with the same
  // enables (E2 results when E1 advances, W results when E2 advances)
  // -----------------------------------------------------------------------------------------------
  word_t [1:0] fe2_q;  // E2 result registers of both slots
  word_t [1:0] fw_q;  // W result registers of both slots
  word_t       fwy_q;  // W rd_y of the dual load
  word_t       gpr_a;

  always_ff @(posedge clk_i) begin
    if (e1_adv_i) begin
      fe2_q <= fwd_i.e1_result;
    end
    if (e2_adv_i) begin
      fw_q  <= fwd_i.e2_result;
      fwy_q <= fwd_i.e2_rd2;
    end
  end

  assign gpr_a = ({XLEN{e1_q.sel_a.opnd}} & e1_q.opa) |
                 ({XLEN{e1_q.sel_a.e2s0}} & fe2_q[0]) |
                 ({XLEN{e1_q.sel_a.e2s1}} & fe2_q[1]) |
                 ({XLEN{e1_q.sel_a.ws0}} & fw_q[0]) |
                 ({XLEN{e1_q.sel_a.ws1}} & fw_q[1]) |
                 ({XLEN{e1_q.sel_a.wy}} & fwy_q);

  // -----------------------------------------------------------------------------------------------
  // D/E1 register (datapath: loaded when E1 advances; a held E1 keeps the forwarded values, as the
  // producers move on, and needs no match any more)
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (e1_adv_i) begin
      e1_q    <= d_i;
      e1_vx_q <= d_vx;
      e1_vy_q <= d_vy;
      e1_mx_q <= d_mx;
      e1_my_q <= d_my;
    end else begin
      e1_q.opa   <= gpr_a;
      e1_q.sel_a <= FWD_OPND;
      e1_vx_q    <= vx;
      e1_vy_q    <= vy;
      e1_mx_q    <= '0;
      e1_my_q    <= '0;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // E1 decode (from the D/E1 register)
  // -----------------------------------------------------------------------------------------------
  logic op_mem;  // LOAD or STORE
  logic op_dual;
  logic op_arwr;
  logic op_araddi;
  logic rv_form;  // base + offset
  logic m_postm;
  logic m_posti;
  logic m_prem;
  logic m_prei;
  logic m_idxr;
  logic lin_form;  // RV and indexed forms: the upper halfword is linear

  assign op_mem = (e1_q.op == LSU_LOAD) || (e1_q.op == LSU_STORE);
  assign op_dual = (e1_q.op == LSU_DUAL);
  assign op_arwr = (e1_q.op == LSU_ARWR);
  assign op_araddi = (e1_q.op == LSU_ARADDI);
  assign rv_form = op_mem & ~e1_q.ar_form;
  assign m_postm = op_mem & e1_q.ar_form & (e1_q.amode == AM_POSTM);
  assign m_posti = op_mem & e1_q.ar_form & (e1_q.amode == AM_POSTI);
  assign m_prem = op_mem & e1_q.ar_form & (e1_q.amode == AM_PREM);
  assign m_prei = op_mem & e1_q.ar_form & (e1_q.amode == AM_PREI);
  assign m_idxr = op_mem & e1_q.ar_form & (e1_q.amode == AM_IDXR);
  assign lin_form  = rv_form | (op_mem & e1_q.ar_form & ((e1_q.amode == AM_IDXR) ||
                                                         (e1_q.amode == AM_IDXI)));

  // -----------------------------------------------------------------------------------------------
  // Update units: X (also single accesses, ARADDI and the linear sums) and Y
  // -----------------------------------------------------------------------------------------------
  word_t       ua_x;  // pointer operand of the X unit
  word_t       us_x;  // step operand of the X unit
  word_t [3:0] cand_x;
  logic  [3:0] sel_x;
  word_t [3:0] cand_y;
  logic  [3:0] sel_y;

  assign ua_x = rv_form ? gpr_a : vx.a;

  always_comb begin
    us_x = e1_q.offset;  // RV forms, POSTI, PREI, IDXI, ARADDI
    if (m_postm || m_prem || op_dual) begin
      us_x = vx.m;
    end else if (m_idxr) begin
      us_x = gpr_a;
    end
  end

  od_agu_upd #(
      .Cfg(Cfg)
  ) u_upd_x (
      .a_i   (ua_x),
      .s_i   (us_x),
      .b_i   (vx.b),
      .l_i   (vx.l),
      .e_i   (vx.e),
      .brev_i(vx.brev),
      .cand_o(cand_x),
      .sel_o (sel_x)
  );

  od_agu_upd #(
      .Cfg(Cfg)
  ) u_upd_y (
      .a_i   (vy.a),
      .s_i   (vy.m),
      .b_i   (vy.b),
      .l_i   (vy.l),
      .e_i   (vy.e),
      .brev_i(vy.brev),
      .cand_o(cand_y),
      .sel_o (sel_y)
  );

  function automatic word_t pick(word_t [3:0] c, logic [3:0] s);
    word_t r;
    r = '0;
    for (int unsigned i = 0; i < 4; i++) begin
      r = r | (c[i] & {XLEN{s[i]}});
    end
    return r;
  endfunction

  function automatic od_region_e pick_region(od_region_e [3:0] c, logic [3:0] s);
    logic [2:0] r;
    r = '0;
    for (int unsigned i = 0; i < 4; i++) begin
      r = r | (3'(c[i]) & {3{s[i]}});
    end
    return od_region_e'(r);
  endfunction

  word_t upd_x;
  word_t upd_y;

  assign upd_x = pick(cand_x, sel_x);
  assign upd_y = pick(cand_y, sel_y);

  // -----------------------------------------------------------------------------------------------
  // Upper-halfword addresses: upd(a, t + 2) with t the X step (0 for the POST modes and the dual
  // load, whose access is at a) and the Y pointer's upd(a, 2), from the same forwarded operands in
  // parallel with the units above. The linear forms and bit-reversed registers get l = 0, so
  // their candidates all equal a + t + 2. Only the reverse-carry pre-modify adds 2 after its sum.
  // -----------------------------------------------------------------------------------------------
  word_t       us_x2;  // step of the X upper-halfword unit
  word_t       ul_x2;  // length operand of the X upper-halfword unit
  word_t       ul_y2;  // length operand of the Y upper-halfword unit
  word_t [3:0] cand_x2;
  logic  [3:0] sel_x2;
  word_t [3:0] cand_y2;
  logic  [3:0] sel_y2;
  logic        post_form;  // the access is at a
  logic        pre_brev;  // pre-modify of a bit-reversed register

  assign post_form = m_postm | m_posti | op_dual;
  assign pre_brev  = (m_prem | m_prei) & vx.brev;
  assign us_x2     = post_form ? '0 : us_x;
  assign ul_x2     = (lin_form | vx.brev) ? '0 : vx.l;
  assign ul_y2     = vy.brev ? '0 : vy.l;

  od_agu_upd #(
      .Cfg (Cfg),
      .Bias(2)
  ) u_upd_x2 (
      .a_i   (ua_x),
      .s_i   (us_x2),
      .b_i   (vx.b),
      .l_i   (ul_x2),
      .e_i   (vx.e),
      .brev_i(1'b0),
      .cand_o(cand_x2),
      .sel_o (sel_x2)
  );

  od_agu_upd #(
      .Cfg (Cfg),
      .Bias(2)
  ) u_upd_y2 (
      .a_i   (vy.a),
      .s_i   ('0),
      .b_i   (vy.b),
      .l_i   (ul_y2),
      .e_i   (vy.e),
      .brev_i(1'b0),
      .cand_o(cand_y2),
      .sel_o (sel_y2)
  );

  word_t      brev2_x;  // reverse-carry pre-modify address plus 2
  od_region_e brev2_region_x;

  assign brev2_x        = cand_x[UPD_BREV] + word_t'(2);
  assign brev2_region_x = addr_region(Cfg, brev2_x);

  od_region_e [3:0] cand_region_x2;
  od_region_e [3:0] cand_region_y2;

  always_comb begin
    for (int unsigned i = 0; i < 4; i++) begin
      cand_region_x2[i] = addr_region(Cfg, cand_x2[i]);
      cand_region_y2[i] = addr_region(Cfg, cand_y2[i]);
    end
  end

  always_comb begin
    addr_x2_o   = pick(cand_x2, sel_x2);
    region_x2_o = pick_region(cand_region_x2, sel_x2);
    if (pre_brev) begin
      addr_x2_o   = brev2_x;
      region_x2_o = brev2_region_x;
    end
  end

  assign addr_y2_o   = pick(cand_y2, sel_y2);
  assign region_y2_o = pick_region(cand_region_y2, sel_y2);

  // -----------------------------------------------------------------------------------------------
  // Access addresses; regions decoded per candidate and selected with the address
  // -----------------------------------------------------------------------------------------------
  od_region_e [3:0] cand_region_x;
  od_region_e       a_region_x;
  od_region_e       upd_region_x;

  always_comb begin
    for (int unsigned i = 0; i < 4; i++) begin
      cand_region_x[i] = addr_region(Cfg, cand_x[i]);
    end
  end

  assign a_region_x   = addr_region(Cfg, vx.a);
  assign upd_region_x = pick_region(cand_region_x, sel_x);

  // POST modes and the dual load access at a; PRE modes at upd(a, s); RV and indexed at a + s.
  always_comb begin
    addr_x_o   = cand_x[UPD_N];
    region_x_o = cand_region_x[UPD_N];
    if (m_postm || m_posti || op_dual) begin
      addr_x_o   = vx.a;
      region_x_o = a_region_x;
    end else if (m_prem || m_prei) begin
      addr_x_o   = upd_x;
      region_x_o = upd_region_x;
    end
  end

  assign addr_y_o   = vy.a;
  assign region_y_o = addr_region(Cfg, vy.a);

  // -----------------------------------------------------------------------------------------------
  // ARRD value
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    unique case (e1_q.ar_sel)
      F_A: rd_value_o = vx.a;
      F_M: rd_value_o = vx.m;
      F_B: rd_value_o = vx.b;
      F_L: rd_value_o = vx.l;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // E1 register writes
  // -----------------------------------------------------------------------------------------------
  ar_wr_t [1:0] e1_wr;
  word_t        arwr_b;  // b after an ARWR
  word_t        arwr_l;  // l after an ARWR
  logic         x_updates;  // the X register is written

  assign x_updates = m_postm | m_posti | m_prem | m_prei | op_dual | op_araddi | op_arwr;
  assign arwr_b    = (e1_q.ar_sel == F_B) ? gpr_a : vx.b;
  assign arwr_l    = (e1_q.ar_sel == F_L) ? gpr_a : vx.l;

  always_comb begin
    e1_wr[0].valid = req_i.valid & x_updates;
    e1_wr[0].idx   = e1_q.ar;
    e1_wr[0].field = op_arwr ? e1_q.ar_sel : F_A;
    e1_wr[0].value = op_arwr ? gpr_a : upd_x;
    // End value precomputed here so the modulo compare never waits for b + l.
    e1_wr[0].e     = arwr_b + arwr_l;
    e1_wr[1].valid = req_i.valid & op_dual;
    e1_wr[1].idx   = e1_q.ar_y;
    e1_wr[1].field = F_A;
    e1_wr[1].value = upd_y;
    e1_wr[1].e     = vy.e;
  end

  // -----------------------------------------------------------------------------------------------
  // E2 and W records
  // -----------------------------------------------------------------------------------------------
  logic e2_load;  // E2 takes the E1 instruction
  logic e2_clr;  // E2 becomes empty
  logic w_load;  // W takes the E2 instruction
  logic w_clr;  // W becomes empty

  assign e2_load = e1_adv_i & ~kill_e1_i;
  assign e2_clr  = ~e2_load & (e2_adv_i | kill_e2_i);
  assign w_load  = e2_adv_i & ~kill_e2_i;
  assign w_clr   = ~w_load & w_adv_i;

  // The records are reset as a whole (valid bits are control state; the payload is small).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_wr_q     <= '0;
      w_wr_q      <= '0;
      e2_cancel_q <= 1'b0;
    end else begin
      if (e2_load) begin
        e2_wr_q     <= e1_wr;
        e2_cancel_q <= e1_pred_off_i | e1_fault_i;
      end else if (e2_clr) begin
        e2_wr_q[0].valid <= 1'b0;
        e2_wr_q[1].valid <= 1'b0;
      end
      if (w_load) begin
        w_wr_q <= e2_wr_eff;
      end else if (w_clr) begin
        w_wr_q[0].valid <= 1'b0;
        w_wr_q[1].valid <= 1'b0;
      end
    end
  end

  // Retire record: pointer (a) updates of the E2 instruction, and an ARWR of another field
  // (only write [0] can be one: write [1] is the Y pointer of the dual load)
  always_comb begin
    for (int unsigned i = 0; i < 2; i++) begin
      e2_ar_we_o[i]    = e2_wr_eff[i].valid & (e2_wr_q[i].field == F_A);
      e2_ar_idx_o[i]   = e2_wr_q[i].idx;
      e2_ar_wdata_o[i] = e2_wr_q[i].value;
    end
    e2_arwr_we_o  = e2_wr_eff[0].valid & (e2_wr_q[0].field != F_A);
    e2_arwr_sel_o = e2_wr_q[0].field;
  end

  // -----------------------------------------------------------------------------------------------
  // CSR access
  // -----------------------------------------------------------------------------------------------
  localparam logic [11:0] CsrArLast = CSR_AR_L0 + 12'd7;

  function automatic logic csr_is_ar(logic [11:0] n);
    return (n >= CSR_AR_A0) && (n <= CsrArLast);
  endfunction

  // Field from CSR number bits [5:3]: 0x810 (010) a, 0x818 (011) m, 0x820 (100) b, 0x828 (101) l
  function automatic logic [1:0] csr_field(logic [2:0] grp);
    return 2'(grp - 3'd2);
  endfunction

  logic rd_ar;
  logic rd_mode;

  assign rd_ar   = csr_is_ar(csr_rd_req_i.addr);
  assign rd_mode = (csr_rd_req_i.addr == CSR_ODARMODE);

  always_comb begin
    csr_rd_rsp_o       = '0;
    csr_rd_rsp_o.hit   = csr_rd_req_i.re & (rd_ar | rd_mode);
    csr_rd_rsp_o.rdata = {{(XLEN - NUM_AR) {1'b0}}, brev_q};
    if (rd_ar) begin
      unique case (csr_field(
          csr_rd_req_i.addr[5:3]
      ))
        F_A: csr_rd_rsp_o.rdata = a_q[csr_rd_req_i.addr[2:0]];
        F_M: csr_rd_rsp_o.rdata = m_q[csr_rd_req_i.addr[2:0]];
        F_B: csr_rd_rsp_o.rdata = b_q[csr_rd_req_i.addr[2:0]];
        F_L: csr_rd_rsp_o.rdata = l_q[csr_rd_req_i.addr[2:0]];
      endcase
    end
  end

  // CSR write turned into a register write with its end value
  ar_wr_t  csr_wr;
  logic    csr_wr_mode;
  ar_idx_t csr_idx;
  word_t   csr_new_b;
  word_t   csr_new_l;

  assign csr_idx     = csr_wr_i.addr[2:0];
  assign csr_wr_mode = csr_wr_i.we & (csr_wr_i.addr == CSR_ODARMODE);
  assign csr_new_b   = (csr_field(csr_wr_i.addr[5:3]) == F_B) ? csr_wr_i.wdata : b_q[csr_idx];
  assign csr_new_l   = (csr_field(csr_wr_i.addr[5:3]) == F_L) ? csr_wr_i.wdata : l_q[csr_idx];

  always_comb begin
    csr_wr.valid = csr_wr_i.we & csr_is_ar(csr_wr_i.addr);
    csr_wr.idx   = csr_idx;
    csr_wr.field = csr_field(csr_wr_i.addr[5:3]);
    csr_wr.value = csr_wr_i.wdata;
    csr_wr.e     = csr_new_b + csr_new_l;
  end

  // -----------------------------------------------------------------------------------------------
  // Committed state: W records with commit_i, CSR writes
  // -----------------------------------------------------------------------------------------------
  ar_wr_t [2:0] commit_wr;  // writes that take effect this cycle

  always_comb begin
    commit_wr[0]       = w_wr_q[0];
    commit_wr[0].valid = w_wr_q[0].valid & commit_i;
    commit_wr[1]       = w_wr_q[1];
    commit_wr[1].valid = w_wr_q[1].valid & commit_i;
    commit_wr[2]       = csr_wr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q    <= '0;
      m_q    <= '0;
      b_q    <= '0;
      l_q    <= '0;
      e_q    <= '0;
      brev_q <= '0;
    end else begin
      for (int unsigned k = 0; k < 3; k++) begin
        if (commit_wr[k].valid) begin
          unique case (commit_wr[k].field)
            F_A: a_q[commit_wr[k].idx] <= commit_wr[k].value;
            F_M: m_q[commit_wr[k].idx] <= commit_wr[k].value;
            F_B: b_q[commit_wr[k].idx] <= commit_wr[k].value;
            F_L: l_q[commit_wr[k].idx] <= commit_wr[k].value;
          endcase
          if ((commit_wr[k].field == F_B) || (commit_wr[k].field == F_L)) begin
            e_q[commit_wr[k].idx] <= commit_wr[k].e;
          end
        end
      end
      if (csr_wr_mode) begin
        brev_q <= csr_wr_i.wdata[NUM_AR-1:0];
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The update rule select is one-hot.
  a_sel_x_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.valid |-> $onehot(sel_x))
  else $error("od_agu: X update select not one-hot");

  a_sel_y_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.valid && op_dual |-> $onehot(sel_y))
  else $error("od_agu: Y update select not one-hot");

  a_sel_x2_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.valid |-> $onehot(sel_x2))
  else $error("od_agu: X upper-halfword select not one-hot");

  a_sel_y2_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.valid && op_dual |-> $onehot(
      sel_y2
  ))
  else $error("od_agu: Y upper-halfword select not one-hot");

  // A linear upper halfword is the access address plus 2.
  a_x2_linear :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    req_i.valid && op_mem && (lin_form || vx.brev) |-> (addr_x2_o == addr_x_o + word_t'(2))
  )
  else $error("od_agu: linear upper-halfword address is not the access address plus 2");

  // The AGU's D/E1 register and operand forwarding hold what od_core_ex's E1 request carries.
  a_e1_copy :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    req_i.valid |-> (req_i.op == e1_q.op) && (req_i.ar_form == e1_q.ar_form) &&
                    (req_i.amode == e1_q.amode) && (req_i.ar == e1_q.ar) &&
                    (req_i.ar_y == e1_q.ar_y) && (req_i.ar_sel == e1_q.ar_sel) &&
                    (req_i.offset == e1_q.offset) && (req_i.base == gpr_a) &&
                    (req_i.index == gpr_a)
  )
  else $error("od_agu: D/E1 register or operand copy differs from the E1 request");

  // The E1 view (read in D, then the flagged E2 and W records) equals the committed registers
  // overlaid with every W and then every E2 record of this cycle.
  function automatic ar_view_t view_now(ar_idx_t idx);
    ar_view_t v;
    v = read_d(idx, a_q, m_q, b_q, l_q, e_q, brev_q, w_wr_q);
    v = apply_wr(v, e2_wr_eff[0], e2_wr_eff[0].idx == idx);
    v = apply_wr(v, e2_wr_eff[1], e2_wr_eff[1].idx == idx);
    return v;
  endfunction

  a_view_x :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.valid |-> (vx == view_now(e1_q.ar)))
  else $error("od_agu: E1 view of ar differs from the committed and in-flight writes");

  a_view_y :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.valid && op_dual |-> (vy ==
      view_now(
      e1_q.ar_y
  )))
  else $error("od_agu: E1 view of ar_y differs from the committed and in-flight writes");

  // The two halves of a dual load use different registers.
  a_dual_distinct :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    req_i.valid && op_dual |-> (req_i.ar != req_i.ar_y)
  )
  else $error("od_agu: dual load with ar_x = ar_y");

  // A CSR write never coincides with a committing register write (CSR access is serializing).
  a_csr_alone :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    csr_wr.valid || csr_wr_mode |-> !(commit_wr[0].valid || commit_wr[1].valid)
  )
  else $error("od_agu: CSR write together with a pointer commit");
`endif

endmodule
