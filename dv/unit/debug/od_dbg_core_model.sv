// od_dbg_core_model: cycle model of the pipeline behaviour that od_dbg_core relies on, written
// from the core-side port description of doc/debug.rst. It runs the program of the interface
// (one record per halfword, kinds of od_dbg_tb_cfg_pkg) through D, E1, E2 and W with random E2
// holds, fetch bubbles, interlocks and pairing; it obeys issue_block, halts when a halt is
// requested and E1, E2 and W are empty, resumes at its next PC when the request drops, reports
// issues, the E2 access, committed watchpoint hits (refetching after them) and keeps the
// register files, CSRs and the next PC that the debug ports read and write. Protocol rules of
// the ports are checked here and counted in model_errors.
module od_dbg_core_model
  import od_pkg::*;
  import od_dbg_pkg::*;
  import od_dbg_tb_cfg_pkg::*;
(
    od_dbg_core_if cif
);

  typedef struct {
    bit                  valid;
    word_t               pc;
    int                  kind;
    int unsigned         len;
    word_t               target;
    bit                  back_edge;  // fetch took the loop back edge after it
    word_t               addr;
    word_t               addr_y;
    int unsigned         size;
    logic [NUM_WP_P-1:0] wp;
  } rec_t;

  rec_t        e1                               [2];
  rec_t        e2                               [2];
  rec_t        w                                [2];
  word_t       fetch_pc;
  int unsigned fcount;  // fetch-side loop count
  int unsigned bubbles;
  bit          halted_q;
  bit          rnd_hold;
  bit          rnd_bubble;
  bit          rnd_pair;
  bit          rnd_il;

  // ---------------------------------------------------------------------------------------------
  // Program access
  // ---------------------------------------------------------------------------------------------
  function automatic rec_t inst_at(word_t pc);
    rec_t r;
    int   i;
    r.valid     = 1'b1;
    r.pc        = pc;
    r.kind      = K_ALU;
    r.len       = 4;
    r.target    = '0;
    r.back_edge = 1'b0;
    r.addr      = '0;
    r.addr_y    = '0;
    r.size      = 2;
    r.wp        = '0;
    if ((pc >= PROG_BASE) && (pc < PROG_BASE + 2 * PROG_HW)) begin
      i        = int'((pc - PROG_BASE) >> 1);
      r.kind   = int'(cif.prog[i].kind);
      r.len    = (cif.prog[i].len == 3'd2) ? 2 : 4;
      r.target = cif.prog[i].target;
      r.addr   = cif.prog[i].addr;
      r.addr_y = cif.prog[i].addr_y;
      r.size   = int'(cif.prog[i].size);
    end
    return r;
  endfunction

  // Next fetch PC after r, with the fetch-side loop count
  function automatic word_t fetch_next(inout rec_t r, inout int unsigned cnt);
    word_t seq;
    seq = r.pc + r.len;
    if (r.kind == K_JUMP) return r.target;
    if ((r.kind == K_LOOPEND) && (r.pc == cif.lp_end) && (cnt > 0)) begin
      cnt = cnt - 1;
      if (cnt > 0) begin
        r.back_edge = 1'b1;
        return cif.lp_start;
      end
    end
    return seq;
  endfunction

  function automatic bit is_mem(int k);
    return (k == K_LOAD) || (k == K_STORE) || (k == K_DUAL);
  endfunction

  function automatic bit pairable(int k);
    return (k == K_ALU) || is_mem(k);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // D presentation and issue (combinational)
  // ---------------------------------------------------------------------------------------------
  rec_t        d0;
  rec_t        d1;
  word_t       d1_next;
  int unsigned cnt_after0;
  int unsigned cnt_after1;
  word_t       next_after0;
  logic        present;
  logic        stall;
  logic        flush_w;  // W traps or refetches in this cycle
  logic        mispredict;  // E1 resolves a mispredicted branch in this cycle
  logic        issue0;
  logic        issue1;

  always_comb begin
    d0          = inst_at(fetch_pc);
    cnt_after0  = fcount;
    next_after0 = fetch_next(d0, cnt_after0);
    d1          = inst_at(next_after0);
    cnt_after1  = cnt_after0;
    d1_next     = fetch_next(d1, cnt_after1);
  end

  assign present = cif.run_enable && (bubbles == 0) && !rnd_bubble;
  assign stall   = rnd_hold && (e2[0].valid || e2[1].valid);

  always_comb begin
    flush_w = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (w[k].valid && !flush_w && ((w[k].kind == K_TRAP) || (w[k].wp != '0))) begin
        flush_w = 1'b1;
      end
    end
  end

  assign mispredict = !stall && e1[0].valid && (e1[0].kind == K_BRMISS);

  assign cif.d_valid[0] = present;
  assign cif.d_valid[1] = present && pairable(
      d0.kind
  ) && pairable(
      d1.kind
  ) && !(is_mem(
      d0.kind
  ) && is_mem(
      d1.kind
  ));
  assign cif.d_pc[0] = d0.pc;
  assign cif.d_pc[1] = d1.pc;

  assign issue0 = cif.d_valid[0] && !cif.issue_block[0] && !stall && !rnd_il && !flush_w &&
                  !mispredict && !halted_q;
  assign issue1 = issue0 && cif.d_valid[1] && !cif.issue_block[1] && rnd_pair;
  assign cif.issue = issue0;

  assign cif.pipe_empty = !(e1[0].valid || e1[1].valid || e2[0].valid || e2[1].valid ||
                            w[0].valid || w[1].valid);
  assign cif.halted = halted_q;
  assign cif.dpc = cif.arch_next_pc;

  // E2 access of the memory instruction (at most one per stage)
  always_comb begin
    cif.e2_acc = '0;
    for (int k = 0; k < 2; k++) begin
      if (e2[k].valid && is_mem(e2[k].kind)) begin
        cif.e2_acc.valid  = 1'b1;
        cif.e2_acc.we     = (e2[k].kind == K_STORE);
        cif.e2_acc.size   = (e2[k].kind == K_DUAL) ? 2'd2 : 2'(e2[k].size);
        cif.e2_acc.addr   = e2[k].addr;
        cif.e2_acc.dual   = (e2[k].kind == K_DUAL);
        cif.e2_acc.addr_y = e2[k].addr_y;
      end
    end
  end

  // Committed watchpoint hits: the oldest W instruction with a hit that commits
  always_comb begin
    cif.wp_commit = '0;
    for (int k = 1; k >= 0; k--) begin
      if (w[k].valid && (w[k].kind != K_TRAP) && (w[k].wp != '0)) begin
        cif.wp_commit = w[k].wp;
      end
    end
    if (w[0].valid && (w[0].kind == K_TRAP)) begin
      cif.wp_commit = '0;
    end
    if (w[0].valid && (w[0].wp != '0)) begin
      cif.wp_commit = w[0].wp;
    end
  end

  // Register files and CSRs
  always_comb begin
    cif.gpr_rsp.err = 1'b0;
    cif.gpr_rsp.rdata = (cif.gpr_req.idx == 0) ? '0 : cif.gpr[cif.gpr_req.idx];
    cif.fpr_rsp.err = !cif.fpu_present;
    cif.fpr_rsp.rdata = cif.fpu_present ? cif.fpr[cif.fpr_req.idx] : '0;
    cif.csr_illegal = !csr_impl(cif.csr_rd_req.addr) ||
        (cif.csr_rd_we && (cif.csr_rd_req.addr[11:10] == 2'b11));
    cif.csr_rdata = csr_impl(cif.csr_rd_req.addr) ? cif.csr[cif.csr_rd_req.addr] : '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Pipeline state
  // ---------------------------------------------------------------------------------------------
  function automatic rec_t empty_rec();
    rec_t r;
    r       = inst_at('0);
    r.valid = 1'b0;
    return r;
  endfunction

  function automatic int unsigned edges_in(rec_t a[2], rec_t b[2]);
    int unsigned n;
    n = 0;
    for (int k = 0; k < 2; k++) begin
      if (a[k].valid && a[k].back_edge) n++;
      if (b[k].valid && b[k].back_edge) n++;
    end
    return n;
  endfunction

  logic        csr_chk_q;  // last cycle checked a legal CSR write of csr_chk_addr_q
  logic [11:0] csr_chk_addr_q;
  initial begin
    for (int n = 0; n < 4096; n++) cif.csr[n] = csr_init(12'(n));
  end

  task automatic model_error(string what);
    cif.model_errors++;
    $display("%t FAIL core model: %s", $time, what);
  endtask

  always @(posedge cif.clk or negedge cif.rst_core_n) begin
    if (!cif.rst_core_n) begin
      e1[0]            <= empty_rec();
      e1[1]            <= empty_rec();
      e2[0]            <= empty_rec();
      e2[1]            <= empty_rec();
      w[0]             <= empty_rec();
      w[1]             <= empty_rec();
      fetch_pc         <= BOOT_PC;
      fcount           <= cif.lp_count;
      bubbles          <= 2;
      halted_q         <= 1'b0;
      cif.arch_next_pc <= BOOT_PC;
      for (int r = 0; r < 32; r++) cif.gpr[r] <= '0;
      rnd_hold   <= 1'b0;
      rnd_bubble <= 1'b0;
      rnd_pair   <= 1'b0;
      rnd_il     <= 1'b0;
      csr_chk_q  <= 1'b0;
    end else begin
      rec_t        nw          [2];
      rec_t        ne2         [2];
      rec_t        ne1         [2];
      word_t       arch;
      int unsigned lpc;
      bit          redirect;
      word_t       redirect_pc;
      bit          stop;
      arch        = cif.arch_next_pc;
      lpc         = cif.lp_count;
      redirect    = 1'b0;
      redirect_pc = '0;
      // W: commit in order; a trap or a watchpoint hit ends the bundle and refetches
      stop        = 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (w[k].valid && !stop) begin
          cif.log_pc[cif.log_n%65536]   = w[k].pc;
          cif.log_trap[cif.log_n%65536] = (w[k].kind == K_TRAP);
          cif.log_n++;
          if (w[k].kind == K_TRAP) begin
            arch = w[k].target;
            stop = 1'b1;
          end else begin
            arch = w[k].pc + w[k].len;
            if ((w[k].kind == K_JUMP) || (w[k].kind == K_BRMISS)) arch = w[k].target;
            if ((w[k].kind == K_LOOPEND) && (w[k].pc == cif.lp_end) && (lpc > 0)) begin
              lpc = lpc - 1;
              if (lpc > 0) arch = cif.lp_start;
            end
            if (w[k].wp != '0) begin
              cif.wp_commits++;
              stop = 1'b1;
            end
          end
        end
      end
      if (stop) begin
        redirect    = 1'b1;
        redirect_pc = arch;
      end
      // Stage moves
      nw[0] = empty_rec();
      nw[1] = empty_rec();
      ne2   = e2;
      ne1   = e1;
      if (flush_w) begin
        ne2[0] = empty_rec();
        ne2[1] = empty_rec();
        ne1[0] = empty_rec();
        ne1[1] = empty_rec();
      end else if (!stall) begin
        nw = e2;
        for (int k = 0; k < 2; k++) begin
          if (nw[k].valid && is_mem(nw[k].kind)) nw[k].wp = cif.wp_hit;
        end
        ne2 = e1;
        if (mispredict) begin
          ne2[1]      = empty_rec();
          redirect    = 1'b1;
          redirect_pc = e1[0].target;
        end
        ne1[0] = empty_rec();
        ne1[1] = empty_rec();
        if (issue0) begin
          ne1[0] = d0;
          if (issue1) ne1[1] = d1;
          cif.issue_cnt += issue1 ? 2 : 1;
        end
      end
      if (issue0 && !issue1 && mispredict) model_error("issue in a mispredict cycle");
      // Fetch
      if (redirect) begin
        fetch_pc <= redirect_pc;
        fcount   <= lpc - edges_in(ne2, nw);
        bubbles  <= 3;
      end else begin
        if (issue0) begin
          fetch_pc <= issue1 ? d1_next : next_after0;
          fcount   <= issue1 ? cnt_after1 : cnt_after0;
        end
        if (bubbles > 0) bubbles <= bubbles - 1;
      end
      // Halt and resume
      if (halted_q) begin
        if (!cif.halt_req) begin
          halted_q <= 1'b0;
          fetch_pc <= arch;
          fcount   <= lpc;
          bubbles  <= 3;
        end
      end else begin
        halted_q <= cif.halt_req && cif.pipe_empty;
      end
      if (issue0 && (cif.halt_req || halted_q)) model_error("issue while a halt is requested");
      if ((cif.halt_req || halted_q) && !cif.irq_mask) model_error("interrupts not masked");
      // Debug register writes (only while halted)
      if (cif.dpc_wr.we) begin
        if (!halted_q) model_error("DPC write while running");
        arch = cif.dpc_wr.pc;
      end
      if (cif.gpr_req.valid) begin
        if (!halted_q) model_error("GPR access while running");
        if (cif.gpr_req.we && (cif.gpr_req.idx != 0)) cif.gpr[cif.gpr_req.idx] <= cif.gpr_req.wdata;
      end
      if (cif.fpr_req.valid) begin
        if (!halted_q) model_error("FPR access while running");
        if (cif.fpr_req.we && cif.fpu_present) cif.fpr[cif.fpr_req.idx] <= cif.fpr_req.wdata;
      end
      if (cif.csr_rd_req.re && !halted_q) model_error("CSR read while running");
      if (cif.csr_wr.we) begin
        if (!halted_q) model_error("CSR write while running");
        if (!csr_chk_q || (csr_chk_addr_q != cif.csr_wr.addr)) begin
          model_error("CSR write without a legal check in the cycle before");
        end
        cif.csr[cif.csr_wr.addr] = cif.csr_wr.wdata;
      end
      csr_chk_q        <= cif.csr_rd_req.re && cif.csr_rd_we && !cif.csr_illegal;
      csr_chk_addr_q   <= cif.csr_rd_req.addr;
      cif.arch_next_pc <= arch;
      cif.lp_count = lpc;
      w[0]       <= nw[0];
      w[1]       <= nw[1];
      e2[0]      <= ne2[0];
      e2[1]      <= ne2[1];
      e1[0]      <= ne1[0];
      e1[1]      <= ne1[1];
      rnd_hold   <= ($urandom_range(99) < cif.p_hold);
      rnd_bubble <= ($urandom_range(99) < cif.p_bubble);
      rnd_pair   <= ($urandom_range(99) < cif.p_pair);
      rnd_il     <= ($urandom_range(99) < cif.p_interlock);
    end
  end

endmodule
