// od_watchdog: fails the test when no instruction retires for +stall_cycles core cycles
// (a hang), or when the test runs past +max_cycles.
class od_watchdog;

  virtual od_tb_if  vif;
  od_tb_cfg         cfg;
  od_test_status    st;
  od_retire_monitor mon;

  function new(virtual od_tb_if v, od_tb_cfg c, od_test_status s, od_retire_monitor m);
    vif = v;
    cfg = c;
    st = s;
    mon = m;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (st.done || vif.rst_n !== 1'b1 || !mon.enabled) continue;
      if (mon.cycle - mon.last_retire_cycle > longint'(cfg.stall_cycles)) begin
        st.fail("watchdog", $sformatf("no instruction retired for %0d cycles (cycle %0d, %0d %s)",
                                      cfg.stall_cycles, mon.cycle, mon.retired, "retired"));
      end else if (mon.cycle > cfg.max_cycles) begin
        st.fail("watchdog", $sformatf("test ran past the limit of %0d cycles (%0d retired)",
                                      cfg.max_cycles, mon.retired));
      end
    end
  endtask

endclass
