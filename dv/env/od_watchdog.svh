// od_watchdog: fails the test when no instruction retires for +stall_cycles core cycles
// (a hang), or when the test runs past +max_cycles. Cycles in which the debugger holds the core
// halted (halted_o) are not a hang: the count restarts after them (the APB agent's checker
// bounds every debug access).
class od_watchdog;

  virtual od_tb_if  vif;
  od_tb_cfg         cfg;
  od_test_status    st;
  od_retire_monitor mon;
  longint unsigned  halted_cycle;

  function new(virtual od_tb_if v, od_tb_cfg c, od_test_status s, od_retire_monitor m);
    vif = v;
    cfg = c;
    st = s;
    mon = m;
    halted_cycle = 0;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (st.done || vif.rst_n !== 1'b1 || !mon.enabled) continue;
      // the monitor's count restarts after a reset
      if (halted_cycle > mon.cycle) halted_cycle = 0;
      if (vif.halted === 1'b1) halted_cycle = mon.cycle;
      if (mon.cycle - ((halted_cycle > mon.last_retire_cycle) ? halted_cycle :
                       mon.last_retire_cycle) > longint'(cfg.stall_cycles)) begin
        st.fail("watchdog", $sformatf("no instruction retired for %0d cycles (cycle %0d, %0d %s)",
                                      cfg.stall_cycles, mon.cycle, mon.retired, "retired"));
      end else if (mon.cycle > cfg.max_cycles) begin
        st.fail("watchdog", $sformatf("test ran past the limit of %0d cycles (%0d retired)",
                                      cfg.max_cycles, mon.retired));
      end
    end
  endtask

endclass
