// od_scoreboard: steps the reference model once for every retired instruction, rec[0] before
// rec[1], and compares the whole record: pc, raw bits, rvc, predicated-off, trap, cause and
// tval, the asynchronous-event fields (intr_before, intr_ovf, tail_chain, and intr_id and
// intr_prio under them), every GPR/FPR/accumulator/address-register/flag/CSR write, every
// extension-state write (loop setup, ARWR of m, b, l, LBCTL: register number and value), the
// accrued fflags of every FPU instruction, every memory access and the next PC. Fields that
// only have a meaning under an enable (write data under its write enable, store data under its
// size) are compared under that enable; a write to x0 is no write.
// The design's record drives what the model cannot predict (od_ref_adapter::step_dut): the
// value read from cycle, mcycle, the event counters and mip, the data of core-local loads, and
// the interrupt entries, overflow traps and tail chains. The model checks those events against
// its own state (legality of the entry or chain, full or free shadow stack, the MRET kind), and
// this class checks their placement in the record stream: an entry is reported on the first
// instruction after it, so never on the younger record of a pair and never twice for one entry
// (not on the instruction after a chaining MRET); intr_ovf only with intr_before; tail_chain
// only on an MRET retiring alone. Every broken rule is a mismatch with its reason.
class od_scoreboard extends od_retire_listener;

  localparam int unsigned HISTORY = 8;

  od_tb_cfg        cfg;
  od_test_status   st;
  od_ref_adapter   ref_m;
  od_retire_txn    history[$];
  longint unsigned checked;
  int              mismatches;
  longint unsigned entries;        // interrupt entries, overflow traps and tail chains checked
  longint unsigned ovf_traps;
  longint unsigned chains;
  bit              prev_chain;     // the previous record was a chaining MRET
  logic [6:0]      prev_chain_id;

  function new(od_tb_cfg c, od_test_status s, od_ref_adapter m);
    cfg = c;
    st = s;
    ref_m = m;
    checked = 0;
    mismatches = 0;
    entries = 0;
    ovf_traps = 0;
    chains = 0;
    prev_chain = 1'b0;
    prev_chain_id = '0;
  endfunction

  // A new model after a reset: the history and the count of the previous run stay for the
  // report, the comparison restarts from the first instruction
  function void set_model(od_ref_adapter m);
    ref_m = m;
    history.delete();
    prev_chain = 1'b0;
  endfunction

  static function bit [31:0] size_mask(bit [1:0] size);
    case (size)
      2'd0: return 32'h0000_00ff;
      2'd1: return 32'h0000_ffff;
      default: return 32'hffff_ffff;
    endcase
  endfunction

  // Normalised view of a record: x0 writes removed
  static function od_pkg::od_retire_t norm(od_pkg::od_retire_t r);
    if (r.gpr_we && r.gpr_waddr == 5'd0) r.gpr_we = 1'b0;
    if (r.gpr2_we && r.gpr2_waddr == 5'd0) r.gpr2_we = 1'b0;
    return r;
  endfunction

  static function logic [63:0] mask(logic [63:0] v, int width);
    return (width >= 64) ? v : (v & ((64'd1 << width) - 64'd1));
  endfunction

  local function void chk(ref string d[$], input string name, input logic [63:0] e,
                          input logic [63:0] a, input int width);
    if (e !== a) begin
      d.push_back($sformatf("%-14s expected %0h, design %0h", name,
                            mask(e, width), mask(a, width)));
    end
  endfunction

  function void diff(od_pkg::od_retire_t e, od_pkg::od_retire_t a, ref string d[$]);
    int nacc;
    chk(d, "pc", 64'(e.pc), 64'(a.pc), 32);
    chk(d, "raw", 64'(e.raw), 64'(a.raw), 32);
    chk(d, "rvc", 64'(e.rvc), 64'(a.rvc), 1);
    chk(d, "pred_off", 64'(e.pred_off), 64'(a.pred_off), 1);
    chk(d, "trap", 64'(e.trap), 64'(a.trap), 1);
    if (e.trap || a.trap) begin
      chk(d, "trap_cause", 64'(e.trap_cause), 64'(a.trap_cause), 6);
      chk(d, "trap_tval", 64'(e.trap_tval), 64'(a.trap_tval), 32);
    end
    chk(d, "intr_before", 64'(e.intr_before), 64'(a.intr_before), 1);
    chk(d, "intr_ovf", 64'(e.intr_ovf), 64'(a.intr_ovf), 1);
    chk(d, "tail_chain", 64'(e.tail_chain), 64'(a.tail_chain), 1);
    if ((e.intr_before || e.tail_chain) && (a.intr_before || a.tail_chain)) begin
      chk(d, "intr_id", 64'(e.intr_id), 64'(a.intr_id), 7);
      chk(d, "intr_prio", 64'(e.intr_prio), 64'(a.intr_prio), 4);
    end
    chk(d, "gpr_we", 64'(e.gpr_we), 64'(a.gpr_we), 1);
    if (e.gpr_we && a.gpr_we) begin
      chk(d, "gpr_waddr", 64'(e.gpr_waddr), 64'(a.gpr_waddr), 5);
      chk(d, "gpr_wdata", 64'(e.gpr_wdata), 64'(a.gpr_wdata), 32);
    end
    chk(d, "gpr2_we", 64'(e.gpr2_we), 64'(a.gpr2_we), 1);
    if (e.gpr2_we && a.gpr2_we) begin
      chk(d, "gpr2_waddr", 64'(e.gpr2_waddr), 64'(a.gpr2_waddr), 5);
      chk(d, "gpr2_wdata", 64'(e.gpr2_wdata), 64'(a.gpr2_wdata), 32);
    end
    chk(d, "fpr_we", 64'(e.fpr_we), 64'(a.fpr_we), 1);
    if (e.fpr_we && a.fpr_we) begin
      chk(d, "fpr_waddr", 64'(e.fpr_waddr), 64'(a.fpr_waddr), 5);
      chk(d, "fpr_wdata", 64'(e.fpr_wdata), 64'(a.fpr_wdata), 32);
    end
    chk(d, "fflags_we", 64'(e.fflags_we), 64'(a.fflags_we), 1);
    if (e.fflags_we && a.fflags_we) begin
      chk(d, "fflags_wdata", 64'(e.fflags_wdata), 64'(a.fflags_wdata), 5);
    end
    chk(d, "acc_we", 64'(e.acc_we), 64'(a.acc_we), od_pkg::NUM_ACC);
    if (e.acc_we == a.acc_we) begin
      nacc = $countones(e.acc_we);
      if (nacc >= 1) begin
        chk(d, "acc_wdata[0]", 64'(e.acc_wdata[0]), 64'(a.acc_wdata[0]), od_pkg::ACC_W);
      end
      if (nacc >= 2) begin
        chk(d, "acc_wdata[1]", 64'(e.acc_wdata[1]), 64'(a.acc_wdata[1]), od_pkg::ACC_W);
      end
    end
    chk(d, "ar_we", 64'(e.ar_we), 64'(a.ar_we), 2);
    for (int i = 0; i < 2; i++) begin
      if (e.ar_we[i] && a.ar_we[i]) begin
        chk(d, $sformatf("ar_idx[%0d]", i), 64'(e.ar_idx[i]), 64'(a.ar_idx[i]), 3);
        chk(d, $sformatf("ar_wdata[%0d]", i), 64'(e.ar_wdata[i]), 64'(a.ar_wdata[i]), 32);
      end
    end
    chk(d, "xs_we", 64'(e.xs_we), 64'(a.xs_we), od_pkg::NUM_XS_WR);
    for (int i = 0; i < od_pkg::NUM_XS_WR; i++) begin
      if (e.xs_we[i] && a.xs_we[i]) begin
        chk(d, $sformatf("xs_idx[%0d]", i), 64'(e.xs_idx[i]), 64'(a.xs_idx[i]), 12);
        chk(d, $sformatf("xs_wdata[%0d]", i), 64'(e.xs_wdata[i]), 64'(a.xs_wdata[i]), 32);
      end
    end
    chk(d, "sflag_we", 64'(e.sflag_we), 64'(a.sflag_we), 1);
    if (e.sflag_we && a.sflag_we) chk(d, "sflag_wdata", 64'(e.sflag_wdata), 64'(a.sflag_wdata), 8);
    chk(d, "csr_we", 64'(e.csr_we), 64'(a.csr_we), 1);
    if (e.csr_we && a.csr_we) begin
      chk(d, "csr_addr", 64'(e.csr_addr), 64'(a.csr_addr), 12);
      chk(d, "csr_wdata", 64'(e.csr_wdata), 64'(a.csr_wdata), 32);
    end
    for (int i = 0; i < 2; i++) begin
      chk(d, $sformatf("mem[%0d].kind", i), 64'(e.mem[i].kind), 64'(a.mem[i].kind), 2);
      if (e.mem[i].kind == a.mem[i].kind && e.mem[i].kind != od_pkg::MEMK_NONE) begin
        chk(d, $sformatf("mem[%0d].addr", i), 64'(e.mem[i].addr), 64'(a.mem[i].addr), 32);
        chk(d, $sformatf("mem[%0d].size", i), 64'(e.mem[i].size), 64'(a.mem[i].size), 2);
        if (e.mem[i].kind == od_pkg::MEMK_STORE) begin
          chk(d, $sformatf("mem[%0d].wdata", i), 64'(e.mem[i].wdata & size_mask(e.mem[i].size)),
              64'(a.mem[i].wdata & size_mask(e.mem[i].size)), 32);
        end else begin
          chk(d, $sformatf("mem[%0d].rdata", i), 64'(e.mem[i].rdata), 64'(a.mem[i].rdata), 32);
        end
      end
    end
    chk(d, "next_pc", 64'(e.next_pc), 64'(a.next_pc), 32);
  endfunction

  // Placement of the design's event marks in the record stream
  function void check_events(od_retire_txn t, ref string d[$]);
    od_pkg::od_retire_t r;
    r = t.rec;
    if (r.intr_ovf && !r.intr_before) d.push_back("event: intr_ovf without intr_before");
    if (r.intr_before && t.group_size == 2 && t.pos == 1) begin
      d.push_back({"event: intr_before on the younger record of a pair (an entry is taken ",
                   "between two retire groups; the older record is the first after it)"});
    end
    if (r.intr_before && prev_chain && r.intr_id == prev_chain_id) begin
      d.push_back($sformatf({"event: intr_before for ID %0d on the instruction after the MRET ",
                             "that chained into it (a chain is reported on the MRET only)"},
                            r.intr_id));
    end
    if (r.tail_chain && (r.raw != 32'h3020_0073 || r.rvc || r.trap || r.pred_off)) begin
      d.push_back("event: tail_chain on a record that is not a committed MRET");
    end
    if (r.tail_chain && t.group_size != 1) begin
      d.push_back("event: tail_chain on an MRET that did not retire alone (MRET serializes)");
    end
  endfunction

  virtual function void write(od_retire_txn t);
    od_pkg::od_retire_t e;
    od_pkg::od_retire_t a;
    string d[$];
    string why;
    a = norm(t.rec);
    check_events(t, d);
    e = norm(ref_m.step_dut(t.rec));
    why = ref_m.event_error();
    if (why != "") d.push_back({"event: ", why});
    diff(e, a, d);
    if (t.rec.intr_before) entries++;
    if (t.rec.intr_before && t.rec.intr_ovf) ovf_traps++;
    if (t.rec.tail_chain) chains++;
    prev_chain = t.rec.tail_chain;
    prev_chain_id = t.rec.intr_id;
    checked++;
    if (d.size() != 0) begin
      mismatches++;
      report(t, e, d);
      if (mismatches >= int'(cfg.max_errors)) begin
        st.fail("scoreboard", $sformatf("mismatch at retired instruction %0d, pc %08h",
                                        t.seq, t.rec.pc));
      end else begin
        st.errors++;
      end
    end
    history.push_back(t);
    if (history.size() > HISTORY) void'(history.pop_front());
  endfunction

  function void report(od_retire_txn t, od_pkg::od_retire_t e, string d[$]);
    string where;
    where = "alone";
    if (t.group_size == 2) where = (t.pos == 0) ? "older of a pair" : "younger of a pair";
    $display("================ MISMATCH: retired instruction %0d, cycle %0d, %s ==========",
             t.seq, t.cycle, where);
    foreach (d[i]) $display("  %s", d[i]);
    $display("  expected: %s", od_retire_fmt::line(e));
    $display("  design  : %s", od_retire_fmt::line(t.rec));
    $display("  previous instructions (oldest first):");
    foreach (history[i]) begin
      $display("    #%0d cycle %0d: %s", history[i].seq, history[i].cycle,
               od_retire_fmt::line(history[i].rec));
    end
    $display("==========================================================================");
  endfunction

endclass
