// od_trap_tb: designer's bench of the trap unit (od_trap with od_shadow_stack and od_csr),
// directed sequences of doc/trap.rst (Interrupt entry and return, the trap sequencer): entry with
// the drain and the vector read, pop, tail chain, late arrival (before the push, in the push
// cycle, in FIRST, into a chain), takes in FIRST (after an entry, after a chain), the claim at the
// end of the provisional window, cancel by an exception at W, overflow, spill and underflow with
// fill through the CSR window. The pipeline and the
// controller are driven by the tasks below; expected values are written from the specification.
// A second od_shadow_stack runs random operations against a queue model (p_rs).
// Not the unit's verification: the top-level tests against the reference model are.
`timescale 1ns / 1ps
module od_trap_tb;
  import od_pkg::*;
  import od_isa_pkg::*;
  import od_trap_pkg::*;

`ifdef OD_CFG_SENSOR
  localparam od_cfg_t Cfg = OD_CFG_SENSOR_HUB;
`else
  localparam od_cfg_t Cfg = OD_CFG_NPU_CONTROL;
`endif
  localparam int unsigned Depth = Cfg.shadow_depth;
  localparam word_t Mtvec = 32'h0000_0100;
  localparam word_t Vtab = 32'h0000_1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Inputs driven by the bench
  od_trap_req_t trap_req;
  logic         refetch;
  word_t        refetch_pc;
  logic serial_e2w, e2_any, w_any, e2_adv, w_adv, w_retire;
  word_t w_next_pc;
  logic  vec_done;
  logic  vec_valid;
  word_t vec_pc;
  logic irq_req, cand_valid;
  od_irq_pkg::irq_id_t         cand_id;
  od_irq_pkg::irq_prio_t       cand_prio;
  od_csr_wr_t                  csr_wr;
  od_csr_rd_req_t              csr_rd_req;
  od_ss_ctx_t                  ctx_in;

  // Connections between od_trap and od_csr
  logic                  [1:0] priv;
  word_t mtvec, mepc, mcause;
  logic irq_wake, mie_bit, mpie_bit;
  logic [1:0] mpp;
  logic msie, mtie, meie;
  logic trap_enter, trap_mret, irq_enter, irq_return, irq_chain;
  word_t trap_mcause, trap_mepc, trap_mtval, irq_mepc, irq_mcause;
  logic [1:0] irq_priv, irq_mpp;
  logic           irq_mpie;
  od_csr_rd_rsp_t trap_rsp;
  word_t          csr_rdata;
  logic           csr_illegal;

  // Outputs observed
  logic claim, complete, flush, wfi_stall, sleep, irq_kill, issue_hold;
  od_irq_pkg::irq_id_t claim_id, complete_id, intr_id;
  od_irq_pkg::irq_prio_t level, thresh, intr_prio;
  od_redirect_t redirect;
  logic intr_mark, intr_ovf, mret_chain, mret_ufl, ctx_restore, ctx_clear;
  word_t      mret_next_pc;
  od_ss_ctx_t ctx_out;

  od_csr #(
      .Cfg   (Cfg),
      .NumRsp(1)
  ) u_csr (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .hart_id_i     ('0),
      .rd_req_i      (csr_rd_req),
      .rd_we_i       (1'b0),
      .unit_rsp_i    (trap_rsp),
      .rdata_o       (csr_rdata),
      .illegal_o     (csr_illegal),
      .wr_i          (csr_wr),
      .trap_enter_i  (trap_enter),
      .trap_mcause_i (trap_mcause),
      .trap_mepc_i   (trap_mepc),
      .trap_mtval_i  (trap_mtval),
      .trap_mret_i   (trap_mret),
      .irq_enter_i   (irq_enter),
      .irq_return_i  (irq_return),
      .irq_chain_i   (irq_chain),
      .irq_mepc_i    (irq_mepc),
      .irq_mcause_i  (irq_mcause),
      .irq_priv_i    (irq_priv),
      .irq_mpie_i    (irq_mpie),
      .irq_mpp_i     (irq_mpp),
      .instret_inc_i (2'd0),
      .hpm_event_i   ('0),
      .irq_software_i(1'b0),
      .irq_timer_i   (1'b0),
      .irq_external_i(1'b0),
      .priv_o        (priv),
      .mstatus_mie_o (mie_bit),
      .mstatus_mpie_o(mpie_bit),
      .mstatus_mpp_o (mpp),
      .mcause_o      (mcause),
      .msie_o        (msie),
      .mtie_o        (mtie),
      .meie_o        (meie),
      .mtvec_o       (mtvec),
      .mepc_o        (mepc),
      .irq_wake_o    (irq_wake),
      .static_pred_o ()
  );

  od_trap #(
      .Cfg(Cfg)
  ) u_trap (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .trap_req_i    (trap_req),
      .refetch_i     (refetch),
      .refetch_pc_i  (refetch_pc),
      .serial_e2w_i  (serial_e2w),
      .e2_any_i      (e2_any),
      .w_any_i       (w_any),
      .e2_adv_i      (e2_adv),
      .w_adv_i       (w_adv),
      .w_retire_i    (w_retire),
      .w_next_pc_i   (w_next_pc),
      .pc_wr_i       (1'b0),
      .pc_wr_pc_i    ('0),
      .dbg_resume_i  (1'b0),
      .vec_done_i    (vec_done),
      .vec_valid_i   (vec_valid),
      .vec_pc_i      (vec_pc),
      .priv_i        (priv),
      .mtvec_i       (mtvec),
      .mepc_i        (mepc),
      .irq_wake_i    (irq_wake),
      .mstatus_mie_i (mie_bit),
      .mstatus_mpie_i(mpie_bit),
      .mstatus_mpp_i (mpp),
      .mcause_i      (mcause),
      .msie_i        (msie),
      .mtie_i        (mtie),
      .meie_i        (meie),
      .trap_enter_o  (trap_enter),
      .trap_mcause_o (trap_mcause),
      .trap_mepc_o   (trap_mepc),
      .trap_mtval_o  (trap_mtval),
      .trap_mret_o   (trap_mret),
      .irq_enter_o   (irq_enter),
      .irq_return_o  (irq_return),
      .irq_chain_o   (irq_chain),
      .irq_mepc_o    (irq_mepc),
      .irq_mcause_o  (irq_mcause),
      .irq_priv_o    (irq_priv),
      .irq_mpie_o    (irq_mpie),
      .irq_mpp_o     (irq_mpp),
      .csr_rd_req_i  (csr_rd_req),
      .csr_rd_rsp_o  (trap_rsp),
      .csr_wr_i      (csr_wr),
      .irq_req_i     (irq_req),
      .cand_valid_i  (cand_valid),
      .cand_id_i     (cand_id),
      .cand_prio_i   (cand_prio),
      .claim_o       (claim),
      .claim_id_o    (claim_id),
      .complete_o    (complete),
      .complete_id_o (complete_id),
      .level_o       (level),
      .thresh_o      (thresh),
      .flush_o       (flush),
      .redirect_o    (redirect),
      .wfi_stall_o   (wfi_stall),
      .sleep_o       (sleep),
      .irq_kill_o    (irq_kill),
      .issue_hold_o  (issue_hold),
      .intr_mark_o   (intr_mark),
      .intr_ovf_o    (intr_ovf),
      .intr_id_o     (intr_id),
      .intr_prio_o   (intr_prio),
      .mret_chain_o  (mret_chain),
      .mret_ufl_o    (mret_ufl),
      .mret_next_pc_o(mret_next_pc),
      .ctx_i         (ctx_in),
      .ctx_restore_o (ctx_restore),
      .ctx_o         (ctx_out),
      .ctx_clear_o   (ctx_clear)
  );

  // -----------------------------------------------------------------------------------------------
  // Random operations on a second od_shadow_stack against a queue model (oldest first)
  // -----------------------------------------------------------------------------------------------
  logic rs_push, rs_pop, rs_upd, rs_spill, rs_fill, rs_stg_we;
  od_ss_entry_t rs_push_entry, rs_top;
  od_irq_pkg::irq_id_t rs_upd_id;
  ss_idx_t rs_stg_idx, rs_win_idx;
  word_t rs_stg_wdata, rs_win;
  logic rs_empty, rs_full;
  logic [SSCTL_CNT_W-1:0] rs_count;
  logic [SSCTL_SPL_W-1:0] rs_spilled;
  bit rs_done = 1'b0;
  int rs_ops[8];  // per operation kind: 0 push, 1 pop, 2 ID update, 3 spill, 4 fill,
                  // 5 ignored spill, 6 ignored fill, 7 staging write

  od_shadow_stack #(
      .Cfg(Cfg)
  ) u_rs (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_i      (rs_push),
      .push_entry_i(rs_push_entry),
      .pop_i       (rs_pop),
      .upd_id_i    (rs_upd),
      .upd_id_val_i(rs_upd_id),
      .spill_i     (rs_spill),
      .fill_i      (rs_fill),
      .stg_we_i    (rs_stg_we),
      .stg_idx_i   (rs_stg_idx),
      .stg_wdata_i (rs_stg_wdata),
      .win_idx_i   (rs_win_idx),
      .win_rdata_o (rs_win),
      .top_o       (rs_top),
      .empty_o     (rs_empty),
      .full_o      (rs_full),
      .count_o     (rs_count),
      .spilled_o   (rs_spilled)
  );

  function automatic od_ss_entry_t rand_entry();
    od_ss_entry_t                             e;
    logic         [$bits(od_ss_entry_t)+31:0] b;
    for (int i = 0; i < $bits(od_ss_entry_t); i += 32) b[i+:32] = $urandom();
    e = b[$bits(od_ss_entry_t)-1:0];
    return e;
  endfunction

  initial begin : p_rs
    od_ss_entry_t q   [$];
    od_ss_entry_t stg;
    int           spl;
    int           op;
    stg                                                     = '0;
    spl                                                     = 0;
    {rs_push, rs_pop, rs_upd, rs_spill, rs_fill, rs_stg_we} = '0;
    rs_push_entry                                           = '0;
    rs_upd_id                                               = '0;
    rs_stg_idx                                              = '0;
    rs_win_idx                                              = '0;
    rs_stg_wdata                                            = '0;
    @(posedge rst_n);
    // the staging entry has no reset: define every word first
    for (int i = 0; i < SS_WORDS; i++) begin
      @(posedge clk);
      #2;
      rs_stg_we    = 1'b1;
      rs_stg_idx   = ss_idx_t'(i);
      rs_stg_wdata = $urandom();
      stg          = ss_word_write(stg, rs_stg_idx, rs_stg_wdata);
    end
    @(posedge clk);
    #2;
    rs_stg_we = 1'b0;
    for (int n = 0; n < 4000; n++) begin
      @(posedge clk);
      #2;
      // compare the state of this cycle with the model
      chk(
          int'(rs_count) == q.size() && rs_empty == (q.size() == 0) &&
          rs_full == (q.size() == Depth) && int'(rs_spilled) == spl,
          $sformatf(
          "random stack: count %0d/%0d spilled %0d/%0d", rs_count, q.size(), rs_spilled, spl));
      if (q.size() > 0) begin
        od_ss_entry_t exp_top;
        exp_top = q[q.size()-1];
        chk(rs_top == exp_top, $sformatf(
            "random stack: top entry %h %h", rs_top.ret_pc, exp_top.ret_pc));
        for (int i = 0; i < 24; i++) begin
          rs_win_idx = ss_idx_t'(i);
          #0.1;
          chk(rs_win == ((i < SS_WORDS) ? ss_word(q[0], ss_idx_t'(i)) : '0), $sformatf(
              "random stack: window word %0d", i));
        end
      end else begin
        rs_win_idx = '0;
        #0.1;
        chk(rs_win == '0, "random stack: empty window reads 0");
      end
      // next operation (at most one; the sequencer's are legal only)
      {rs_push, rs_pop, rs_upd, rs_spill, rs_fill, rs_stg_we} = '0;
      op                                                      = int'($urandom_range(0, 7));
      unique case (op)
        0, 1:
        if (q.size() < Depth) begin
          rs_push       = 1'b1;
          rs_push_entry = rand_entry();
          q.push_back(rs_push_entry);
          rs_ops[0]++;
        end
        2:
        if (q.size() > 0) begin
          rs_pop = 1'b1;
          void'(q.pop_back());
          rs_ops[1]++;
        end
        3:
        if (q.size() > 0) begin
          od_ss_entry_t t;
          rs_upd    = 1'b1;
          rs_upd_id = 7'($urandom());
          t         = q.pop_back();
          t.id      = rs_upd_id;
          q.push_back(t);
          rs_ops[2]++;
        end
        4: begin  // spill (ignored when empty)
          rs_spill = 1'b1;
          if (q.size() > 0) begin
            void'(q.pop_front());
            if (spl < 255) spl++;
            rs_ops[3]++;
          end else begin
            rs_ops[5]++;
          end
        end
        5: begin  // fill (ignored when full)
          rs_fill = 1'b1;
          if (q.size() < Depth) begin
            q.push_front(stg);
            if (spl > 0) spl--;
            rs_ops[4]++;
          end else begin
            rs_ops[6]++;
          end
        end
        default: begin  // staging word write
          rs_stg_we    = 1'b1;
          rs_stg_idx   = ss_idx_t'($urandom_range(0, 23));
          rs_stg_wdata = $urandom();
          stg          = ss_word_write(stg, rs_stg_idx, rs_stg_wdata);
          rs_ops[7]++;
        end
      endcase
    end
    {rs_push, rs_pop, rs_upd, rs_spill, rs_fill, rs_stg_we} = '0;
    foreach (rs_ops[k])
    chk(rs_ops[k] > 0, $sformatf("random stack: operation kind %0d never ran", k));
    $display("od_trap_tb: random stack operations %p", rs_ops);
    rs_done = 1'b1;
  end

  // -----------------------------------------------------------------------------------------------
  // Bench helpers
  // -----------------------------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;

  task automatic chk(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("MISMATCH t=%0t: %s", $time, what);
    end
  endtask

  // Quiet inputs of the next cycle (pulses end)
  task automatic idle_inputs();
    trap_req   = '0;
    refetch    = 1'b0;
    refetch_pc = '0;
    serial_e2w = 1'b0;
    e2_any     = 1'b0;
    w_any      = 1'b0;
    e2_adv     = 1'b1;
    w_adv      = 1'b1;
    w_retire   = 1'b0;
    w_next_pc  = '0;
    vec_done   = 1'b0;
    vec_valid  = 1'b0;
    irq_req    = 1'b0;
    csr_wr     = '0;
    csr_rd_req = '0;
  endtask

  // Advance one cycle: inputs of the next cycle start from quiet
  task automatic step();
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  task automatic settle();
    #1;
  endtask

  // A CSR instruction commits at W (serializing, alone), then one empty cycle
  task automatic csr_write(input logic [11:0] a, input word_t d);
    csr_wr.we    = 1'b1;
    csr_wr.addr  = a;
    csr_wr.wdata = d;
    w_any        = 1'b1;
    w_retire     = 1'b1;
    serial_e2w   = 1'b1;
    w_next_pc    = 32'h0000_0400;
    step();
  endtask

  task automatic csr_read(input logic [11:0] a, output word_t d);
    csr_rd_req.re   = 1'b1;
    csr_rd_req.addr = a;
    #1;
    d = csr_rdata;
  endtask

  // One ordinary instruction leaves W with next PC npc
  task automatic retire(input word_t npc);
    w_any     = 1'b1;
    w_retire  = 1'b1;
    w_next_pc = npc;
    step();
  endtask

  function automatic word_t vec(input int id);
    return Vtab + 32'(4 * id);
  endfunction

  function automatic word_t cause_of(input int id);
    return 32'h8000_0000 | 32'(16 + id);
  endfunction

  // The handler's first instruction is in E2 for one cycle: the entry is final, the claim of id
  // follows in the next cycle (the cycle returned in)
  task automatic first_e2(input int id);
    e2_any = 1'b1;
    settle();
    chk(!claim, "no claim before the handler's first instruction is in E2");
    step();
    chk(claim && claim_id == 7'(id), $sformatf(
        "claim of %0d after the first handler instruction is in E2 (claim %b id %0d)",
        id,
        claim,
        claim_id
        ));
  endtask

  // Take of id with one old instruction leaving W (return PC ret), no late arrival, up to the
  // push; returns in the first FIRST cycle
  task automatic take_to_first(input int id, input int prio, input word_t ret);
    irq_req    = 1'b1;
    cand_valid = 1'b1;
    cand_id    = 7'(id);
    cand_prio  = 4'(prio);
    w_any      = 1'b1;
    w_retire   = 1'b1;
    w_next_pc  = ret;
    settle();
    chk(irq_kill, "take");
    step();
    chk(redirect.valid && redirect.cause == REDIR_VECTOR && redirect.pc == vec(id), "vector");
    step();
    vec_done = 1'b1;
    step();
    chk(irq_enter && !claim && irq_mepc == ret, $sformatf("push without a claim, mepc %h", irq_mepc
        ));
    step();
  endtask

  // Take with one old instruction in W and one in E2 (cycle c), return PC ret. The controller
  // keeps requesting the same source during the entry. Checks the cycle-by-cycle table.
  task automatic take_entry(input int id, input int prio, input word_t ret, input bit late_hi,
                            input int late_id, input int late_prio);
    int exp_id;
    int exp_prio;
    exp_id     = late_hi ? late_id : id;
    exp_prio   = late_hi ? late_prio : prio;
    // cycle c: W holds an old instruction (leaves now), E2 holds one (moves to W)
    irq_req    = 1'b1;
    cand_valid = 1'b1;
    cand_id    = 7'(id);
    cand_prio  = 4'(prio);
    w_any      = 1'b1;
    e2_any     = 1'b1;
    w_retire   = 1'b1;
    w_next_pc  = ret - 4;
    settle();
    chk(irq_kill, "irq_kill at the take");
    chk(!issue_hold, "issue_hold is a register: 0 in the take cycle");
    step();
    // c+1: redirect to the vector; the old instruction from E2 commits
    chk(redirect.valid && redirect.cause == REDIR_VECTOR && redirect.pc == vec(id), $sformatf(
        "vector redirect %h", redirect.pc));
    chk(issue_hold, "issue_hold after the take");
    w_any      = 1'b1;
    w_retire   = 1'b1;
    w_next_pc  = ret;
    cand_valid = 1'b1;
    if (late_hi) begin
      irq_req   = 1'b1;
      cand_id   = 7'(late_id);
      cand_prio = 4'(late_prio);
    end
    step();
    if (late_hi) begin
      chk(redirect.valid && redirect.cause == REDIR_VECTOR && redirect.pc == vec(late_id),
          "late-arrival vector redirect");
      step();  // F1 of the new vector line
    end
    // c+2: F2 reads the vector word; drain complete
    vec_done = 1'b1;
    settle();
    chk(!irq_enter && !claim, "no push before the vector word is read");
    step();
    // c+3: push (the claim waits for the handler's first instruction in E2)
    chk(irq_enter && !claim && ctx_clear && issue_hold, $sformatf(
        "push (enter %b claim %b)", irq_enter, claim));
    chk(irq_mepc == ret, $sformatf("entry mepc %h", irq_mepc));
    step();
    // handler: state FIRST
    chk(!issue_hold, "issue released after the push");
    chk(mepc == ret, $sformatf("mepc %h after the entry", mepc));
    chk(mcause == (32'h8000_0000 | 32'(16 + exp_id)), $sformatf("mcause %h", mcause));
    chk(level == 4'(exp_prio), "odlevel is the entered priority");
    chk(priv == 2'b11 && mie_bit && mpie_bit, "machine mode, MIE = 1, MPIE = 1");
    chk(intr_mark && !intr_ovf && intr_id == 7'(exp_id) && intr_prio == 4'(exp_prio),
        "mark of the first handler instruction");
    cand_valid = 1'b0;
    first_e2(exp_id);
    retire(32'h0000_2004);
    chk(!intr_mark, "mark only on the first instruction");
  endtask

  // MRET in W at pc
  task automatic mret(input word_t pc);
    trap_req.mret = 1'b1;
    trap_req.pc   = pc;
    w_any         = 1'b1;
    w_retire      = 1'b1;
    serial_e2w    = 1'b1;
    settle();
  endtask

  // -----------------------------------------------------------------------------------------------
  // Sequences
  // -----------------------------------------------------------------------------------------------
  word_t saved[SS_WORDS];
  word_t w;

  initial begin
    idle_inputs();
    cand_valid = 1'b0;
    cand_id    = '0;
    cand_prio  = '0;
    ctx_in     = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    step();

    // Setup: mtvec, mie.MEIE and MTIE, vector table, MIE
    csr_write(CSR_MTVEC, Mtvec);
    csr_write(CSR_MIE, 32'h0000_0880);
    csr_write(CSR_ODVTAB, Vtab | 32'h1FF);
    csr_read(CSR_ODVTAB, w);
    chk(w == Vtab, $sformatf("odvtab WARL read %h", w));
    step();
    csr_write(CSR_MSTATUS, 32'h0000_1808);
    retire(32'h0000_0200);

    // 1. Entry and pop
    ctx_in.lp_count[0] = 32'd7;
    ctx_in.acc[2]      = 40'h12_3456_789A;
    take_entry(5, 3, 32'h0000_0208, 1'b0, 0, 0);
    csr_read(CSR_ODSSCTL, w);
    chk(w[3:0] == 4'd1 && w[7:4] == 4'(Depth) && w[16] == 1'b0, $sformatf("odssctl %h", w));
    step();
    csr_write(CSR_ODSSIDX, 32'(SSW_RET_PC));
    csr_read(CSR_ODSSDATA, w);
    chk(w == 32'h0000_0208, $sformatf("window return PC %h", w));
    step();
    csr_write(CSR_ODSSIDX, 32'(SSW_ACC2L));
    csr_read(CSR_ODSSDATA, w);
    chk(w == 32'h3456_789A, $sformatf("window acc2 low %h", w));
    step();
    csr_write(CSR_ODSSIDX, 32'(SSW_STATUS));
    csr_read(CSR_ODSSDATA, w);
    chk(w[6:0] == 7'd5 && w[11:8] == 4'd0 && w[13:12] == 2'b11, $sformatf("window status %h", w));
    step();
    ctx_in = '0;
    mret(32'h0000_2010);
    chk(irq_return && ctx_restore && !trap_mret && !mret_chain && mret_next_pc == 32'h208,
        "interrupt return pops");
    chk(ctx_out.lp_count[0] == 32'd7 && ctx_out.acc[2] == 40'h12_3456_789A, "restored context");
    step();
    chk(redirect.valid && redirect.cause == REDIR_XRET && redirect.pc == 32'h208, "XRET redirect");
    chk(complete && complete_id == 7'd5, "complete of the popped ID");
    chk(level == 4'd0 && mie_bit && priv == 2'b11, "level restored, MIE = 1");
    chk(mepc == '0, "mepc restored");
    step();

    // 2. Tail chain
    retire(32'h0000_0300);
    take_entry(5, 3, 32'h0000_0308, 1'b0, 0, 0);
    cand_valid = 1'b1;
    cand_id    = 7'd9;
    cand_prio  = 4'd4;
    mret(32'h0000_2020);
    chk(mret_chain && irq_chain && ctx_clear && !irq_return && intr_id == 7'd9 && intr_prio == 4'd4,
        "tail chain at the MRET");
    chk(mret_next_pc == vec(9), "chain next PC is the vector entry");
    step();
    chk(redirect.valid && redirect.cause == REDIR_VECTOR && redirect.pc == vec(9), "chain vector");
    chk(!claim && complete && complete_id == 7'd5, "complete at the chain, no claim yet");
    chk(level == 4'd4 && mcause == (32'h8000_0000 | 32'd25), "chain level and mcause");
    chk(!intr_mark, "no mark after a chain");
    irq_req = 1'b1;  // the chained source itself: neither a late arrival nor a take
    settle();
    chk(!irq_kill && !irq_chain, "no late arrival of the chained source");
    cand_valid = 1'b0;
    step();
    vec_done = 1'b1;
    step();
    chk(claim && claim_id == 7'd9, "claim of the chained source after its vector read");
    step();
    chk(!intr_mark, "no mark after a chain (handler)");
    retire(32'h0000_2104);
    mret(32'h0000_2108);
    chk(irq_return && mret_next_pc == 32'h308, "pop after the chain");
    step();
    chk(complete && complete_id == 7'd9 && level == 4'd0, "complete of the chained ID");
    step();

    // 2b. No chain: candidate of a disabled class (software, MSIE = 0), then one at the threshold
    retire(32'h0000_0320);
    take_entry(5, 3, 32'h0000_0328, 1'b0, 0, 0);
    cand_valid = 1'b1;
    cand_id    = 7'(Cfg.irq_sources + 2);
    cand_prio  = 4'd9;
    mret(32'h0000_2030);
    chk(irq_return && !mret_chain, "no chain into a disabled class");
    step();
    step();
    csr_write(CSR_ODTHRESH, 32'd4);
    retire(32'h0000_0340);
    cand_valid = 1'b0;
    chk(thresh == 4'd4, "odthresh written");
    take_entry(5, 6, 32'h0000_0348, 1'b0, 0, 0);
    cand_valid = 1'b1;
    cand_id    = 7'd9;
    cand_prio  = 4'd4;
    mret(32'h0000_2040);
    chk(irq_return && !mret_chain, "no chain at the threshold");
    cand_prio = 4'd5;
    settle();
    chk(mret_chain, "chain above the threshold and the saved level");
    cand_prio = 4'd4;
    step();
    cand_valid = 1'b0;
    step();
    csr_write(CSR_ODTHRESH, 32'd0);

    // 3. Cancel: an old instruction faults at W
    retire(32'h0000_0500);
    irq_req    = 1'b1;
    cand_valid = 1'b1;
    cand_id    = 7'd3;
    cand_prio  = 4'd2;
    w_any      = 1'b1;
    e2_any     = 1'b1;
    w_retire   = 1'b1;
    w_next_pc  = 32'h504;
    settle();
    chk(irq_kill, "take");
    step();
    trap_req.exc   = 1'b1;
    trap_req.cause = EXC_LOAD_ACCESS;
    trap_req.pc    = 32'h504;
    trap_req.tval  = 32'hdead_0000;
    w_any          = 1'b1;
    w_retire       = 1'b1;
    settle();
    chk(trap_enter && flush, "exception of the old instruction");
    step();
    chk(redirect.valid && redirect.cause == REDIR_TRAP && redirect.pc == Mtvec, "trap redirect");
    chk(!issue_hold && !claim, "entry cancelled");
    vec_done = 1'b0;
    repeat (3) begin
      chk(!claim && !irq_enter, "nothing pushed after a cancel");
      step();
    end
    csr_read(CSR_ODSSCTL, w);
    chk(w[16] && w[3:0] == 4'd0, "EXC set by the exception, stack empty");
    step();
    mret(32'h0000_0120);
    chk(trap_mret && !irq_return && mret_next_pc == 32'h504, "exception return is a standard MRET");
    step();
    csr_read(CSR_ODSSCTL, w);
    chk(!w[16], "EXC cleared by the exception return");
    step();
    csr_write(CSR_MSTATUS, 32'h0000_1808);

    // 4. Late arrival
    retire(32'h0000_0600);
    take_entry(5, 3, 32'h0000_0608, 1'b1, 12, 7);
    mret(32'h0000_2200);
    step();
    chk(complete && complete_id == 7'd12 && level == 4'd0, "complete of the late source");
    step();

    // 4b. Refetch of an old instruction during the entry: the entry goes on, the vector
    // redirect is registered again, the return PC is the refetch PC
    retire(32'h0000_0880);
    irq_req    = 1'b1;
    cand_valid = 1'b1;
    cand_id    = 7'd6;
    cand_prio  = 4'd2;
    w_any      = 1'b1;
    e2_any     = 1'b1;
    w_retire   = 1'b1;
    w_next_pc  = 32'h884;
    settle();
    chk(irq_kill, "take before a refetch");
    step();
    refetch    = 1'b1;
    refetch_pc = 32'h0000_0860;  // loop start
    w_any      = 1'b1;
    w_retire   = 1'b1;
    w_next_pc  = 32'h0000_0860;
    vec_done   = 1'b1;  // the first vector read is superseded
    settle();
    chk(flush && !trap_enter, "refetch at W during the entry");
    step();
    chk(redirect.valid && redirect.cause == REDIR_VECTOR && redirect.pc == vec(6),
        "vector redirect again after the refetch");
    step();
    vec_done = 1'b1;
    step();
    chk(irq_enter && !claim && irq_mepc == 32'h860, $sformatf(
        "push after the refetch, mepc %h", irq_mepc));
    cand_valid = 1'b0;  // the entered source is in service: no longer a candidate
    step();
    first_e2(6);
    retire(32'h0000_2004);
    mret(32'h0000_2008);
    chk(irq_return && mret_next_pc == 32'h860, $sformatf(
        "return to the refetch PC ret %b std %b ufl %b chain %b npc %h",
        irq_return,
        trap_mret,
        mret_ufl,
        mret_chain,
        mret_next_pc
        ));
    step();
    step();

    // 4c. Take in the cycle after a pop (pipeline empty): the return PC is the popped one
    retire(32'h0000_0a00);
    take_entry(8, 5, 32'h0000_0a08, 1'b0, 0, 0);
    retire(32'h0000_0b00);
    take_entry(13, 9, 32'h0000_0b08, 1'b0, 0, 0);
    mret(32'h0000_2500);
    chk(irq_return && mret_next_pc == 32'hb08, "pop of the nested entry");
    step();
    chk(redirect.valid && redirect.cause == REDIR_XRET && level == 4'd5, "back to level 5");
    irq_req    = 1'b1;
    cand_valid = 1'b1;
    cand_id    = 7'd14;
    cand_prio  = 4'd7;
    settle();
    chk(irq_kill, "take right after the pop");
    step();
    chk(redirect.valid && redirect.cause == REDIR_VECTOR && redirect.pc == vec(14),
        "vector after the XRET");
    step();
    vec_done = 1'b1;
    step();
    chk(irq_enter && irq_mepc == 32'hb08, $sformatf("push after the pop, mepc %h", irq_mepc));
    cand_valid = 1'b0;
    step();
    first_e2(14);
    retire(32'h0000_2004);
    mret(32'h0000_2600);
    chk(irq_return && mret_next_pc == 32'hb08, "pop to the first handler");
    step();
    step();
    mret(32'h0000_2700);
    chk(irq_return && mret_next_pc == 32'ha08, "pop to the interrupted code");
    step();
    step();

    // 4d. Late arrival in FIRST after an entry, nothing of the handler in E2 or W: replacement
    retire(32'h0000_0c00);
    take_to_first(8, 3, 32'h0000_0c08);
    chk(intr_mark && intr_id == 7'd8 && level == 4'd3, "mark pending after the push");
    irq_req   = 1'b1;
    cand_id   = 7'd12;
    cand_prio = 4'd7;
    settle();
    chk(irq_kill && irq_chain && !complete && !ctx_clear && !irq_enter && irq_mcause == cause_of(12
        ), "replacement in FIRST: D and E1 killed, chain update");
    step();
    chk(redirect.valid && redirect.cause == REDIR_VECTOR && redirect.pc == vec(12),
        "vector of the replacing source");
    chk(issue_hold && !claim && !complete, "issue hold after the replacement, no claim");
    chk(level == 4'd7 && mcause == cause_of(12), "odlevel and mcause of the replacing source");
    chk(intr_mark && intr_id == 7'd12 && intr_prio == 4'd7,
        "the mark carries the replacing source");
    step();
    chk(!issue_hold, "issue hold for one cycle");
    vec_done = 1'b1;
    step();
    cand_valid = 1'b0;
    first_e2(12);
    retire(32'h0000_3004);
    chk(!intr_mark, "mark consumed");
    mret(32'h0000_3010);
    chk(irq_return && mret_next_pc == 32'hc08, "pop of the replaced entry to the interrupted code");
    step();
    chk(complete && complete_id == 7'd12 && level == 4'd0, "complete of the replacing source");
    step();

    // 4e. Take in FIRST with the handler's first instruction in E2: it is an old instruction,
    // commits with the first entry's mark, the nested entry returns after it
    retire(32'h0000_0d00);
    take_to_first(8, 3, 32'h0000_0d08);
    e2_any     = 1'b1;
    irq_req    = 1'b1;
    cand_valid = 1'b1;
    cand_id    = 7'd13;
    cand_prio  = 4'd9;
    settle();
    chk(irq_kill && !irq_chain, "take in FIRST with the handler's first instruction in E2");
    step();
    chk(claim && claim_id == 7'd8, "claim of the first source (its entry is final)");
    chk(redirect.valid && redirect.cause == REDIR_VECTOR && redirect.pc == vec(13),
        "nested vector");
    chk(issue_hold, "issue hold of the nested entry");
    w_any     = 1'b1;
    w_retire  = 1'b1;
    w_next_pc = 32'h0000_2004;
    settle();
    chk(intr_mark && intr_id == 7'd8 && intr_prio == 4'd3,
        "the old handler instruction carries the first entry's mark");
    step();
    chk(!intr_mark, "first mark consumed");
    vec_done = 1'b1;
    step();
    chk(irq_enter && !claim && irq_mepc == 32'h2004 && irq_mcause == cause_of(13), $sformatf(
        "nested push after the first handler instruction, mepc %h", irq_mepc));
    step();
    chk(intr_mark && intr_id == 7'd13 && level == 4'd9, "nested mark and level");
    cand_valid = 1'b0;
    first_e2(13);
    retire(32'h0000_3104);
    mret(32'h0000_3108);
    chk(irq_return && mret_next_pc == 32'h2004, "pop to the first handler");
    step();
    chk(complete && complete_id == 7'd13 && level == 4'd3, "complete of the nested source");
    step();
    mret(32'h0000_2008);
    chk(irq_return && mret_next_pc == 32'hd08, "pop to the interrupted code");
    step();
    chk(complete && complete_id == 7'd8 && level == 4'd0, "complete of the first source");
    step();

    // 4f. Late arrival in the push cycle: the push enters the new source
    retire(32'h0000_0e00);
    irq_req    = 1'b1;
    cand_valid = 1'b1;
    cand_id    = 7'd8;
    cand_prio  = 4'd3;
    w_any      = 1'b1;
    w_retire   = 1'b1;
    w_next_pc  = 32'h0000_0e08;
    settle();
    chk(irq_kill, "take before a late arrival in p");
    step();
    step();
    vec_done = 1'b1;
    step();
    irq_req   = 1'b1;
    cand_id   = 7'd14;
    cand_prio = 4'd10;
    settle();
    chk(irq_enter && !irq_kill && !irq_chain && irq_mcause == cause_of(14) && irq_mepc == 32'he08,
        "late arrival in the push cycle: the push enters the new source");
    step();
    chk(redirect.valid && redirect.cause == REDIR_VECTOR && redirect.pc == vec(14),
        "vector of the late source after p");
    chk(issue_hold && level == 4'd10 && mcause == cause_of(14),
        "issue hold, odlevel and mcause of the late source");
    chk(intr_mark && intr_id == 7'd14 && intr_prio == 4'd10, "mark of the late source");
    step();
    vec_done = 1'b1;
    step();
    cand_valid = 1'b0;
    first_e2(14);
    retire(32'h0000_3204);
    mret(32'h0000_3208);
    chk(irq_return && mret_next_pc == 32'he08, "pop of the late source's entry");
    step();
    chk(complete && complete_id == 7'd14 && level == 4'd0, "complete of the late source");
    step();

    // 4g. Late arrival into a chain, then a take in FIRST after the chain's vector read with the
    // pipeline empty: the nested entry returns to the chained handler's address
    retire(32'h0000_0f00);
    take_entry(5, 3, 32'h0000_0f08, 1'b0, 0, 0);
    cand_valid = 1'b1;
    cand_id    = 7'd9;
    cand_prio  = 4'd4;
    mret(32'h0000_2020);
    chk(mret_chain && intr_id == 7'd9, "chain to 9");
    step();
    chk(redirect.valid && redirect.cause == REDIR_VECTOR && redirect.pc == vec(9), "chain vector");
    chk(complete && complete_id == 7'd5 && !claim, "complete of 5, no claim while provisional");
    irq_req   = 1'b1;
    cand_id   = 7'd11;
    cand_prio = 4'd6;
    settle();
    chk(irq_kill && irq_chain && !ctx_clear && irq_mcause == cause_of(11),
        "late arrival into the chain");
    step();
    chk(redirect.valid && redirect.cause == REDIR_VECTOR && redirect.pc == vec(11),
        "vector of the late source");
    chk(level == 4'd6 && !complete && !claim, "odlevel of the late source, no claim");
    chk(!intr_mark && intr_id == 7'd11 && intr_prio == 4'd6,
        "no mark after a chain; the record's chained source is the late one");
    cand_valid = 1'b0;
    step();
    vec_done = 1'b1;
    step();
    chk(claim && claim_id == 7'd11, "claim of the final chained source");
    vec_valid = 1'b1;
    vec_pc    = 32'h0000_4000;
    step();
    irq_req    = 1'b1;
    cand_valid = 1'b1;
    cand_id    = 7'd13;
    cand_prio  = 4'd9;
    settle();
    chk(irq_kill && !irq_chain, "take in FIRST after the chain's vector read");
    step();
    chk(redirect.valid && redirect.cause == REDIR_VECTOR && redirect.pc == vec(13),
        "vector of the nested source");
    step();
    vec_done = 1'b1;
    step();
    chk(irq_enter && irq_mepc == 32'h4000, $sformatf(
        "nested push returns to the chained handler, mepc %h", irq_mepc));
    step();
    chk(intr_mark && intr_id == 7'd13, "nested mark");
    cand_valid = 1'b0;
    first_e2(13);
    retire(32'h0000_5004);
    mret(32'h0000_5008);
    chk(irq_return && mret_next_pc == 32'h4000, "pop to the chained handler");
    step();
    chk(complete && complete_id == 7'd13 && level == 4'd6, "complete of the nested source");
    step();
    retire(32'h0000_4004);
    chk(!intr_mark, "no mark on the chained handler's first instruction");
    mret(32'h0000_4008);
    chk(irq_return && mret_next_pc == 32'hf08, "pop of the chained entry");
    step();
    chk(complete && complete_id == 7'd11 && level == 4'd0, "complete of the chained source");
    step();

    // 5. Overflow, spill, underflow, fill
    for (int k = 0; k < Depth; k++) begin
      retire(32'h0000_0700 + 32'(16 * k));
      take_entry(20 + k, 1 + k, 32'h0000_0708 + 32'(16 * k), 1'b0, 0, 0);
    end
    csr_read(CSR_ODSSCTL, w);
    chk(w[3:0] == 4'(Depth), "stack full");
    step();
    retire(32'h0000_0800);
    irq_req    = 1'b1;
    cand_valid = 1'b1;
    cand_id    = 7'd30;
    cand_prio  = 4'(Depth + 2);
    settle();
    chk(irq_kill, "take with a full stack");
    step();
    chk(redirect.valid && redirect.cause == REDIR_TRAP && redirect.pc == Mtvec,
        "overflow redirect");
    chk(trap_enter && trap_mcause == 32'd24 && trap_mtval == 32'd30 && trap_mepc == 32'h800,
        $sformatf("overflow entry cause %0d mtval %0d mepc %h", trap_mcause, trap_mtval, trap_mepc
        ));
    chk(issue_hold && !claim, "overflow: no claim");
    step();
    chk(intr_mark && intr_ovf && intr_id == 7'd30, "overflow mark");
    retire(32'h0000_0104);
    // spill handler: read the oldest entry, SPILL
    for (int i = 0; i < SS_WORDS; i++) begin
      csr_write(CSR_ODSSIDX, 32'(i));
      csr_read(CSR_ODSSDATA, saved[i]);
      step();
    end
    chk(saved[SSW_RET_PC] == 32'h708 && saved[SSW_STATUS][6:0] == 7'd20, "spilled oldest entry");
    // CSRRS-style: the written value keeps EXC (a plain write of SPILL alone would clear it)
    csr_read(CSR_ODSSCTL, w);
    step();
    csr_write(CSR_ODSSCTL, w | 32'h0100_0000);
    csr_read(CSR_ODSSCTL, w);
    chk(w[3:0] == 4'(Depth - 1) && w[15:8] == 8'd1 && w[16], "after SPILL");
    step();
    mret(32'h0000_0180);
    chk(trap_mret && mret_next_pc == 32'h800, "overflow handler returns as an exception");
    step();
    chk(redirect.pc == 32'h800, "back to the interrupt point");
    step();
    // the interrupt is taken again (now a free entry)
    take_entry(30, Depth + 2, 32'h0000_0800, 1'b0, 0, 0);
    // return from all hardware entries
    for (int k = Depth; k > 0; k--) begin
      mret(32'h0000_2300);
      chk(irq_return, $sformatf("pop %0d", k));
      step();
      step();
    end
    csr_read(CSR_ODSSCTL, w);
    chk(w[3:0] == 4'd0 && w[15:8] == 8'd1, "hardware stack empty, one spilled");
    step();
    mret(32'h0000_2400);
    chk(
        mret_ufl && trap_enter && trap_mcause == 32'd25 && trap_mtval == 0 &&
        trap_mepc == 32'h2400 && !irq_return && !trap_mret,
        "underflow at the MRET");
    step();
    chk(redirect.valid && redirect.cause == REDIR_TRAP, "underflow redirect");
    step();
    // fill handler: write the staging entry, FILL, return to the MRET
    for (int i = 0; i < SS_WORDS; i++) begin
      csr_write(CSR_ODSSIDX, 32'(i));
      csr_write(CSR_ODSSDATA, saved[i]);
    end
    csr_write(CSR_ODSSCTL, 32'h0201_0000);
    csr_read(CSR_ODSSCTL, w);
    chk(w[3:0] == 4'd1 && w[15:8] == 8'd0 && w[16], "after FILL");
    step();
    for (int i = 0; i < SS_WORDS; i++) begin
      csr_write(CSR_ODSSIDX, 32'(i));
      csr_read(CSR_ODSSDATA, w);
      chk(w == saved[i], $sformatf("filled word %0d %h %h", i, w, saved[i]));
      step();
    end
    mret(32'h0000_0190);
    chk(trap_mret && mret_next_pc == 32'h2400, "fill handler returns to the MRET");
    step();
    step();
    mret(32'h0000_2400);
    chk(irq_return && mret_next_pc == 32'h708, "the MRET pops the filled entry");
    step();
    chk(complete && complete_id == 7'd20, "complete of the filled entry's source");
    step();

    repeat (3) step();
    wait (rs_done);
    $display("od_trap_tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #200000;
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
