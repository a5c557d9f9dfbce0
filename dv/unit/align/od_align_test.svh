// od_align_test: one run of the align testbench for a named seed. Every cycle, after the falling
// edge, it decides reset, redirect and line write, drives them, samples the bundle and the queue
// count one step later, compares both with the cycle model (every field of every valid
// instruction), chooses consume (0, 1 or 2) within the model's valid instructions, checks the
// consumed instructions against the generator's written sequence, and steps the model. The run
// stops at the first cycle with a mismatch and prints it. Event counts show what was exercised;
// a seed that did not produce an event it is meant to produce fails.
class od_align_test;
  localparam int unsigned NumEvents = 14;
  typedef enum int unsigned {
    EvStraddle,      // 32-bit instruction consumed across two lines
    EvWideAt0,       // 32-bit instruction consumed at halfword 0 .. 3
    EvWideAt1,
    EvWideAt2,
    EvWideAt3,
    EvFault,         // instruction with an access fault consumed
    EvFaultUpper,    // fault on the second line of a straddling instruction
    EvIllegal,       // illegal RVC consumed (expanded to zero)
    EvTaken,         // instruction carrying a prediction consumed
    EvLoopEnd,       // instruction carrying loop-end marks consumed
    EvConsume2,      // two instructions consumed in one cycle
    EvQueueFull,     // four lines held
    EvFlushWrite,    // redirect in a cycle with a line write
    EvLateInst1      // inst[1] became valid while inst[0] was held
  } event_e;

  virtual od_align_if vif;
  od_align_cfg        cfg;
  od_align_rng        rng;
  od_align_gen        gen;
  od_align_model      model;
  int unsigned        ev[NumEvents];
  int unsigned        cycle;
  int unsigned        consumed;
  int unsigned        thru_short;
  bit                 failed;

  function new(virtual od_align_if vif, od_align_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    rng      = new(cfg.seed);
    gen      = new(rng, cfg);
    model    = new();
  endfunction

  static function string inst_str(od_pkg::od_inst_t i);
    return $sformatf({"v%0b pc %08h instr %08h raw %08h rvc %0b pt %0b tgt %08h fault %0d ",
                      "fu %0b le %02b"}, i.valid, i.pc, i.instr, i.raw, i.rvc, i.pred_taken,
                     i.pred_target, i.fault, i.fault_upper, i.loop_end);
  endfunction

  function void error(string msg);
    if (!failed) begin
      $display("FAIL %s cycle %0d: %s", cfg.name, cycle, msg);
    end else begin
      $display("     %s cycle %0d: %s", cfg.name, cycle, msg);
    end
    failed = 1'b1;
  endfunction

  function void drive_idle();
    vif.fl_valid_i    = 1'b0;
    vif.fl_addr_i     = 29'(rng.next());
    vif.fl_start_i    = 2'd0;
    vif.fl_end_i      = 2'd3;
    vif.fl_data_i     = {rng.next(), rng.next()};
    vif.fl_fault_i    = 2'b00;
    vif.fl_taken_i    = 1'b0;
    vif.fl_target_i   = 32'd0;
    vif.fl_loop_end_i = 2'b00;
    vif.flush_i       = 1'b0;
    vif.consume_i     = 2'd0;
  endfunction

  function void drive_line(od_align_line l);
    vif.fl_valid_i    = 1'b1;
    vif.fl_addr_i     = l.addr;
    vif.fl_start_i    = 2'(l.first);
    vif.fl_end_i      = 2'(l.last);
    vif.fl_data_i     = l.data();
    vif.fl_fault_i    = {2{l.fault}};  // a whole-line fault: both words
    vif.fl_taken_i    = l.taken;
    vif.fl_target_i   = l.target;
    vif.fl_loop_end_i = l.loop_end;
  endfunction

  function void compare_bundle(od_pkg::od_bundle_t exp, od_pkg::od_bundle_t got);
    for (int s = 0; s < 2; s++) begin
      if (exp[s].valid !== got[s].valid || (exp[s].valid && exp[s] !== got[s])) begin
        error($sformatf("bundle inst[%0d]\n       expected %s\n       got      %s", s,
                        inst_str(exp[s]), inst_str(got[s])));
      end
    end
  endfunction

  // The consumed instructions must be the next ones of the written sequence
  function void check_sequence(od_pkg::od_bundle_t got, int unsigned n);
    od_align_gen::exp_inst_t e;
    logic [31:0]             raw;
    for (int unsigned s = 0; s < n; s++) begin
      if (gen.exp_q.size() == 0) begin
        error($sformatf("inst[%0d] consumed but no instruction is left in the written stream",
                        s));
        return;
      end
      e   = gen.exp_q.pop_front();
      raw = e.wide ? {e.p1, e.p0} : {16'h0000, e.p0};
      if (got[s].pc !== e.pc || got[s].raw !== raw || got[s].rvc !== !e.wide ||
          (got[s].fault == od_pkg::FETCH_ACCESS) !== e.fault ||
          got[s].fault_upper !== (e.wide && e.fault_hi)) begin
        error($sformatf({"written stream: inst[%0d] expected pc %08h raw %08h fault %0b fu %0b,",
                         " got %s"}, s, e.pc, raw, e.fault, e.fault_hi, inst_str(got[s])));
      end
    end
  endfunction

  function void count_events(od_pkg::od_bundle_t b, int unsigned n);
    for (int unsigned s = 0; s < n; s++) begin
      if (!b[s].rvc) begin
        ev[32'(EvWideAt0) + 32'(b[s].pc[2:1])]++;
        if (b[s].pc[2:1] == 2'd3) begin
          ev[EvStraddle]++;
        end
      end
      if (b[s].fault == od_pkg::FETCH_ACCESS) ev[EvFault]++;
      if (b[s].fault_upper) ev[EvFaultUpper]++;
      if (b[s].rvc && b[s].instr == 32'd0) ev[EvIllegal]++;
      if (b[s].pred_taken) ev[EvTaken]++;
      if (b[s].loop_end != 2'b00) ev[EvLoopEnd]++;
    end
    if (n == 2) ev[EvConsume2]++;
  endfunction

  function bit event_needed(event_e e);
    case (e)
      EvFault, EvFaultUpper: return cfg.p_fault > 0;
      EvIllegal:             return cfg.p_illegal > 0 && cfg.p_rvc > 0;
      EvTaken:               return cfg.p_taken > 0;
      EvLoopEnd:             return cfg.p_taken > 0 && cfg.p_loop_end > 0;
      EvQueueFull:           return cfg.p_stall >= 250;
      EvFlushWrite:          return cfg.p_flush > 0;
      EvLateInst1:           return cfg.p_line <= 300;
      default:               return 1'b1;
    endcase
  endfunction

  // Reset pulse under traffic: the queue must be empty while reset is asserted
  task reset_pulse(int unsigned len);
    vif.rst_ni = 1'b0;
    drive_idle();
    model.reset();
    gen.redirect(gen.rand_target());
    for (int unsigned i = 0; i < len; i++) begin
      #1;
      if (vif.fq_count_o !== 3'd0 || vif.bundle_o[0].valid !== 1'b0 ||
          vif.bundle_o[1].valid !== 1'b0) begin
        error($sformatf("in reset: fq_count %0d, valid %0b%0b", vif.fq_count_o,
                        vif.bundle_o[1].valid, vif.bundle_o[0].valid));
      end
      @(negedge vif.clk_i);
      cycle++;
    end
    vif.rst_ni = 1'b1;
  endtask

  task run();
    od_align_line       l;
    od_pkg::od_bundle_t exp;
    od_pkg::od_bundle_t got;
    od_pkg::od_bundle_t prev;
    bit                 flush;
    bit                 held;
    int unsigned        nvalid;
    int unsigned        n;
    int unsigned        since;
    int unsigned        seg_align;
    drive_idle();
    // A reset edge: a reset low from time zero without an edge acts only at the first clock edge
    vif.rst_ni = 1'b1;
    #1;
    vif.rst_ni = 1'b0;
    repeat (3) @(negedge vif.clk_i);
    vif.rst_ni = 1'b1;
    model.reset();
    since     = 1;
    seg_align = 0;
    held      = 1'b0;
    prev      = '0;
    for (cycle = 0; cycle < cfg.cycles && !failed; cycle++) begin
      if (cycle > 0) begin
        @(negedge vif.clk_i);
      end
      if (rng.chance(cfg.p_reset)) begin
        reset_pulse(1 + rng.below(3));
        held  = 1'b0;
        since = 1;
      end
      // Redirect and line write
      flush = rng.chance(cfg.p_flush);
      if (cfg.segment != 0 && cycle % cfg.segment == cfg.segment - 1) begin
        flush = 1'b1;
      end
      l = null;
      drive_idle();
      if (vif.fq_count_o < 3'd4 && rng.chance(cfg.p_line)) begin
        l = gen.next_line();
        drive_line(l);
      end
      if (flush) begin
        if (l != null) ev[EvFlushWrite]++;
        if (cfg.segment != 0) begin
          gen.redirect((gen.rand_target() & ~32'h7) | 32'(2 * seg_align));
          seg_align = (seg_align + 1) % 4;
        end else begin
          gen.redirect(gen.rand_target());
        end
      end
      vif.flush_i = flush;
      #1;
      // Compare the bundle and the queue count with the model
      got = vif.bundle_o;
      exp = model.bundle();
      if (flush) begin
        exp[0].valid = 1'b0;
        exp[1].valid = 1'b0;
      end
      if (vif.fq_count_o !== 3'(model.count())) begin
        error($sformatf("fq_count expected %0d got %0d", model.count(), vif.fq_count_o));
      end
      compare_bundle(exp, got);
      if (model.count() == 4) ev[EvQueueFull]++;
      if (held && !prev[1].valid && exp[1].valid) ev[EvLateInst1]++;
      nvalid = 32'(exp[0].valid) + 32'(exp[1].valid);
      // Throughput: two instructions per cycle from the third cycle after a redirect
      if (cfg.thru && !flush && since >= 3 && nvalid < 2) begin
        thru_short++;
        error($sformatf("throughput: %0d instruction(s) offered, 2 expected", nvalid));
      end
      since = flush ? 0 : since + 1;
      // Decode answer
      n = 0;
      if (nvalid > 0 && !rng.chance(cfg.p_stall)) begin
        n = (nvalid == 2 && rng.chance(cfg.p_partial)) ? 1 : nvalid;
      end
      vif.consume_i = 2'(n);
      if (!failed && !flush) begin
        check_sequence(got, n);
        count_events(got, n);
      end
      consumed += n;
      held = (n == 0) && exp[0].valid;
      prev = exp;
      model.step(flush, l, n);
    end
    @(negedge vif.clk_i);
    drive_idle();
  endtask

  function bit report();
    string s;
    s = "";
    for (int e = 0; e < NumEvents; e++) begin
      s = {s, $sformatf(" %s=%0d", event_e'(e), ev[e])};
    end
    $display("     %s: %0d cycles, %0d instructions consumed;%s", cfg.name, cycle, consumed, s);
    if (!failed && cfg.need_events) begin
      for (int e = 0; e < NumEvents; e++) begin
        if (event_needed(event_e'(e)) && ev[e] == 0) begin
          error($sformatf("stimulus did not produce event %s", event_e'(e)));
        end
      end
    end
    if (!failed && consumed < cfg.cycles / 4) begin
      error($sformatf("only %0d instructions consumed in %0d cycles", consumed, cycle));
    end
    return !failed;
  endfunction
endclass
