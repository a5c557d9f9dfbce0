// od_hwloop_tb: self-checking unit testbench of od_hwloop. Around the design it models the
// front end and the pipeline at instruction granularity, following the interface rules of
// doc/hwloop.rst: fetch takes back edges from hwl_arm_o/hwl_start_o/hwl_last_o and reports them
// on hwl_edge_i; a queue, issue with serialization (loop setups alone), E1 (jump resolution,
// mispredict redirect; a loop setup leaving E1 drives e1_lp_* and redirects a close body or a
// count of zero), E2 (random holds, e2_lp_*) and W (commit of up to two instructions in age
// order) feed the ports; redirects rebuild through rb_valid_i/rb_marks_i; cm_redirect_o
// refetches. Expected
// values come from od_hwloop_iss (the instruction-set page): every committed instruction must be
// the next one of the architectural model, with its back edge, next PC and refetch request; CSR
// reads and loop-buffer controls must show the architectural state; outside redirect cycles
// hwl_arm_o must equal count - (marked instructions in flight) > 1, with the count of the
// youngest loop setup past E1 while it has not committed, and 0 in the cycle after it left E1.
// The bench's fetch reads one instruction per cycle with a four-entry queue, so its distance
// rule is instruction-granular: close when end - pc < 30 (at most six instructions, 24 bytes,
// after the setup are fetched with the old state, counting the cycle after the write).
// Plusargs: +seed=<name> +cycles=<n> +miss=<pct> (fetch misses an armed end) +bogus=<pct> (fetch
// takes an edge at an unarmed end) +reset=<n> (reset under traffic, n in 10,000 per cycle).
module od_hwloop_tb;
  import od_pkg::*;
  import od_hwloop_tb_pkg::*;

  localparam int unsigned QDepth = 4;

  // -----------------------------------------------------------------------------------------------
  // DUT
  // -----------------------------------------------------------------------------------------------
  logic                                  clk;
  logic                                  rst_n;
  logic           [1:0]                  hwl_arm;
  logic           [1:0][31:1]            hwl_start;
  logic           [1:0][31:1]            hwl_last;
  logic           [1:0]                  hwl_edge;
  logic           [1:0]                  hwl_undo;
  logic                                  rb_valid;
  logic           [3:0][1:0]             rb_marks;
  word_t          [1:0]                  e2_end_pc;
  logic                                  w_load;
  logic           [1:0]                  w_commit;
  logic           [1:0]                  w_taken;
  logic           [1:0][1:0]             w_mark;
  logic                                  w_lp_valid;
  logic                                  w_lp_lid;
  word_t                                 w_lp_end;
  word_t                                 w_lp_count;
  logic                                  w_lbctl_valid;
  logic           [1:0]                  w_lbctl_op;
  od_csr_rd_req_t                        csr_rd_req;
  od_csr_rd_rsp_t                        csr_rd_rsp;
  od_csr_wr_t                            csr_wr;
  logic           [1:0]                  cm_edge;
  word_t          [1:0]                  cm_next_pc;
  logic                                  cm_kill_young;
  od_redirect_t                          cm_redirect;
  logic                                  lb_lock_mode;
  logic                                  lb_unlock_all;
  logic                                  lb_inval_all;
  logic                                  e1_lp_wr;
  logic                                  e1_lp_lid;
  word_t                                 e1_lp_start;
  word_t                                 e1_lp_last;
  word_t                                 e1_lp_count;
  logic                                  e2_lp_valid;
  logic                                  e2_lp_lid;
  logic                                  e2_flush;

  od_hwloop #(
      .Cfg(OD_CFG_NPU_CONTROL)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .hwl_arm_o      (hwl_arm),
      .hwl_start_o    (hwl_start),
      .hwl_last_o     (hwl_last),
      .hwl_edge_i     (hwl_edge),
      .hwl_undo_i     (hwl_undo),
      .e1_lp_wr_i     (e1_lp_wr),
      .e1_lp_lid_i    (e1_lp_lid),
      .e1_lp_start_i  (e1_lp_start),
      .e1_lp_last_i   (e1_lp_last),
      .e1_lp_count_i  (e1_lp_count),
      .e2_lp_valid_i  (e2_lp_valid),
      .e2_lp_lid_i    (e2_lp_lid),
      .e2_flush_i     (e2_flush),
      .rb_valid_i     (rb_valid),
      .rb_marks_i     (rb_marks),
      // the bench's redirects are mispredicts and refetches, never the vector redirect
      .rb_vector_i    (1'b0),
      .e2_end_pc_i    (e2_end_pc),
      .w_load_i       (w_load),
      .w_commit_i     (w_commit),
      .w_taken_i      (w_taken),
      .w_mark_i       (w_mark),
      .w_lp_valid_i   (w_lp_valid),
      .w_lp_lid_i     (w_lp_lid),
      .w_lp_end_i     (w_lp_end),
      .w_lp_count_i   (w_lp_count),
      .w_lbctl_valid_i(w_lbctl_valid),
      .w_lbctl_op_i   (w_lbctl_op),
      .csr_rd_req_i   (csr_rd_req),
      .csr_rd_rsp_o   (csr_rd_rsp),
      .csr_wr_i       (csr_wr),
      .cm_edge_o      (cm_edge),
      .cm_next_pc_o   (cm_next_pc),
      .cm_kill_young_o(cm_kill_young),
      .cm_redirect_o  (cm_redirect),
      .lb_lock_mode_o (lb_lock_mode),
      .lb_unlock_all_o(lb_unlock_all),
      .lb_inval_all_o (lb_inval_all),
      // The shadow-stack context port and the vector rebuild are not exercised here (the
      // interrupt tests of the top-level suite cover them): tied off.
      /* verilator lint_off PINCONNECTEMPTY */
      .ss_start_o     (),
      .ss_end_o       (),
      .ss_count_o     (),
      .ss_lock_o      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .ss_restore_i   (1'b0),
      .ss_start_i     ('0),
      .ss_end_i       ('0),
      .ss_count_i     ('0),
      .ss_lock_i      (1'b0),
      .ss_clear_i     (1'b0)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // -----------------------------------------------------------------------------------------------
  // Pipeline model state
  // -----------------------------------------------------------------------------------------------
  typedef struct {
    bit            v;
    int unsigned   pc;
    od_hwl_instr_t ins;
    bit [1:0]      mark;
    int unsigned   pred_next;
  } pe_t;

  pe_t           q[$];
  pe_t           e1[2];
  pe_t           e2[2];
  pe_t           w[2];
  int unsigned   fetch_pc;
  bit            rb_pend;  // a redirect reaches fetch this cycle
  od_hwloop_rng  rng;
  od_hwloop_prog prog;
  od_hwloop_iss  iss;
  int unsigned   iss_pc;
  string         seed;
  int unsigned   max_cycles;
  int unsigned   pct_miss;
  int unsigned   pct_bogus;
  int unsigned   pct_reset;
  bit            verbose;
  int unsigned   errors;
  longint unsigned cyc;

  // events the stimulus was written to produce
  int unsigned n_commit, n_edge0, n_edge1, n_fetch_edge, n_lpsetup, n_lpzero, n_mispredict;
  int unsigned n_mismatch, n_rb_marks, n_dual, n_csrw, n_lbctl, n_progs, n_resets, n_own;
  int unsigned n_double;  // both W instructions end the same loop in one cycle
  int unsigned n_lp_far, n_lp_close;  // loop setups leaving E1 without and with a redirect
  bit [1:0]    wr_last;  // a setup of loop i left E1 in the previous cycle

  localparam int unsigned LpFarBytes = 30;  // the bench's distance rule (header)

  function automatic pe_t bubble();
    pe_t b;
    b.v = 0;
    b.pc = 0;
    b.ins = '{kind: K_NOP, len: 4, default: 0};
    b.mark = 0;
    b.pred_next = 0;
    return b;
  endfunction

  function automatic bit serial(pe_t p);
    return p.v && (p.ins.kind inside {K_CSRW, K_LBCTL, K_HALT});
  endfunction

  function automatic bit is_lp(pe_t p, int l);
    return p.v && (p.ins.kind == K_LPSETUP) && (p.ins.lid == l);
  endfunction

  // Fetch-side view of loop l: the youngest setup past E1 that has not committed, else the
  // architectural state; every marked instruction in flight counts.
  function automatic void fetch_view(int l, output int unsigned cnt, output int unsigned st,
                                     output int unsigned en, output int unsigned n);
    cnt = iss.cnt[l];
    st  = iss.start_pc[l];
    en  = iss.end_pc[l];
    n   = inflight(l);
    if (is_lp(e2[0], l) || is_lp(w[0], l)) begin
      pe_t p;
      p   = is_lp(e2[0], l) ? e2[0] : w[0];
      cnt = p.ins.count;
      st  = p.pc + 4;
      en  = p.ins.end_pc;
    end
  endfunction

  function automatic int unsigned inflight(int l);
    int unsigned n;
    n = 0;
    foreach (q[k]) n += q[k].mark[l];
    for (int j = 0; j < 2; j++) begin
      n += (e1[j].v && e1[j].mark[l]) + (e2[j].v && e2[j].mark[l]) + (w[j].v && w[j].mark[l]);
    end
    return n;
  endfunction

  task automatic fail(string what);
    errors++;
    $display("MISMATCH seed=%s cycle=%0d: %s", seed, cyc, what);
  endtask

  function automatic void clear_pipe();
    q.delete();
    for (int j = 0; j < 2; j++) begin
      e1[j] = bubble();
      e2[j] = bubble();
      w[j]  = bubble();
    end
  endfunction

  task automatic do_reset();
    rst_n = 1'b0;
    clear_pipe();
    hwl_edge   = '0;
    hwl_undo   = '0;
    rb_valid   = 1'b0;
    rb_marks   = '0;
    e1_lp_wr   = 1'b0;
    e2_lp_valid = 1'b0;
    e2_lp_lid  = 1'b0;
    e2_flush   = 1'b0;
    wr_last    = '0;
    w_load     = 1'b0;
    w_commit   = '0;
    w_lp_valid = 1'b0;
    w_lbctl_valid = 1'b0;
    csr_wr     = '0;
    csr_rd_req = '0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    iss.reset();
    iss_pc   = 0;
    fetch_pc = 0;
    rb_pend  = 0;
  endtask

  // -----------------------------------------------------------------------------------------------
  // One cycle: drive the inputs, let the combinational outputs settle, check, advance the model.
  // -----------------------------------------------------------------------------------------------
  task automatic cycle(output bit halted, output bit restart);
    bit          fetch_now;
    pe_t         f;
    bit          e2_hold;
    bit          exp_rf0;
    bit          exp_rf1;
    int unsigned exp_rf_pc;
    bit          kill_w;
    bit          mispred;
    int unsigned mis_target;
    bit          exp_unlock;
    bit          exp_inval;
    od_hwl_step_t st;
    bit [1:0]    reach_old;

    halted  = 0;
    restart = 0;
    // ---- phase A: inputs that depend only on the model state
    rb_valid = rb_pend;
    // E2 marks, as od_core drives them (masked below with a W refetch; used by the rebuild);
    // the bench's W never holds an instruction over a cycle
    rb_marks    = '0;
    rb_marks[0] = e2[0].v ? e2[0].mark : 2'b00;
    rb_marks[1] = e2[1].v ? e2[1].mark : 2'b00;
    if (rb_pend && ((rb_marks[0] | rb_marks[1]) != 0)) n_rb_marks++;
    e2_hold = rng.chance(10);
    w_load  = !e2_hold;
    for (int j = 0; j < 2; j++) begin
      e2_end_pc[j] = e2[j].pc + e2[j].ins.len;
      w_taken[j]   = w[j].v && (w[j].ins.kind == K_JUMP);
      w_mark[j]    = w[j].v ? w[j].mark : 2'b00;
    end
    w_commit[0]   = w[0].v;
    w_commit[1]   = 1'b0;
    w_lp_valid    = w[0].v && (w[0].ins.kind == K_LPSETUP);
    w_lp_lid      = w[0].ins.lid[0];
    w_lp_end      = w[0].ins.end_pc;
    w_lp_count    = w[0].ins.count;
    w_lbctl_valid = w[0].v && (w[0].ins.kind == K_LBCTL);
    w_lbctl_op    = w[0].ins.op[1:0];
    csr_wr        = '0;
    csr_wr.we     = w[0].v && (w[0].ins.kind == K_CSRW);
    csr_wr.addr   = w[0].ins.csr;
    csr_wr.wdata  = w[0].ins.value;
    csr_rd_req.re = 1'b1;
    case (rng.below(7))
      0: csr_rd_req.addr = od_isa_pkg::CSR_LP0START;
      1: csr_rd_req.addr = od_isa_pkg::CSR_LP0END;
      2: csr_rd_req.addr = od_isa_pkg::CSR_LP0COUNT;
      3: csr_rd_req.addr = od_isa_pkg::CSR_LP1START;
      4: csr_rd_req.addr = od_isa_pkg::CSR_LP1END;
      5: csr_rd_req.addr = od_isa_pkg::CSR_LP1COUNT;
      default: csr_rd_req.addr = od_isa_pkg::CSR_ODLBCTL;
    endcase
    // fetch: one instruction per cycle when the queue has room, except in a redirect cycle
    fetch_now = !rb_pend && (q.size() < QDepth) && !rng.chance(15);
    hwl_edge  = '0;
    hwl_undo  = '0;
    if (fetch_now) begin
      bit [1:0] endm;
      f.v         = 1;
      f.pc        = fetch_pc;
      f.ins       = prog.at(fetch_pc);
      f.mark      = 0;
      f.pred_next = fetch_pc + f.ins.len;
      for (int l = 0; l < 2; l++) begin
        endm[l] = ((fetch_pc + f.ins.len - 2) >> 1) == hwl_last[l];
      end
      if ((f.ins.kind == K_JUMP) && rng.chance(50)) begin
        f.pred_next = f.ins.target;  // predicted taken: the loop edge does not apply
      end else if (endm[0] && hwl_arm[0] && !rng.chance(pct_miss)) begin
        f.mark = 2'b01;
      end else if (endm[1] && hwl_arm[1] && !rng.chance(pct_miss)) begin
        f.mark = 2'b10;
      end else if (endm[0] && !hwl_arm[0] && rng.chance(pct_bogus)) begin
        f.mark = 2'b01;
      end else if (endm[1] && !hwl_arm[1] && rng.chance(pct_bogus)) begin
        f.mark = 2'b10;
      end
      if (f.mark[0]) f.pred_next = {hwl_start[0], 1'b0};
      if (f.mark[1]) f.pred_next = {hwl_start[1], 1'b0};
      hwl_edge = f.mark;
      if (f.mark != 0) n_fetch_edge++;
    end
    // ---- phase B: the younger commits unless the older refetches
    #1;
    w_commit[1] = w[1].v && !cm_kill_young;
    #1;
    // ---- phase C: checks against the architectural model (state at the start of the cycle)
    if (!csr_rd_rsp.hit || (csr_rd_rsp.rdata != iss.csr_read(csr_rd_req.addr))) begin
      fail($sformatf("CSR %h read %h hit %0d, expected %h", csr_rd_req.addr, csr_rd_rsp.rdata,
                     csr_rd_rsp.hit, iss.csr_read(csr_rd_req.addr)));
    end
    if (lb_lock_mode != iss.lock) fail("lock mode");
    if (!rb_pend) begin
      for (int l = 0; l < 2; l++) begin
        bit exp_arm;
        int unsigned f_cnt, f_start, f_end, f_n;
        fetch_view(l, f_cnt, f_start, f_end, f_n);
        exp_arm = !wr_last[l] && (f_cnt > f_n + 1);
        if (hwl_arm[l] != exp_arm) begin
          fail($sformatf("arm[%0d] = %0d, expected %0d (count %0d, in flight %0d)", l,
                         hwl_arm[l], exp_arm, f_cnt, f_n));
        end
        if ({hwl_start[l], 1'b0} != f_start) fail($sformatf("start[%0d]", l));
        if ({hwl_last[l], 1'b0} != f_end - 2) fail($sformatf("last[%0d]", l));
      end
    end
    exp_rf0    = 0;
    exp_rf1    = 0;
    exp_rf_pc  = 0;
    exp_unlock = 0;
    exp_inval  = 0;
    reach_old  = 0;
    for (int j = 0; j < 2; j++) begin
      if (w_commit[j]) begin
        bit elig;
        bit rf;
        if (w[j].pc != iss_pc) begin
          fail($sformatf("committed pc %h, architectural pc %h", w[j].pc, iss_pc));
        end
        // a write of the count of the loop whose body this instruction ends
        if ((w[j].ins.kind == K_CSRW) &&
            (((w[j].ins.csr == od_isa_pkg::CSR_LP0COUNT) && (w[j].pc + 4 == iss.end_pc[0])) ||
             ((w[j].ins.csr == od_isa_pkg::CSR_LP1COUNT) && (w[j].pc + 4 == iss.end_pc[1])))) begin
          n_own++;
        end
        if (verbose) begin
          $display("cycle %0d: commit[%0d] %h %s mark %b cnt %0d/%0d arm %b edge_o %b next_o %h",
                   cyc, j, w[j].pc, w[j].ins.kind.name(), w[j].mark, iss.cnt[0], iss.cnt[1],
                   hwl_arm, cm_edge, cm_next_pc[j]);
        end
        st     = iss.step(w[j].pc, w[j].ins);
        iss_pc = st.next_pc;
        n_commit++;
        n_edge0 += st.edge_vec[0];
        n_edge1 += st.edge_vec[1];
        if (w[j].ins.kind == K_LPSETUP) begin
          n_lpsetup++;
          n_lpzero += (w[j].ins.count == 0);
        end
        n_csrw += (w[j].ins.kind == K_CSRW);
        n_lbctl += (w[j].ins.kind == K_LBCTL);
        elig = !st.taken;
        if (w[j].ins.kind != K_JUMP) begin
          if (cm_next_pc[j] != st.next_pc) begin
            fail($sformatf("next pc of %h: %h, expected %h", w[j].pc, cm_next_pc[j],
                           st.next_pc));
          end
          if (cm_edge[j] != (st.edge_vec != 0)) fail($sformatf("edge of %h", w[j].pc));
        end
        rf = (j == 0 && st.chg) || (elig && (st.edge_vec != w[j].mark));
        if (rf && (st.edge_vec != w[j].mark) && elig) begin
          n_mismatch += !st.chg;
          if (verbose) begin
            $display("cycle %0d: mismatch at %h kind %s mark %b edge %b chg %0d", cyc, w[j].pc,
                     w[j].ins.kind.name(), w[j].mark, st.edge_vec, st.chg);
          end
        end
        if ((j == 0) && rf) begin
          exp_rf0   = 1;
          exp_rf_pc = st.next_pc;
        end else if ((j == 1) && rf && !exp_rf0) begin
          exp_rf1   = 1;
          exp_rf_pc = st.next_pc;
        end
        if (j == 0) begin
          exp_unlock = st.unlock;
          exp_inval  = st.inval;
          reach_old  = st.reach;
        end else if ((st.reach & reach_old) != 0) begin
          n_double++;
        end
        if (w[j].ins.kind == K_HALT) halted = 1;
      end
    end
    if (w_commit == 2'b11) n_dual++;
    if (cm_kill_young != exp_rf0) fail("kill of the younger instruction");
    if (cm_redirect.valid != (exp_rf0 || exp_rf1)) begin
      fail($sformatf("refetch valid %0d, expected %0d", cm_redirect.valid, exp_rf0 || exp_rf1));
    end else if (cm_redirect.valid && (cm_redirect.pc != exp_rf_pc)) begin
      fail($sformatf("refetch pc %h, expected %h", cm_redirect.pc, exp_rf_pc));
    end
    if ((lb_unlock_all != exp_unlock) || (lb_inval_all != exp_inval)) begin
      fail("loop-buffer unlock/invalidate pulse");
    end
    // ---- advance the model
    kill_w     = cm_redirect.valid;
    mispred    = 0;
    mis_target = 0;
    // E2 setups (state at the start of the cycle) and the E2 flush of a W refetch
    e2_lp_valid = e2[0].v && (e2[0].ins.kind == K_LPSETUP);
    e2_lp_lid   = e2[0].ins.lid[0];
    e2_flush = kill_w;
    if (kill_w) rb_marks = '0;
    e1_lp_wr = 1'b0;
    wr_last  = '0;
    if (!kill_w && !e2_hold) begin
      for (int j = 0; j < 2; j++) begin
        if (!mispred && e1[j].v && (e1[j].ins.kind == K_JUMP) &&
            (e1[j].pred_next != e1[j].ins.target)) begin
          mispred    = 1;
          mis_target = e1[j].ins.target;
          if (j == 0) e1[1] = bubble();
        end
      end
      // a loop setup leaves E1: fetch-side copy, and the redirect of a close body or count zero
      if (e1[0].v && (e1[0].ins.kind == K_LPSETUP)) begin
        bit close;
        if (e1[1].v) fail("loop setup paired in E1");
        e1_lp_wr    = 1'b1;
        e1_lp_lid   = e1[0].ins.lid[0];
        e1_lp_start = e1[0].pc + 4;
        e1_lp_last  = e1[0].ins.end_pc - 2;
        e1_lp_count = e1[0].ins.count;
        wr_last[e1[0].ins.lid] = 1'b1;
        close = (e1[0].ins.end_pc - e1[0].pc < LpFarBytes) && (e1[0].mark == 0);
        if (verbose) begin
          $display("cycle %0d: setup %h leaves E1, lid %0d count %0d end %h mark %b close %0d",
                   cyc, e1[0].pc, e1[0].ins.lid, e1[0].ins.count, e1[0].ins.end_pc, e1[0].mark,
                   close);
        end
        if ((e1[0].ins.count == 0) || close) begin
          n_lp_close++;
          mispred    = 1;
          mis_target = (e1[0].ins.count == 0) ? e1[0].ins.end_pc : e1[0].pc + 4;
        end else begin
          n_lp_far++;
        end
      end
    end
    if (kill_w) begin
      clear_pipe();
      rb_pend  = 1;
      fetch_pc = cm_redirect.pc;
    end else begin
      pe_t iss_b[2];
      int  nq;
      iss_b[0] = bubble();
      iss_b[1] = bubble();
      if (!e2_hold) begin
        // issue from the queue head, serializing instructions alone into an empty pipeline
        // (loop setups issue alone but do not serialize)
        if (!mispred && !rng.chance(10) && (q.size() > 0) &&
            !serial(e1[0]) && !serial(e2[0]) && !serial(w[0])) begin
          if (serial(q[0])) begin
            if (!e1[0].v && !e1[1].v && !e2[0].v && !e2[1].v && !w[0].v && !w[1].v) begin
              iss_b[0] = q.pop_front();
            end
          end else if (q[0].ins.kind == K_LPSETUP) begin
            iss_b[0] = q.pop_front();
          end else begin
            iss_b[0] = q.pop_front();
            if ((q.size() > 0) && !serial(q[0]) && (q[0].ins.kind != K_LPSETUP) &&
                rng.chance(70)) begin
              iss_b[1] = q.pop_front();
            end
          end
        end
        w[0]  = e2[0];
        w[1]  = e2[1];
        e2[0] = e1[0];
        e2[1] = e1[1];
        e1[0] = iss_b[0];
        e1[1] = iss_b[1];
      end else begin
        w[0] = bubble();
        w[1] = bubble();
      end
      if (mispred) begin
        n_mispredict += !e1_lp_wr;
        q.delete();
        rb_pend  = 1;
        fetch_pc = mis_target;
      end else begin
        rb_pend = 0;
        if (fetch_now) begin
          q.push_back(f);
          fetch_pc = f.pred_next;
        end
      end
    end
    if (rng.below(10000) < pct_reset) restart = 1;
  endtask

  // -----------------------------------------------------------------------------------------------
  // Test
  // -----------------------------------------------------------------------------------------------
  initial begin
    bit halted;
    bit restart;
    int unsigned prog_cycles;
    if (!$value$plusargs("seed=%s", seed)) seed = "default";
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 20000;
    if (!$value$plusargs("miss=%d", pct_miss)) pct_miss = 0;
    if (!$value$plusargs("bogus=%d", pct_bogus)) pct_bogus = 0;
    if (!$value$plusargs("reset=%d", pct_reset)) pct_reset = 0;
    verbose = $test$plusargs("verbose");
    rng    = new(seed);
    prog   = new(rng);
    iss    = new();
    errors = 0;
    cyc    = 0;
    rst_n  = 1'b0;
    while ((cyc < max_cycles) && (errors == 0)) begin
      prog.generate_prog();
      n_progs++;
      do_reset();
      prog_cycles = 0;
      halted      = 0;
      restart     = 0;
      while (!halted && !restart && (errors == 0) && (cyc < max_cycles)) begin
        cycle(halted, restart);
        @(posedge clk);
        #1;
        cyc++;
        prog_cycles++;
        if (prog_cycles > 200000) fail("program did not reach its end");
      end
      if (restart) n_resets++;
    end
    $display("seed %s: %0d cycles, %0d programs, %0d commits (%0d dual), edges %0d/%0d,", seed,
             cyc, n_progs, n_commit, n_dual, n_edge0, n_edge1);
    $display("  fetch edges %0d, setups %0d (%0d skip), mispredicts %0d, mismatches %0d,",
             n_fetch_edge, n_lpsetup, n_lpzero, n_mispredict, n_mismatch);
    $display("  rebuilds with marks %0d, csr writes %0d (own-count %0d), lbctl %0d,", n_rb_marks,
             n_csrw, n_own, n_lbctl);
    $display("  resets %0d, double ends %0d, setups far %0d, close or skip %0d", n_resets,
             n_double, n_lp_far, n_lp_close);
    if (errors == 0) begin
      if (n_edge0 == 0 || n_edge1 == 0 || n_fetch_edge == 0 || n_lpzero == 0 || n_dual == 0 ||
          n_mispredict == 0 || n_csrw == 0 || n_lbctl == 0 || n_rb_marks == 0 ||
          n_double == 0 || n_own == 0 || n_lp_far == 0 || n_lp_close == 0) begin
        fail("stimulus did not produce every event it was written for");
      end
      if ((pct_miss != 0 || pct_bogus != 0) && n_mismatch == 0) fail("no mismatch refetch");
      if (pct_reset != 0 && n_resets == 0) fail("no reset under traffic");
    end
    if (errors == 0) $display("PASS seed %s", seed);
    else $display("FAIL seed %s", seed);
    $finish;
  end

endmodule
