// od_axi_mst_agent: the AXI4 master agent on the design's slave port. Owns the driver, the
// monitor, the protocol checker of the port and the scoreboard, and runs them from one process
// per cycle in a fixed order: after the falling clock edge it retires the bursts the monitor
// completed, issues new ones (from the test through issue()/do_txn() or from a traffic profile
// through start()), and drives the request channels; on the strobe before the rising edge the
// driver, the monitor and the checker sample the cycle. The slave drives its ready and valid
// signals from registers (doc/axi_slave.rst): the agent checks that its response channels do
// not change between the falling edge and the strobe, while the agent's inputs change.
// Ordering rule of the expected values: a burst is issued only when no burst of the other
// direction in flight overlaps its bytes (writes may overlap writes: B and the banks keep AW
// order), so a read never races a write of the agent. While the port's reset is asserted the
// driver is idle and everything in flight is dropped.
class od_axi_mst_agent;

  virtual od_tb_if   vif;
  od_tb_cfg          cfg;
  od_test_status     st;
  od_axi_scoreboard  sb;
  od_axi_mst_driver  drv;
  od_axi_mst_monitor mon;
  od_axi_checker     chk;
  od_axi_txn         inflight[$];
  od_axi_traffic     prof;
  od_axi_txn         pending;
  bit                traffic_on;
  longint unsigned   traffic_issued;
  longint unsigned   uid;
  longint unsigned   cycle;
  bit                rst_fell;
  longint unsigned   issued_w;
  longint unsigned   issued_r;
  bit                trace;         // +axi_trace: one line per cycle with channel activity
  bit                ww_overlap;    // writes may overlap writes in flight (B in AW order)

  function new(virtual od_tb_if v, od_tb_cfg c, od_test_status s);
    vif = v;
    cfg = c;
    st = s;
    sb = new(c, s);
    drv = new(v);
    mon = new(v, c, s, sb);
    chk = new("slave port", 1'b1, s);
    traffic_on = 1'b0;
    traffic_issued = 0;
    uid = 0;
    cycle = 0;
    rst_fell = 1'b0;
    issued_w = 0;
    issued_r = 0;
    trace = $test$plusargs("axi_trace");
    ww_overlap = 1'b1;
  endfunction

  // No burst of the other direction in flight overlaps t (nor another write, unless
  // ww_overlap: the scoreboard applies writes in B order, which the slave keeps in AW order)
  function bit conflict_free(od_axi_txn t);
    bit [31:0] lo_b;
    bit [31:0] hi_b;
    t.span(lo_b, hi_b);
    foreach (inflight[i]) begin
      if ((inflight[i].write != t.write || (t.write && !ww_overlap)) &&
          inflight[i].overlaps(lo_b, hi_b)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Hands a burst to the driver now (the caller checked conflict_free when it matters)
  function void issue(od_axi_txn t);
    t.uid = uid++;
    t.t_issue = cycle;
    t.done = 1'b0;
    t.a_done = 1'b0;
    // a burst built by hand without per-beat timing: no idle cycles
    if (t.w_delay.size() != t.beats()) begin
      t.w_delay.delete();
      for (int unsigned n = 0; n < t.beats(); n++) t.w_delay.push_back(0);
    end
    if (!t.write) begin
      t.data.delete();
      t.strb.delete();
    end
    inflight.push_back(t);
    drv.push(t);
    if (t.write) issued_w++;
    else issued_r++;
  endfunction

  // Issues t when it does not overlap the other direction, waits for its response
  task do_txn(od_axi_txn t);
    while (!conflict_free(t)) @(negedge vif.clk);
    issue(t);
    wait (t.done);
  endtask

  function void start(od_axi_traffic p);
    prof = p;
    drv.b_ready_pct = p.b_ready_pct;
    drv.r_ready_pct = p.r_ready_pct;
    traffic_issued = 0;
    pending = null;
    traffic_on = 1'b1;
  endfunction

  // Stops issuing; bursts in flight complete
  function void stop();
    traffic_on = 1'b0;
    pending = null;
  endfunction

  function bit idle();
    return inflight.size() == 0 && !drv.busy();
  endfunction

  // Waits until everything issued has completed, at most max_cycles; 0 on a timeout
  task quiesce(int unsigned max_cycles, output bit ok);
    int unsigned n;
    n = 0;
    while (!idle() && n < max_cycles) begin
      @(negedge vif.clk);
      n++;
    end
    ok = idle();
  endtask

  // The issued burst a completed observation belongs to: the oldest in flight of its
  // direction with the same request fields
  local function void retire(od_axi_txn o);
    foreach (inflight[i]) begin
      od_axi_txn t;
      t = inflight[i];
      if (t.write == o.write && t.id == o.id && t.addr == o.addr && t.len == o.len &&
          t.size == o.size && t.burst == o.burst) begin
        t.t_addr = o.t_addr;
        t.t_first = o.t_first;
        t.t_last_w = o.t_last_w;
        t.t_done = o.t_done;
        t.bresp = o.bresp;
        if (!t.write) begin
          t.data = o.data;
          t.rresp = o.rresp;
          t.rlast = o.rlast;
        end
        t.done = 1'b1;
        inflight.delete(i);
        return;
      end
    end
    st.fail("axi master agent", $sformatf("completed burst %s was not issued", o.sprint()));
  endfunction

  local function void generate_traffic();
    for (int k = 0; k < 2 && traffic_on; k++) begin
      if (pending == null) pending = prof.next();
      if (inflight.size() >= prof.max_inflight || !conflict_free(pending)) return;
      pending.tag = prof.name;
      issue(pending);
      pending = null;
      traffic_issued++;
      if (prof.count != 0 && traffic_issued >= prof.count) traffic_on = 1'b0;
    end
  endfunction

  local function void check_channels(bit in_reset);
    od_axi_pkg::slv_req_t q;
    od_axi_pkg::slv_rsp_t r;
    q = vif.axis_req;
    r = vif.axis_rsp;
    chk.sample(0, q.aw_valid, r.aw_ready, 128'(q.aw), in_reset, cycle);
    chk.sample(1, q.w_valid, r.w_ready, 128'(q.w), in_reset, cycle);
    chk.sample(2, r.b_valid, q.b_ready, 128'(r.b), in_reset, cycle);
    chk.sample(3, q.ar_valid, r.ar_ready, 128'(q.ar), in_reset, cycle);
    chk.sample(4, r.r_valid, q.r_ready, 128'(r.r), in_reset, cycle);
  endfunction

  local function void print_cycle();
    od_axi_pkg::slv_req_t q;
    od_axi_pkg::slv_rsp_t r;
    q = vif.axis_req;
    r = vif.axis_rsp;
    $display("AXI %0d: AW %0d%0d W %0d%0d B %0d%0d AR %0d%0d R %0d%0d out %0d/%0d", cycle,
             q.aw_valid, r.aw_ready, q.w_valid, r.w_ready, r.b_valid, q.b_ready, q.ar_valid,
             r.ar_ready, r.r_valid, q.r_ready, mon.aw_out.size(), mon.ar_out.size());
  endfunction

  task run();
    od_axi_pkg::slv_rsp_t rsp_before;
    // rst_ni fell since the last falling clock edge, also in a pulse shorter than a cycle that
    // no sample sees low: that cycle is a reset cycle too
    fork
      forever begin
        @(negedge vif.rst_n);
        rst_fell = 1'b1;
      end
    join_none
    forever begin
      @(negedge vif.clk);
      cycle++;
      sb.now = cycle;
      if (vif.rst_n !== 1'b1 || rst_fell) begin
        rst_fell = 1'b0;
        drv.clear();
        drv.drive_idle();
        mon.clear();
        inflight.delete();
        pending = null;
        @(posedge vif.smp);
        check_channels(1'b1);
        continue;
      end
      while (mon.done_q.size() != 0) retire(mon.done_q.pop_front());
      generate_traffic();
      rsp_before = vif.axis_rsp;
      drv.drive();
      @(posedge vif.smp);
      // doc/axi_slave.rst: every ready and valid of the slave is a function of registers, so
      // nothing it drives may change between the clock edges when the agent changes its inputs;
      // a reset asserted in that window (asynchronous) may change them
      if (vif.rst_n === 1'b1 && !rst_fell && vif.axis_rsp !== rsp_before) begin
        st.fail("axi master agent", $sformatf({"cycle %0d: the slave's response channels ",
                                               "changed between clock edges with its inputs ",
                                               "(%0h -> %0h)"}, cycle, rsp_before,
                                              vif.axis_rsp));
      end
      if (trace) print_cycle();
      drv.sample();
      mon.sample(cycle);
      // a cycle in which the reset is asserted (asynchronously, after the falling edge) is
      // not checked: the design's valids already fell, the agent's not yet; the next cycle
      // is checked as a reset cycle
      if (vif.rst_n === 1'b1 && !rst_fell) check_channels(1'b0);
    end
  endtask

  function string summary();
    return $sformatf({"AXI master agent: %0d writes, %0d reads issued; scoreboard %0d B, %0d R ",
                      "bursts (%0d expected errors, %0d expected ECC SLVERR), %0d read bytes ",
                      "checked; at most %0d/%0d ",
                      "write/read bursts outstanding; checker: %s"}, issued_w, issued_r,
                     sb.n_writes, sb.n_reads, sb.n_err_exp, sb.n_ecc_err, sb.bytes_checked,
                     mon.max_out_w, mon.max_out_r, chk.summary());
  endfunction

endclass
