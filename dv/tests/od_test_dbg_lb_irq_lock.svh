// od_test_dbg_lb_irq_lock: an interrupt taken during the locking pass of a loop locks no line of
// the vector-table word or of the handler's first instructions (+dbg_seq=lb_irq_lock, program
// cases/lb_irq_lock.S; doc/hwloop.rst, Interrupts, exceptions, debug: disarm, the loop buffer
// sees lock mode 0; doc/loop_buffer.rst, Lock mode: a line is locked only if an instruction of
// it commits in lock mode; doc/debug.rst, Register map: LB[i].TAG = {line address [31:3], L,
// E, V}). The AXI slave answers every read after ReadLatency cycles, so a load from AXI space
// that the entry finds in the pipeline holds the drain. After each of the program's attempts
// (WAIT 1..6) the core is halted and every LB line is read; od_test_dbg_lb_irq_lock_mon gives
// the attempt's entry. Checks per attempt:
//   * exactly one interrupt entry;
//   * no line read with L set holds the vector-table word of the entered source (odvtab + 4 x
//     ID, odvtab read through the debug port) or one of the handler's first four instructions
//     (up to its MRET);
//     the line of the handler's first instruction also holds the program's load, so it is
//     checked only when that load committed during the entry's drain (it retired last before
//     the entry and at least DrainMin cycles after the command that asked for the request's
//     pulse, waiting for its answer);
//     otherwise the load may have committed in lock mode before the take;
//   * at least one line is locked (the locking pass's own lines; else the reading is void).
// At the end, at least one attempt must have had its load committed in the drain.
class od_test_dbg_lb_irq_lock extends od_test_dbg_seq;

  localparam int unsigned NAttempts = 6;
  localparam int unsigned ReadLatency = 40;
  localparam longint unsigned DrainMin = 20;
  localparam bit [11:0] CSR_ODVTAB = 12'h7C4;

  od_test_dbg_lb_irq_lock_mon rmon;

  function new();
    super.new("lb_irq_lock");
    rmon = new();
  endfunction

  virtual function void configure();
    env.mon.add(rmon);
    env.axi_slv.drv.r_lat_min = ReadLatency;
    env.axi_slv.drv.r_lat_max = ReadLatency;
  endfunction

  virtual task body();
    bit [31:0] dpc;
    bit [31:0] vtab;
    bit [28:0] vec_line;
    bit e;
    bit drain;
    int unsigned n_drain;
    int unsigned n_locked;
    int unsigned n_bad;
    string bad;
    od_test_dbg_loop_lb s;
    n_drain = 0;
    wait_at(100);
    rmon.clear();
    for (int unsigned k = 1; k <= NAttempts; k++) begin
      halt_at_point(k, dpc);
      dbg.read_csr(32'(CSR_ODVTAB), vtab, e);
      expect_ok(e, "odvtab read");
      s = new(cfg.dut_cfg.lb_lines, cfg.dut_cfg.lb_ways);
      s.read(dbg);
      check(!s.err, "PSLVERR on an LB window read while halted");
      check(rmon.n_entries == 1, $sformatf("attempt %0d: %0d interrupt entries, 1 expected", k,
                                           rmon.n_entries));
      vec_line = 29'((vtab + 32'(rmon.entry_id) * 4) >> 3);
      drain = rmon.old_axi_load && rmon.old_pc[31:3] == rmon.entry_line &&
              rmon.old_cycle >= rmon.pend_cycle + DrainMin;
      if (drain) n_drain++;
      n_locked = 0;
      n_bad = 0;
      bad = "";
      foreach (s.tag[i]) begin
        bit [28:0] line;
        if (!s.tag[i][2]) continue;
        n_locked++;
        line = s.tag[i][31:3];
        if (line == vec_line ||
            (rmon.hlines.exists(line) && (line != rmon.entry_line || drain))) begin
          n_bad++;
          bad = {bad, $sformatf(" LB[%0d] %08h (V%0d E%0d)", i, {line, 3'b000}, s.tag[i][0],
                                s.tag[i][1])};
        end
      end
      $display("[%0t] lb_irq_lock: attempt %0d: %s", $time, k,
               $sformatf("DPC %08h, entry of source %0d at %08h, vector word line %08h", dpc,
                         rmon.entry_id, {rmon.entry_line, 3'b000}, {vec_line, 3'b000}));
      $display("[%0t] lb_irq_lock: attempt %0d: %s", $time, k,
               $sformatf("last old instruction %08h (AXI load %0d), %0d cycles after %s",
                         rmon.old_pc, rmon.old_axi_load, rmon.old_cycle - rmon.pend_cycle,
                         $sformatf("the request command (drain %0d)", drain)));
      $display("[%0t] lb_irq_lock: attempt %0d: %0d locked lines, %0d vector or handler: %s",
               $time, k, n_locked, n_bad, s.sprint());
      check(n_locked != 0, $sformatf("attempt %0d: no loop-buffer line is locked: void", k));
      check(n_bad == 0, $sformatf({"attempt %0d: %0d locked lines hold the vector word or ",
                                   "the handler's first instructions:%s"}, k, n_bad, bad));
      rmon.clear();
      resume_checked();
    end
    check(n_drain != 0, "no attempt took the interrupt while its load waited in the drain: void");
  endtask

endclass
