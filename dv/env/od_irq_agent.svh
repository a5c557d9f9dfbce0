// od_irq_agent: the interrupt agent of the top level. It holds the pin driver (od_irq_driver),
// the random traffic (od_irq_storm), the program's command channel (od_irq_mbox, a retire
// listener), the lockstep checker of the controller (od_irq_ctrl_checker), the latency monitor
// (od_irq_monitor) and the interrupt covergroups (od_irq_coverage). It runs in every test: the
// checker compares the controller with its model in every cycle whenever the probes are
// present, and the pins stay low unless a schedule, a storm or the program asks for traffic.
// A directed schedule is a plusarg, pin:cycle:width items (width 0: raised and held):
//   +irq_sched=3:200:2,5:203:0
// A test that asks for interrupts sets `required`: without the probes (no interrupt controller
// at the top) it then fails, and it fails when the program expected more entries (EXPECT
// command) than the monitor measured.
class od_irq_agent;

  virtual od_tb_if     vif;
  od_tb_cfg            cfg;
  od_test_status       st;
  od_irq_driver        drv;
  od_irq_storm         storm;
  od_irq_mbox          mbox;
  od_irq_ctrl_checker  chk;
  od_irq_coverage      cov;
  od_irq_monitor       mon;
  bit                  required;

  function new(virtual od_tb_if v, od_tb_cfg c, od_test_status s);
    string sched;
    vif = v;
    cfg = c;
    st = s;
    required = 1'b0;
    drv = new(v, c.dut_cfg.irq_sources);
    storm = new(drv, c.dut_cfg.irq_sources);
    mbox = new(s, drv, storm);
    chk = new(v, c, s);
    cov = new();
    mon = new(v, c, s, chk, cov);
    if ($value$plusargs("irq_sched=%s", sched)) parse_sched(sched);
  endfunction

  local function void parse_sched(string s);
    string item;
    int unsigned pin;
    int unsigned at;
    int unsigned width;
    int p;
    p = 0;
    while (p < s.len()) begin
      int q;
      q = p;
      while (q < s.len() && s[q] != ",") q++;
      item = s.substr(p, q - 1);
      if ($sscanf(item, "%d:%d:%d", pin, at, width) == 3) begin
        if (width == 0) drv.set_at(pin, longint'(at), 1'b1);
        else drv.pulse_at(pin, longint'(at), width);
      end else begin
        st.fail("irq agent", {"bad +irq_sched item ", item});
      end
      p = q + 1;
    end
  endfunction

  function void clear();
    mon.clear();
    storm.clear();
  endfunction

  task run();
    fork
      drv.run();
      forever begin
        @(posedge vif.smp);
        if (vif.irq_probes !== 1'b1) continue;
        chk.sample();
        mon.sample();
        if (vif.rst_n === 1'b1) storm.tick();
      end
    join_none
  endtask

  // End-of-test checks of a test written for interrupts
  function void final_check();
    if (!required) return;
    if (vif.irq_probes !== 1'b1) begin
      st.fail("irq agent", {"the interrupt probes are absent: the top level has no interrupt ",
                            "controller or the trap unit no interrupt hooks"});
      return;
    end
    if (mon.n_entry < mbox.expect_entries) begin
      st.fail("irq agent", $sformatf("the program expected %0d interrupt entries, %0d were seen",
                                     mbox.expect_entries, mon.n_entry));
    end
  endfunction

  function string summary();
    return $sformatf({"Interrupt agent: probes %s, %0d pin changes (%0d pulses, storm %0d edges ",
                      "%0d levels), %0d program commands; checker: %s"},
                     (vif.irq_probes === 1'b1) ? "present" : "absent", drv.n_changes,
                     drv.n_pulses, storm.n_edges, storm.n_levels, mbox.n_cmds, chk.summary());
  endfunction

  function void report();
    $display("%s", summary());
    if (vif.irq_probes === 1'b1) begin
      mon.report();
      cov.report();
    end
  endfunction

endclass
