// od_hwloop: two nested zero-overhead hardware loops. Specification: doc/hwloop.rst.
// Architectural state (start, end, count per loop; odlbctl lock mode) changes at commit only:
// LPSETUP/LPSETUPI, CSR writes, and the loop-end check of both W instructions in age order,
// which decrements the count. Fetch side: a copy of start, last = end - 2 and count per loop,
// written speculatively when a loop setup leaves E1, and the back edges fetch has taken that have
// not left W (infl); fetch sees arm = fcount - infl > 1, fstart and flast, all registered. On
// every redirect the copy is rebuilt from the committed state or a surviving setup in E2. A
// committed instruction whose back edge differs from fetch's mark, and every serializing change
// of loop or loop-buffer state, requests a refetch (cm_redirect_o, through od_trap).
// Shadow stack: the committed state is the saved context (ss_*_o); a restore loads it and a
// clear zeroes both counts and the lock mode at the end of a cycle in which nothing commits. A
// rebuild for an interrupt vector redirect (rb_vector_i) disarms fetch until the next other
// redirect, so the handler takes no back edge before its own loop setup.
// Latency: CSR reads combinational in E1; W outputs combinational from W registers; state and
// fetch-side outputs change at the end of the E1-exit, commit or redirect cycle.
// Handshakes: none; od_core follows each serializing loop-state write with a redirect.
module od_hwloop #(
    parameter od_pkg::od_cfg_t Cfg          = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             csr_rd_req_t = od_pkg::od_csr_rd_req_t,
    parameter type             csr_rd_rsp_t = od_pkg::od_csr_rd_rsp_t,
    parameter type             csr_wr_t     = od_pkg::od_csr_wr_t,
    parameter type             redirect_t   = od_pkg::od_redirect_t
) (
    // Clock and reset
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset
    // Fetch side (to od_fetch and od_loop_buffer; registers)
    output logic [od_pkg::NUM_HWLOOP-1:0] hwl_arm_o,  // next end: back edge
    output logic [od_pkg::NUM_HWLOOP-1:0][31:1] hwl_start_o,  // loop start
    output logic [od_pkg::NUM_HWLOOP-1:0][31:1] hwl_last_o,  // last parcel, end-2
    // From od_fetch
    input logic [od_pkg::NUM_HWLOOP-1:0] hwl_edge_i,  // F2 takes back edge
    input logic [od_pkg::NUM_HWLOOP-1:0] hwl_undo_i,  // refetch undoes it
    // E1 loop setup (from od_core_ex): leaves E1 this cycle, predicate true
    input logic e1_lp_wr_i,  // write the fetch-side copy
    input logic e1_lp_lid_i,  // its loop
    // Loop addresses are halfword aligned: bit 0 of start and last is not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input od_pkg::word_t e1_lp_start_i,  // pc + 4
    input od_pkg::word_t e1_lp_last_i,  // pc + offset - 2: last parcel
    /* verilator lint_on UNUSEDSIGNAL */
    input od_pkg::word_t e1_lp_count_i,  // forwarded count
    // E2 loop setup (from od_core)
    input logic e2_lp_valid_i,  // E2 holds a loop setup (not predicated off)
    input logic e2_lp_lid_i,  // its loop
    input logic e2_flush_i,  // E2 discarded this cycle
    // Rebuild (from od_core)
    input logic rb_valid_i,  // redirect in F1
    input logic rb_vector_i,  // ... and it is REDIR_VECTOR: disarm
    input logic [3:0][od_pkg::NUM_HWLOOP-1:0] rb_marks_i,  // surviving marks
    // E2 (age order)
    input od_pkg::word_t [od_pkg::NUM_SLOT-1:0] e2_end_pc_i,  // pc + length
    input logic w_load_i,  // E2/W register loads
    // W (age order)
    input logic [od_pkg::NUM_SLOT-1:0] w_commit_i,  // leaves W committed
    input logic [od_pkg::NUM_SLOT-1:0] w_taken_i,  // taken transfer
    input logic [od_pkg::NUM_SLOT-1:0][od_pkg::NUM_HWLOOP-1:0] w_mark_i,  // loop_end
    input logic w_lp_valid_i,  // LPSETUP commits
    input logic w_lp_lid_i,  // its loop
    // Loop addresses are halfword aligned: bit 0 of the setup's end is not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input od_pkg::word_t w_lp_end_i,  // its end
    /* verilator lint_on UNUSEDSIGNAL */
    input od_pkg::word_t w_lp_count_i,  // its count
    input logic w_lbctl_valid_i,  // LBCTL commits
    input logic [1:0] w_lbctl_op_i,  // its operation
    // CSR bus
    input csr_rd_req_t csr_rd_req_i,  // read in E1
    output csr_rd_rsp_t csr_rd_rsp_o,  // hit and data
    input csr_wr_t csr_wr_i,  // write at W
    // Commit results (to od_core and od_trap)
    output logic [od_pkg::NUM_SLOT-1:0] cm_edge_o,  // takes a back edge
    output od_pkg::word_t [od_pkg::NUM_SLOT-1:0] cm_next_pc_o,  // next PC if not taken
    output logic cm_kill_young_o,  // younger stays
    output redirect_t cm_redirect_o,  // refetch request
    // Loop-buffer control (to od_loop_buffer)
    output logic lb_lock_mode_o,  // odlbctl[0]
    output logic lb_unlock_all_o,  // clear every L
    output logic lb_inval_all_o,  // clear every V
    // Shadow stack (od_trap): committed context, restore and clear at the end of the cycle
    output od_pkg::word_t [od_pkg::NUM_HWLOOP-1:0] ss_start_o,  // loop start (bit 0 is 0)
    output od_pkg::word_t [od_pkg::NUM_HWLOOP-1:0] ss_end_o,  // loop end (bit 0 is 0)
    output od_pkg::word_t [od_pkg::NUM_HWLOOP-1:0] ss_count_o,  // remaining iterations
    output logic ss_lock_o,  // odlbctl lock mode
    input logic ss_restore_i,  // load the context below
    input od_pkg::word_t [od_pkg::NUM_HWLOOP-1:0] ss_start_i,  // loop start
    input od_pkg::word_t [od_pkg::NUM_HWLOOP-1:0] ss_end_i,  // loop end
    input od_pkg::word_t [od_pkg::NUM_HWLOOP-1:0] ss_count_i,  // remaining iterations
    input logic ss_lock_i,  // lock mode
    input logic ss_clear_i  // both counts and the lock mode to 0
);

  import od_pkg::*;
  import od_isa_pkg::*;

  localparam int unsigned NL = NUM_HWLOOP;
  localparam int unsigned NS = NUM_SLOT;
  localparam int unsigned InflW = 4;  // at most 11 marked instructions in flight

  typedef logic [31:1] hw_addr_t;  // halfword address
  typedef logic [InflW-1:0] infl_t;

  // LBCTL operations and odlbctl bits: od_isa_pkg (LB_*, ODLBCTL_*)

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_hwloop: illegal configuration");
  end
  if ((NL != 2) || (NS != 2)) begin : g_check_shape
    $error("od_hwloop: written for two loops and two slots");
  end

  // -----------------------------------------------------------------------------------------------
  // Architectural and fetch-side state
  // -----------------------------------------------------------------------------------------------
  hw_addr_t [NL-1:0]         start_q;
  hw_addr_t [NL-1:0]         end_q;
  word_t    [NL-1:0]         cnt_q;
  logic                      lock_q;
  infl_t    [NL-1:0]         infl_q;  // fetch back edges not yet out of W
  hw_addr_t [NL-1:0]         fstart_q;  // fetch-side copy of start
  hw_addr_t [NL-1:0]         flast_q;  // fetch-side copy of last
  word_t    [NL-1:0]         fcnt_q;  // fetch-side copy of count
  logic     [NL-1:0]         arm_q;
  logic                      disarm_q;  // the fetch side follows an interrupt vector redirect

  // W-stage copies, loaded with od_core's E2/W register
  word_t    [NS-1:0]         wend_q;  // pc + length
  logic     [NS-1:0][NL-1:0] wmatch_q;  // pc + length == end, compared in E2

  // -----------------------------------------------------------------------------------------------
  // CSR write decode (W). A CSR write is the commit of the older W instruction.
  // -----------------------------------------------------------------------------------------------
  logic     [NL-1:0]         wr_start;
  logic     [NL-1:0]         wr_end;
  logic     [NL-1:0]         wr_cnt;
  logic                      wr_lbctl;
  logic     [NL-1:0]         lp_sel;  // LPSETUP of loop i commits
  logic                      lp_zero;  // ... with count zero: skips the body

  always_comb begin
    wr_start[0] = csr_wr_i.we && (csr_wr_i.addr == CSR_LP0START);
    wr_end[0]   = csr_wr_i.we && (csr_wr_i.addr == CSR_LP0END);
    wr_cnt[0]   = csr_wr_i.we && (csr_wr_i.addr == CSR_LP0COUNT);
    wr_start[1] = csr_wr_i.we && (csr_wr_i.addr == CSR_LP1START);
    wr_end[1]   = csr_wr_i.we && (csr_wr_i.addr == CSR_LP1END);
    wr_cnt[1]   = csr_wr_i.we && (csr_wr_i.addr == CSR_LP1COUNT);
    wr_lbctl    = csr_wr_i.we && (csr_wr_i.addr == CSR_ODLBCTL);
    lp_sel[0]   = w_lp_valid_i && !w_lp_lid_i;
    lp_sel[1]   = w_lp_valid_i && w_lp_lid_i;
    lp_zero     = w_lp_valid_i && (w_lp_count_i == '0);
  end

  // -----------------------------------------------------------------------------------------------
  // State as the older W instruction sees it (after its own writes)
  // -----------------------------------------------------------------------------------------------
  word_t    [NL-1:0]         base_cnt;  // count before this cycle's decrements
  hw_addr_t [NL-1:0]         start_eff;
  hw_addr_t [NL-1:0]         end_new;  // end after this cycle's writes
  logic     [NS-1:0][NL-1:0] match;  // loop-end address match per instruction and loop

  always_comb begin
    for (int unsigned i = 0; i < NL; i++) begin
      if (lp_sel[i]) begin
        base_cnt[i]  = w_lp_count_i;
        start_eff[i] = wend_q[0][31:1];
        end_new[i]   = w_lp_end_i[31:1];
      end else begin
        base_cnt[i]  = wr_cnt[i] ? csr_wr_i.wdata : cnt_q[i];
        start_eff[i] = wr_start[i] ? csr_wr_i.wdata[31:1] : start_q[i];
        end_new[i]   = wr_end[i] ? csr_wr_i.wdata[31:1] : end_q[i];
      end
    end
  end

  // A loop setup cannot end its own new body (end > pc + 4); a CSR write of an end register by
  // the instruction itself is compared here, in W, for that instruction alone.
  always_comb begin
    for (int unsigned i = 0; i < NL; i++) begin
      if (lp_sel[i]) begin
        match[0][i] = 1'b0;
      end else if (wr_end[i]) begin
        match[0][i] = (wend_q[0][31:1] == csr_wr_i.wdata[31:1]);
      end else begin
        match[0][i] = wmatch_q[0][i];
      end
      match[1][i] = wmatch_q[1][i];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Loop-end check of both W instructions, older first, loop 0 before loop 1. The count flags are
  // decoded from the count itself, so no adder precedes the decision.
  // -----------------------------------------------------------------------------------------------
  logic [NL-1:0]         cnt_nz;  // count != 0
  logic [NL-1:0]         cnt_gt1;
  logic [NL-1:0]         cnt_gt2;
  logic [NS-1:0]         elig;  // may end a loop body
  logic [NS-1:0][NL-1:0] reach;  // reaches the end of an active loop: decrement
  logic [NS-1:0][NL-1:0] edge_taken;  // back edge

  // The flags of each source of base_cnt are decoded on their own and selected like base_cnt, so
  // the CSR address decode of the W write meets them after their reductions.
  typedef struct packed {
    logic gt2;
    logic gt1;
    logic nz;
  } cnt_flags_t;

  function automatic cnt_flags_t flags_of(word_t c);
    cnt_flags_t f;
    f.nz  = (c != '0);
    f.gt1 = (c > 32'd1);
    f.gt2 = (c > 32'd2);
    return f;
  endfunction

  cnt_flags_t          flags_lp;  // of the committing loop setup's count
  cnt_flags_t          flags_wr;  // of the CSR write data
  cnt_flags_t [NL-1:0] flags_q;  // of the architectural counts
  cnt_flags_t [NL-1:0] flags;  // of base_cnt

  assign flags_lp = flags_of(w_lp_count_i);
  assign flags_wr = flags_of(csr_wr_i.wdata);

  always_comb begin
    for (int unsigned i = 0; i < NL; i++) begin
      flags_q[i] = flags_of(cnt_q[i]);
      if (lp_sel[i]) begin
        flags[i] = flags_lp;
      end else if (wr_cnt[i]) begin
        flags[i] = flags_wr;
      end else begin
        flags[i] = flags_q[i];
      end
      cnt_nz[i]  = flags[i].nz;
      cnt_gt1[i] = flags[i].gt1;
      cnt_gt2[i] = flags[i].gt2;
    end
  end

  // The younger instruction sees the counts after the older one's decrements: a loop the older
  // one left (count 1 to 0) is inactive for it, even when the other loop's back edge brings it
  // to the same end again (shared end, one-instruction body).
  always_comb begin
    logic [NL-1:0] nz_young;  // count != 0 as the younger instruction sees it
    logic [NL-1:0] gt1_young;  // count > 1 as the younger instruction sees it
    elig[0]          = w_commit_i[0] && !w_taken_i[0] && !lp_zero;
    elig[1]          = w_commit_i[1] && !w_taken_i[1];
    reach[0][0]      = elig[0] && cnt_nz[0] && match[0][0];
    edge_taken[0][0] = reach[0][0] && cnt_gt1[0];
    reach[0][1]      = elig[0] && cnt_nz[1] && match[0][1] && !edge_taken[0][0];
    edge_taken[0][1] = reach[0][1] && cnt_gt1[1];
    for (int unsigned i = 0; i < NL; i++) begin
      nz_young[i]  = reach[0][i] ? cnt_gt1[i] : cnt_nz[i];
      gt1_young[i] = reach[0][i] ? cnt_gt2[i] : cnt_gt1[i];
    end
    reach[1][0]      = elig[1] && nz_young[0] && match[1][0];
    edge_taken[1][0] = reach[1][0] && gt1_young[0];
    reach[1][1]      = elig[1] && nz_young[1] && match[1][1] && !edge_taken[1][0];
    edge_taken[1][1] = reach[1][1] && gt1_young[1];
  end

  // -----------------------------------------------------------------------------------------------
  // Next PC, mismatch with fetch and refetch requests
  // -----------------------------------------------------------------------------------------------
  logic [NS-1:0] mismatch;
  logic          state_chg;  // the older instruction changes loop or loop-buffer state
  // rf_old kills the younger instruction, whose commit enters elig[1] and mismatch[1]; rf_old
  // reads only their [0] bits: no loop bit by bit (the Yosys elaboration checks it), Verilator
  // sees the vectors whole.
  /* verilator lint_off UNOPTFLAT */
  logic          rf_old;
  /* verilator lint_on UNOPTFLAT */
  logic          rf_young;

  always_comb begin
    for (int unsigned j = 0; j < NS; j++) begin
      cm_edge_o[j] = (edge_taken[j] != '0);
      if (edge_taken[j][0]) begin
        cm_next_pc_o[j] = {start_eff[0], 1'b0};
      end else if (edge_taken[j][1]) begin
        cm_next_pc_o[j] = {start_eff[1], 1'b0};
      end else if ((j == 0) && lp_zero) begin
        cm_next_pc_o[j] = {w_lp_end_i[31:1], 1'b0};
      end else begin
        cm_next_pc_o[j] = wend_q[j];
      end
      mismatch[j] = elig[j] && (edge_taken[j] != w_mark_i[j]);
    end
  end

  // A loop setup does not refetch: E1 wrote the fetch-side copy and redirected a close body or a
  // count of zero already.
  assign state_chg = w_lbctl_valid_i || (wr_start != '0) || (wr_end != '0) || (wr_cnt != '0) ||
                     wr_lbctl;
  assign rf_old = mismatch[0] || state_chg;
  assign rf_young = mismatch[1] && !rf_old;

  assign cm_kill_young_o = rf_old;

  always_comb begin
    cm_redirect_o       = '0;
    cm_redirect_o.valid = rf_old || rf_young;
    cm_redirect_o.pc    = rf_old ? cm_next_pc_o[0] : cm_next_pc_o[1];
    cm_redirect_o.cause = REDIR_LOOP;
  end

  // -----------------------------------------------------------------------------------------------
  // Architectural next state
  // -----------------------------------------------------------------------------------------------
  word_t    [NL-1:0] cnt_d;
  hw_addr_t [NL-1:0] start_d;
  hw_addr_t [NL-1:0] end_d;
  logic              lock_d;

  // A restore or a clear comes in a cycle in which nothing commits (asserted), so it replaces
  // the commit result instead of merging with it.
  always_comb begin
    for (int unsigned i = 0; i < NL; i++) begin
      logic [1:0] dec;
      dec        = 2'(reach[0][i]) + 2'(reach[1][i]);
      cnt_d[i]   = base_cnt[i] - word_t'(dec);
      start_d[i] = start_eff[i];
      end_d[i]   = end_new[i];
      if (ss_restore_i) begin
        cnt_d[i]   = ss_count_i[i];
        start_d[i] = ss_start_i[i][31:1];
        end_d[i]   = ss_end_i[i][31:1];
      end else if (ss_clear_i) begin
        cnt_d[i] = '0;
      end
    end
  end

  always_comb begin
    lock_d = lock_q;
    if (w_lbctl_valid_i && (w_lbctl_op_i == od_isa_pkg::LB_LOCK_OFF)) begin
      lock_d = 1'b0;
    end else if (w_lbctl_valid_i && (w_lbctl_op_i == od_isa_pkg::LB_LOCK_ON)) begin
      lock_d = 1'b1;
    end else if (wr_lbctl) begin
      lock_d = csr_wr_i.wdata[od_isa_pkg::ODLBCTL_LOCK];
    end
    if (ss_restore_i) begin
      lock_d = ss_lock_i;
    end else if (ss_clear_i) begin
      lock_d = 1'b0;
    end
  end

  // From the vector redirect on, the handler's lines are not locked with the interrupted mode.
  assign lb_lock_mode_o = lock_q && !disarm_q;
  assign lb_unlock_all_o = (w_lbctl_valid_i && (w_lbctl_op_i == od_isa_pkg::LB_UNLOCK)) ||
                           (wr_lbctl && csr_wr_i.wdata[od_isa_pkg::ODLBCTL_UNLOCK]);
  assign lb_inval_all_o  = (w_lbctl_valid_i && (w_lbctl_op_i == od_isa_pkg::LB_INVAL)) ||
                           (wr_lbctl && csr_wr_i.wdata[od_isa_pkg::ODLBCTL_INVAL]);

  // -----------------------------------------------------------------------------------------------
  // Fetch-side copy: written by a setup leaving E1, kept while that setup is in E2, else the
  // architectural next state (which includes the setup once it commits).
  // -----------------------------------------------------------------------------------------------
  logic     [NL-1:0] spec_wr;  // a setup of loop i leaves E1
  logic     [NL-1:0] pend;  // a setup of loop i that wrote the copy is in E2 and survives
  hw_addr_t [NL-1:0] fstart_d;
  hw_addr_t [NL-1:0] flast_d;
  word_t    [NL-1:0] fcnt_d;

  always_comb begin
    for (int unsigned i = 0; i < NL; i++) begin
      spec_wr[i] = e1_lp_wr_i && (e1_lp_lid_i == 1'(i));
      pend[i]    = e2_lp_valid_i && (e2_lp_lid_i == 1'(i)) && !e2_flush_i;
      if (spec_wr[i]) begin
        fstart_d[i] = e1_lp_start_i[31:1];
        flast_d[i]  = e1_lp_last_i[31:1];
        fcnt_d[i]   = e1_lp_count_i;
      end else if (pend[i]) begin
        fstart_d[i] = fstart_q[i];
        flast_d[i]  = flast_q[i];
        fcnt_d[i]   = fcnt_q[i];
      end else begin
        fstart_d[i] = start_d[i];
        flast_d[i]  = end_d[i] - hw_addr_t'(1);
        fcnt_d[i]   = cnt_d[i];
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Fetch-side next state: back edges in flight, rebuilt on a redirect
  // -----------------------------------------------------------------------------------------------
  typedef logic [InflW+1:0] infl_sum_t;  // two's complement, two bits wider than infl

  infl_t     [NL-1:0] infl_d;
  infl_sum_t [NL-1:0] infl_sum;  // infl + edge - undo - marks leaving W
  logic      [NL-1:0] infl_hold;  // no rebuild or loop-state write: the sum applies
  logic      [NL-1:0] arm_d;
  logic               disarm_d;

  always_comb begin
    for (int unsigned i = 0; i < NL; i++) begin
      logic [2:0] surv;
      logic [1:0] leave;
      // rebuild: the surviving E2 marks and the W marks that stay
      surv = 3'(rb_marks_i[0][i]) + 3'(rb_marks_i[1][i]) + 3'(rb_marks_i[2][i]) +
             3'(rb_marks_i[3][i]);
      leave = 2'(w_commit_i[0] && w_mark_i[0][i]) + 2'(w_commit_i[1] && w_mark_i[1][i]);
      infl_sum[i] = infl_sum_t'(infl_q[i]) + infl_sum_t'(hwl_edge_i[i]) -
                    infl_sum_t'(hwl_undo_i[i]) - infl_sum_t'(leave);
      infl_hold[i] = !rb_valid_i && !wr_cnt[i] && !ss_restore_i && !ss_clear_i;
      if (rb_valid_i) begin
        infl_d[i] = infl_t'(surv);
      end else if (!infl_hold[i]) begin
        infl_d[i] = '0;
      end else if (infl_sum[i][InflW+1]) begin
        // Cannot happen (every mark that leaves W was counted at its edge or at the last
        // rebuild); zero is what the next rebuild would give.
        infl_d[i] = '0;
      end else begin
        infl_d[i] = infl_sum[i][InflW-1:0];
      end
      // Every back edge in flight counts against fcount, also those taken for the instance
      // before a setup still in flight (on the setup or older instructions): arm is then
      // pessimistic until they leave W, never optimistic.
      // The F2 line of the cycle after a setup write was compared with the old flast in F1.
      arm_d[i] = !disarm_d && !spec_wr[i] && (fcnt_d[i] > (word_t'(infl_d[i]) + word_t'(1)));
    end
  end

  // Disarmed from a vector rebuild until the next rebuild of another redirect or a loop setup
  // leaving E1 (the handler's; the push has zeroed both counts by then)
  assign disarm_d = rb_valid_i ? rb_vector_i : (disarm_q && !e1_lp_wr_i);

  // -----------------------------------------------------------------------------------------------
  // Registers
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q  <= '0;
      end_q    <= '0;
      cnt_q    <= '0;
      lock_q   <= 1'b0;
      infl_q   <= '0;
      fstart_q <= '0;
      flast_q  <= '1;
      fcnt_q   <= '0;
      arm_q    <= '0;
      disarm_q <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < NL; i++) begin
        start_q[i] <= start_d[i];
        end_q[i]   <= end_d[i];
      end
      cnt_q    <= cnt_d;
      lock_q   <= lock_d;
      infl_q   <= infl_d;
      fstart_q <= fstart_d;
      flast_q  <= flast_d;
      fcnt_q   <= fcnt_d;
      arm_q    <= arm_d;
      disarm_q <= disarm_d;
    end
  end

  // W copies of the E2 end PCs and their match with the end registers (the end as it is after
  // this cycle's writes, so the match is right whatever enters W).
  always_ff @(posedge clk_i) begin
    if (w_load_i) begin
      for (int unsigned j = 0; j < NS; j++) begin
        wend_q[j] <= e2_end_pc_i[j];
        for (int unsigned i = 0; i < NL; i++) begin
          wmatch_q[j][i] <= (e2_end_pc_i[j][31:1] == end_d[i]);
        end
      end
    end
  end

  assign hwl_arm_o   = arm_q;
  assign hwl_start_o = fstart_q;
  assign hwl_last_o  = flast_q;

  always_comb begin
    for (int unsigned i = 0; i < NL; i++) begin
      ss_start_o[i] = {start_q[i], 1'b0};
      ss_end_o[i]   = {end_q[i], 1'b0};
      ss_count_o[i] = cnt_q[i];
    end
    ss_lock_o = lock_q;
  end

  // -----------------------------------------------------------------------------------------------
  // CSR read (E1): CSR instructions are serializing, so the committed state is current.
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    csr_rd_rsp_o       = '0;
    csr_rd_rsp_o.hit   = csr_rd_req_i.re;
    csr_rd_rsp_o.rdata = '0;
    unique case (csr_rd_req_i.addr)
      CSR_LP0START: csr_rd_rsp_o.rdata = {start_q[0], 1'b0};
      CSR_LP0END:   csr_rd_rsp_o.rdata = {end_q[0], 1'b0};
      CSR_LP0COUNT: csr_rd_rsp_o.rdata = cnt_q[0];
      CSR_LP1START: csr_rd_rsp_o.rdata = {start_q[1], 1'b0};
      CSR_LP1END:   csr_rd_rsp_o.rdata = {end_q[1], 1'b0};
      CSR_LP1COUNT: csr_rd_rsp_o.rdata = cnt_q[1];
      CSR_ODLBCTL:  csr_rd_rsp_o.rdata = word_t'(lock_q);
      default:      csr_rd_rsp_o.hit = 1'b0;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_edge_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hwl_edge_i))
  else $error("od_hwloop: back edges of both loops in one cycle");

  a_edge_not_rb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rb_valid_i |-> (hwl_edge_i == '0))
  else $error("od_hwloop: back edge taken by a killed F2 line");

  a_mark_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      w_mark_i[0]
  ) && $onehot0(
      w_mark_i[1]
  ))
  else $error("od_hwloop: instruction marked with both loops");

  a_kill_young :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cm_kill_young_o |-> !w_commit_i[1])
  else $error("od_hwloop: younger instruction committed behind a loop refetch");

  a_serial_alone :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (w_lp_valid_i || w_lbctl_valid_i || csr_wr_i.we) |-> !w_commit_i[1]
  )
  else $error("od_hwloop: loop setup, LBCTL or CSR write not alone in W");

  for (genvar i = 0; i < NL; i++) begin : g_a_infl
    a_infl_range :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni) infl_hold[i] |-> (infl_sum[i][InflW+1:InflW] == 2'b00)
    )
    else $error("od_hwloop: in-flight back-edge count out of range");
  end

  a_setup_not_rb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(e1_lp_wr_i && rb_valid_i))
  else $error("od_hwloop: loop setup leaves E1 in a redirect cycle");

  // W takes E2's content, and only a WFI stays in W: a setup in W was in E2 the cycle before
  a_setup_w_was_e2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_lp_valid_i |-> ($past(
      e2_lp_valid_i
  ) && ($past(
      e2_lp_lid_i
  ) == w_lp_lid_i)))
  else $error("od_hwloop: loop setup in W that was not in E2");

  a_refetch_after_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_chg |=> rb_valid_i)
  else $error("od_hwloop: loop-state change not followed by a redirect");

  a_ss_no_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ss_restore_i || ss_clear_i) |-> !(w_lp_valid_i || w_lbctl_valid_i || csr_wr_i.we ||
                                       (reach != '0)))
  else $error("od_hwloop: shadow-stack restore or clear beside a loop-state commit");

  a_ss_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ss_restore_i && ss_clear_i))
  else $error("od_hwloop: shadow-stack restore and clear together");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {hwl_edge_i, hwl_undo_i, rb_valid_i, w_commit_i, w_lp_valid_i, w_lbctl_valid_i, csr_wr_i.we}
  ))
  else $error("od_hwloop: unknown control input");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
