// od_axi_mst_driver: drives the request channels of the design's AXI4 slave port (AW, W, AR,
// b_ready, r_ready in od_tb_if.axis_req). Bursts are handed over with push() and go out in
// that order per channel: AW and AR after their a_delay idle cycles, each W beat after its
// w_delay; W beats of a burst may go out before its AW when the burst allows it (w_lead), as
// AXI4 permits. Valid and payload are held until ready. B and R ready follow the back-pressure
// settings (percent of cycles ready). Channels without valid carry random payloads when
// idle_noise is set. drive() is called after the falling clock edge, sample() on the agents'
// strobe before the rising edge (od_tb_if); while reset is asserted everything is idle.
class od_axi_mst_driver;

  virtual od_tb_if      vif;
  od_axi_txn            aw_q[$];
  od_axi_txn            w_q[$];
  od_axi_txn            ar_q[$];
  // settings
  int unsigned          b_ready_pct;
  int unsigned          r_ready_pct;
  bit                   idle_noise;
  bit                   w_lead;       // W beats may precede their AW
  // channel state
  bit                   aw_on;
  bit                   ar_on;
  bit                   w_on;
  int unsigned          aw_cnt;
  int unsigned          ar_cnt;
  int unsigned          w_cnt;
  int unsigned          w_beat;
  od_axi_pkg::slv_req_t req;

  function new(virtual od_tb_if v);
    vif = v;
    b_ready_pct = 100;
    r_ready_pct = 100;
    idle_noise = 1'b1;
    w_lead = 1'b1;
    clear();
  endfunction

  // Drops everything queued (reset)
  function void clear();
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    aw_on = 1'b0;
    ar_on = 1'b0;
    w_on = 1'b0;
    aw_cnt = 0;
    ar_cnt = 0;
    w_cnt = 0;
    w_beat = 0;
    req = '0;
  endfunction

  function void push(od_axi_txn t);
    if (t.write) begin
      aw_q.push_back(t);
      w_q.push_back(t);
    end else begin
      ar_q.push_back(t);
    end
  endfunction

  function bit busy();
    return aw_q.size() != 0 || w_q.size() != 0 || ar_q.size() != 0;
  endfunction

  local function od_axi_pkg::slv_ax_t ax_of(od_axi_txn t);
    od_axi_pkg::slv_ax_t a;
    a.id = t.id[od_axi_pkg::SLV_ID_W-1:0];
    a.addr = t.addr;
    a.len = t.len;
    a.size = t.size;
    a.burst = t.burst;
    a.lock = t.lock;
    a.cache = t.cache;
    a.prot = t.prot;
    a.qos = t.qos;
    return a;
  endfunction

  local function od_axi_pkg::slv_ax_t ax_noise();
    od_axi_pkg::slv_ax_t a;
    a = '0;
    if (idle_noise) begin
      a = od_axi_pkg::slv_ax_t'({$urandom(), $urandom()});
    end
    return a;
  endfunction

  local function bit w_allowed(od_axi_txn t);
    return t.a_done || (w_lead && t.w_early);
  endfunction

  // Request channels for the coming clock edge
  function void drive();
    od_axi_txn t;
    // AW
    if (!aw_on && aw_q.size() != 0) begin
      if (aw_cnt >= aw_q[0].a_delay) aw_on = 1'b1;
      else aw_cnt++;
    end
    req.aw_valid = aw_on;
    req.aw = aw_on ? ax_of(aw_q[0]) : ax_noise();
    // W
    if (!w_on && w_q.size() != 0 && w_allowed(w_q[0])) begin
      t = w_q[0];
      if (w_cnt >= t.w_delay[w_beat]) w_on = 1'b1;
      else w_cnt++;
    end
    req.w_valid = w_on;
    if (w_on) begin
      t = w_q[0];
      req.w.data = t.data[w_beat];
      req.w.strb = t.strb[w_beat];
      req.w.last = (w_beat == t.beats() - 1);
    end else if (idle_noise) begin
      req.w.data = {$urandom(), $urandom()};
      req.w.strb = 8'($urandom());
      req.w.last = 1'($urandom());
    end else begin
      req.w = '0;
    end
    // AR
    if (!ar_on && ar_q.size() != 0) begin
      if (ar_cnt >= ar_q[0].a_delay) ar_on = 1'b1;
      else ar_cnt++;
    end
    req.ar_valid = ar_on;
    req.ar = ar_on ? ax_of(ar_q[0]) : ax_noise();
    // response readiness
    req.b_ready = ($urandom_range(99) < b_ready_pct);
    req.r_ready = ($urandom_range(99) < r_ready_pct);
    vif.axis_req = req;
  endfunction

  function void drive_idle();
    req = '0;
    vif.axis_req = req;
  endfunction

  // Handshakes of the coming edge: advance the channel state
  function void sample();
    od_axi_pkg::slv_rsp_t rsp;
    rsp = vif.axis_rsp;
    if (req.aw_valid && rsp.aw_ready) begin
      aw_q[0].a_done = 1'b1;
      void'(aw_q.pop_front());
      aw_on = 1'b0;
      aw_cnt = 0;
    end
    if (req.w_valid && rsp.w_ready) begin
      w_on = 1'b0;
      w_cnt = 0;
      w_beat++;
      if (w_beat == w_q[0].beats()) begin
        void'(w_q.pop_front());
        w_beat = 0;
      end
    end
    if (req.ar_valid && rsp.ar_ready) begin
      ar_q[0].a_done = 1'b1;
      void'(ar_q.pop_front());
      ar_on = 1'b0;
      ar_cnt = 0;
    end
  endfunction

endclass
