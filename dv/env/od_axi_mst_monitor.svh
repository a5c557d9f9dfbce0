// od_axi_mst_monitor: passive observer of the design's AXI4 slave port (od_tb_if.axis_req and
// axis_rsp), sampled once per cycle at the agents' strobe. Rebuilds every burst from the bus:
// AW with its W beats (W may come first), B; AR with its R beats. Checks, by AXI4 and
// doc/axi_slave.rst:
//   * WLAST exactly on the last beat of its burst; RLAST exactly on the last R beat;
//   * B and R only for an outstanding burst of their ID, B only in a cycle after the burst's
//     last W beat;
//   * per ID, responses in request order (AXI4), and across IDs as well (the slave answers
//     in request order per direction);
//   * at most Cfg.axis_outstanding bursts per direction between AW and B (AR and the last R).
// Completed bursts go to the scoreboard and to done_q (for the agent). Counts the W and R beats
// per TCM (index 3: bursts answered with an error) for the throughput figures, and the latency
// of every burst (t_addr, t_first, t_done).
class od_axi_mst_monitor;

  virtual od_tb_if  vif;
  od_tb_cfg         cfg;
  od_test_status    st;
  od_axi_scoreboard sb;
  od_axi_txn        aw_out[$];     // AW seen, B not yet
  od_axi_txn        w_pend[$];     // AW seen, W beats not complete (subset of aw_out)
  bit [63:0]        early_data[$]; // W beats ahead of their AW
  bit [7:0]         early_strb[$];
  bit               early_last[$];
  od_axi_txn        ar_out[$];     // AR seen, last R beat not yet
  od_axi_txn        done_q[$];
  longint unsigned  cycle;
  longint unsigned  w_beats[4];
  longint unsigned  r_beats[4];
  longint unsigned  n_aw;
  longint unsigned  n_ar;
  int               max_out_w;
  int               max_out_r;
  int               errors;
  bit               in_order_ids;   // responses in request order across IDs (the slave's rule)

  function new(virtual od_tb_if v, od_tb_cfg c, od_test_status s, od_axi_scoreboard b);
    vif = v;
    cfg = c;
    st = s;
    sb = b;
    cycle = 0;
    for (int i = 0; i < 4; i++) begin
      w_beats[i] = 0;
      r_beats[i] = 0;
    end
    n_aw = 0;
    n_ar = 0;
    max_out_w = 0;
    max_out_r = 0;
    errors = 0;
    in_order_ids = 1'b1;
  endfunction

  local function void err(string msg);
    errors++;
    st.fail("axi monitor", $sformatf("cycle %0d: %s", cycle, msg));
  endfunction

  // Region index of a burst for the beat counts
  local function int bin(od_axi_txn t);
    if (t.is_error(cfg.dut_cfg)) return 3;
    return od_axi_txn::tcm_of(cfg.dut_cfg, t.addr);
  endfunction

  local function od_axi_txn from_ax(od_axi_pkg::slv_ax_t a, bit wr);
    od_axi_txn t;
    t = new();
    t.write = wr;
    t.id = 8'(a.id);
    t.addr = a.addr;
    t.len = a.len;
    t.size = a.size;
    t.burst = a.burst;
    t.lock = a.lock;
    t.cache = a.cache;
    t.prot = a.prot;
    t.qos = a.qos;
    t.t_addr = cycle;
    return t;
  endfunction

  local function void add_w(od_axi_txn t, bit [63:0] data, bit [7:0] strb, bit last);
    if (last != (t.w_seen == t.beats() - 1)) begin
      err($sformatf("%s: WLAST %0d on beat %0d of %0d", t.sprint(), last, t.w_seen, t.beats()));
    end
    t.data.push_back(data);
    t.strb.push_back(strb);
    t.w_seen++;
    w_beats[bin(t)]++;
    if (t.w_seen == t.beats()) begin
      t.t_last_w = cycle;
      void'(w_pend.pop_front());
    end
  endfunction

  // Oldest outstanding burst of an ID; -1 when there is none
  local function int find_id(ref od_axi_txn q[$], input bit [7:0] id);
    foreach (q[i]) if (q[i].id == id) return i;
    return -1;
  endfunction

  // The design dropped everything in flight (reset)
  function void clear();
    foreach (aw_out[i]) sb.forget(aw_out[i]);
    aw_out.delete();
    w_pend.delete();
    early_data.delete();
    early_strb.delete();
    early_last.delete();
    ar_out.delete();
  endfunction

  function int outstanding();
    return aw_out.size() + ar_out.size();
  endfunction

  function void sample(longint unsigned cyc);
    od_axi_pkg::slv_req_t q;
    od_axi_pkg::slv_rsp_t r;
    cycle = cyc;
    q = vif.axis_req;
    r = vif.axis_rsp;
    // AW, then the W beat of this cycle (it may be the first beat of this AW)
    if (q.aw_valid && r.aw_ready) begin
      od_axi_txn t;
      t = from_ax(q.aw, 1'b1);
      n_aw++;
      aw_out.push_back(t);
      w_pend.push_back(t);
      if (aw_out.size() > max_out_w) max_out_w = aw_out.size();
      if (aw_out.size() > cfg.dut_cfg.axis_outstanding) begin
        err($sformatf("%0d write bursts accepted without B, the limit is %0d", aw_out.size(),
                      cfg.dut_cfg.axis_outstanding));
      end
      while (early_data.size() != 0 && w_pend.size() != 0 && w_pend[0] == t) begin
        add_w(t, early_data.pop_front(), early_strb.pop_front(), early_last.pop_front());
      end
    end
    if (q.w_valid && r.w_ready) begin
      if (w_pend.size() != 0 && early_data.size() == 0) begin
        add_w(w_pend[0], q.w.data, q.w.strb, q.w.last);
      end else begin
        early_data.push_back(q.w.data);
        early_strb.push_back(q.w.strb);
        early_last.push_back(q.w.last);
      end
    end
    // B
    if (r.b_valid && q.b_ready) begin
      int i;
      i = find_id(aw_out, 8'(r.b.id));
      if (i < 0) begin
        err($sformatf("B with ID %0h and no write burst of that ID outstanding", r.b.id));
      end else begin
        od_axi_txn t;
        t = aw_out[i];
        if (i != 0 && in_order_ids) begin
          err($sformatf("B of %s ahead of the older %s", t.sprint(), aw_out[0].sprint()));
        end
        if (t.w_seen != t.beats()) begin
          err($sformatf("B of %s after %0d of its %0d W beats", t.sprint(), t.w_seen, t.beats()));
        end else if (t.t_last_w == cycle) begin
          err($sformatf("B of %s in the cycle of its last W beat", t.sprint()));
        end
        t.bresp = r.b.resp;
        t.t_done = cycle;
        t.done = 1'b1;
        aw_out.delete(i);
        sb.write_done(t);
        done_q.push_back(t);
      end
    end
    // AR
    if (q.ar_valid && r.ar_ready) begin
      od_axi_txn t;
      t = from_ax(q.ar, 1'b0);
      n_ar++;
      ar_out.push_back(t);
      if (ar_out.size() > max_out_r) max_out_r = ar_out.size();
      if (ar_out.size() > cfg.dut_cfg.axis_outstanding) begin
        err($sformatf("%0d read bursts accepted before their last R beat, the limit is %0d",
                      ar_out.size(), cfg.dut_cfg.axis_outstanding));
      end
    end
    // R
    if (r.r_valid && q.r_ready) begin
      int i;
      i = find_id(ar_out, 8'(r.r.id));
      if (i < 0) begin
        err($sformatf("R beat with ID %0h and no read burst of that ID outstanding", r.r.id));
      end else begin
        od_axi_txn t;
        bit        last_exp;
        t = ar_out[i];
        if (i != 0 && in_order_ids) begin
          err($sformatf("R beat of %s ahead of the older %s", t.sprint(), ar_out[0].sprint()));
        end
        if (t.data.size() == 0) t.t_first = cycle;
        t.data.push_back(r.r.data);
        t.rresp.push_back(r.r.resp);
        t.rlast.push_back(r.r.last);
        r_beats[bin(t)]++;
        last_exp = (t.data.size() == t.beats());
        if (r.r.last != last_exp) begin
          err($sformatf("%s: RLAST %0d on beat %0d of %0d", t.sprint(), r.r.last,
                        t.data.size() - 1, t.beats()));
        end
        if (last_exp) begin
          t.t_done = cycle;
          t.done = 1'b1;
          ar_out.delete(i);
          sb.read_done(t);
          done_q.push_back(t);
        end
      end
    end
  endfunction

endclass
