// od_test_dbg_lb_lock: wrong-path lines are not locked in the loop buffer (+dbg_seq=lb_lock,
// program cases/lb_lock_wrongpath.S; doc/loop_buffer.rst, Lock mode, unlock, invalidate; doc/
// debug.rst, Register map: LB[i].TAG = {line address [31:3], L, E, V}). The program turns lock
// mode on and runs mispredicted control transfers whose wrong paths are fetch lines that never
// execute, and a hardware loop; at its WAIT 1 the sequence halts the core and reads every LB
// line. Lock mode goes off only after the release. At SYNC 2 every line that was fetched ahead
// of the halt and belongs to the program's path has retired, and the sequence checks, against
// the lines of the committed PCs (od_test_dbg_lb_lock_mon):
//   * every line read with L set has the line address of a line that holds a committed
//     instruction (a 32-bit instruction at a line's last halfword counts for both lines);
//     lines with L and without V are checked too (nothing was locked before the program's
//     invalidation, so their L also comes from an allocation under lock mode);
//   * at least one line is locked (else the reading shows nothing and the test is void).
class od_test_dbg_lb_lock extends od_test_dbg_seq;

  od_test_dbg_lb_lock_mon rmon;

  function new();
    super.new("lb_lock");
    rmon = new();
  endfunction

  // the listener must see every retirement from reset on
  virtual function void configure();
    env.mon.add(rmon);
  endfunction

  virtual task body();
    bit [31:0] dpc;
    od_test_dbg_loop_lb s;
    int unsigned n_locked;
    int unsigned n_wrong;
    string wrong;
    halt_at_point(1, dpc);
    s = new(cfg.dut_cfg.lb_lines, cfg.dut_cfg.lb_ways);
    s.read(dbg);
    check(!s.err, "PSLVERR on an LB window read while halted");
    $display("[%0t] lb_lock: buffer at the halt (DPC %08h): %s", $time, dpc, s.sprint());
    resume_checked();
    wait_at(2);
    n_locked = 0;
    n_wrong = 0;
    wrong = "";
    foreach (s.tag[i]) begin
      bit [28:0] line;
      if (!s.tag[i][2]) continue;
      n_locked++;
      line = s.tag[i][31:3];
      if (!rmon.holds(line)) begin
        n_wrong++;
        wrong = {wrong, $sformatf(" LB[%0d] %08h (V%0d E%0d)", i, {line, 3'b000}, s.tag[i][0],
                                  s.tag[i][1])};
      end
    end
    $display({"[%0t] lb_lock: %0d locked lines, %0d without a committed instruction; ",
              "%0d lines hold committed instructions (%0d records)"}, $time, n_locked, n_wrong,
             rmon.lines.size(), rmon.n_records);
    check(n_locked != 0, "no loop-buffer line is locked: the test is void");
    check(n_wrong == 0, $sformatf("%0d locked lines hold no committed instruction:%s", n_wrong,
                                  wrong));
  endtask

endclass
