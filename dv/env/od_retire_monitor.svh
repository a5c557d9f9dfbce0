// od_retire_monitor: samples retire_o once per core cycle (on the falling edge, when the
// registered W-stage outputs are stable), checks the record protocol (rec[1] only with rec[0])
// and hands every valid record to the listeners in program order, rec[0] first. Counts core
// cycles from the release of reset; while rst_ni is low it delivers nothing.
class od_retire_monitor;

  virtual od_tb_if     vif;
  od_tb_cfg            cfg;
  od_test_status       st;
  od_retire_listener   listeners[$];
  bit                  enabled;
  longint unsigned     cycle;
  longint unsigned     groups;
  longint unsigned     retired;
  longint unsigned     last_retire_cycle;
  longint unsigned     pairs;

  function new(virtual od_tb_if v, od_tb_cfg c, od_test_status s);
    vif = v;
    cfg = c;
    st = s;
    enabled = 1'b1;
    clear();
  endfunction

  function void clear();
    cycle = 0;
    groups = 0;
    retired = 0;
    last_retire_cycle = 0;
    pairs = 0;
  endfunction

  function void add(od_retire_listener l);
    listeners.push_back(l);
  endfunction

  task run();
    od_pkg::od_retire_bundle_t b;
    forever begin
      @(negedge vif.clk);
      if (vif.rst_n !== 1'b1 || !enabled) continue;
      cycle++;
      b = vif.retire;
      if (b[1].valid && !b[0].valid) begin
        st.fail("retire monitor", $sformatf("cycle %0d: rec[1] valid without rec[0]", cycle));
        continue;
      end
      if (!b[0].valid || st.done) continue;
      begin
        int n;
        n = b[1].valid ? 2 : 1;
        if (n == 2) pairs++;
        for (int i = 0; i < n; i++) begin
          od_retire_txn t;
          t = new(b[i], cycle, groups, retired, i, n);
          retired++;
          if (cfg.trace) begin
            string tag;
            tag = "  ";
            if (n == 2) tag = (i == 0) ? "o " : "y ";
            $display("[%0d] #%0d %s%s", cycle, t.seq, tag, od_retire_fmt::line(b[i]));
          end
          foreach (listeners[j]) listeners[j].write(t);
        end
        foreach (listeners[j]) listeners[j].group_done(cycle);
        groups++;
        last_retire_cycle = cycle;
      end
    end
  endtask

endclass
