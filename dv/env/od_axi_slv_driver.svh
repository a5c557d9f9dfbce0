// od_axi_slv_driver: the responding side of the AXI slave agent on the design's master port
// (od_tb_if.axim_req from the design, axim_rsp driven here). Accepts AW, W (also ahead of
// their AW) and AR with random ready (percent of cycles), up to max_out bursts per direction;
// performs a write on the memory model when its last W beat arrives and answers B after a
// random latency; answers a read with its R beats after a random latency, with random gaps
// between beats. Responses keep AXI4 order per ID; with reorder set, a response whose ID has
// no older one pending may overtake older responses of other IDs (R bursts are never
// interleaved). Checks the design as master: WLAST exactly on the last beat of each burst.
// Channels without valid carry random payloads. drive()/sample() are called by the agent as in
// the master agent (after the falling edge, on the strobe before the rising edge).
class od_axi_slv_driver;

  virtual od_tb_if      vif;
  od_test_status        st;
  od_axi_slv_mem        mem;
  // settings
  int unsigned          aw_ready_pct;
  int unsigned          w_ready_pct;
  int unsigned          ar_ready_pct;
  int unsigned          b_lat_min;
  int unsigned          b_lat_max;
  int unsigned          r_lat_min;
  int unsigned          r_lat_max;
  int unsigned          r_gap_pct;
  int unsigned          max_out;
  bit                   reorder;
  // state
  od_axi_txn            aw_acc[$];       // AW accepted, W beats not complete
  bit [63:0]            early_data[$];
  bit [7:0]             early_strb[$];
  bit                   early_last[$];
  od_axi_txn            b_q[$];          // writes performed, B not yet given
  od_axi_txn            r_q[$];          // reads accepted, not all R beats given
  int                   b_sel;           // presented B (index into b_q), -1 none
  int                   r_sel;           // R burst in progress (index into r_q), -1 none
  int unsigned          r_beat;
  bit                   r_on;
  od_axi_pkg::mst_rsp_t rsp;
  longint unsigned      cycle;
  // counts
  longint unsigned      n_aw;
  longint unsigned      n_w;
  longint unsigned      n_b;
  longint unsigned      n_ar;
  longint unsigned      n_r;
  longint unsigned      n_reordered;     // responses that overtook an older one

  function new(virtual od_tb_if v, od_test_status s, od_axi_slv_mem m);
    vif = v;
    st = s;
    mem = m;
    aw_ready_pct = 80;
    w_ready_pct = 80;
    ar_ready_pct = 80;
    b_lat_min = 1;
    b_lat_max = 8;
    r_lat_min = 1;
    r_lat_max = 8;
    r_gap_pct = 15;
    max_out = 8;
    reorder = 1'b1;
    n_aw = 0;
    n_w = 0;
    n_b = 0;
    n_ar = 0;
    n_r = 0;
    n_reordered = 0;
    clear();
  endfunction

  function void clear();
    aw_acc.delete();
    early_data.delete();
    early_strb.delete();
    early_last.delete();
    b_q.delete();
    r_q.delete();
    b_sel = -1;
    r_sel = -1;
    r_beat = 0;
    r_on = 1'b0;
    rsp = '0;
  endfunction

  local function bit pct(int unsigned p);
    return $urandom_range(99) < p;
  endfunction

  local function void err(string msg);
    st.fail("axi slave agent", $sformatf("cycle %0d: %s", cycle, msg));
  endfunction

  // Index of a response that may go now: the oldest ready one, or with reorder any ready one
  // whose ID has no older entry in the queue; -1 when none
  local function int choose(ref od_axi_txn q[$]);
    int cand[$];
    foreach (q[i]) begin
      bit older_same;
      if (q[i].t_first > cycle) continue;
      older_same = 1'b0;
      for (int j = 0; j < i; j++) if (q[j].id == q[i].id) older_same = 1'b1;
      if (older_same) continue;
      if (!reorder && i != 0) continue;
      cand.push_back(i);
      if (!reorder) break;
    end
    if (cand.size() == 0) return -1;
    begin
      int k;
      k = cand[$urandom_range(cand.size() - 1)];
      if (k != 0) n_reordered++;
      return k;
    end
  endfunction

  local function od_axi_txn from_ax(od_axi_pkg::mst_ax_t a, bit wr);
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

  // Performs the write and schedules its B
  local function void write_complete(od_axi_txn t);
    bit [1:0] resp;
    bit       perform;
    resp = mem.resp_for(t);
    perform = (resp == od_axi_pkg::RESP_OKAY);
    if (perform && t.lock) begin
      if (mem.excl_write(t)) resp = od_axi_pkg::RESP_EXOKAY;
      else perform = 1'b0;
    end
    if (perform && t.size <= 3) begin
      for (int unsigned n = 0; n < t.beats(); n++) begin
        int unsigned lo;
        int unsigned hi;
        bit [31:0]   base;
        t.lanes(n, lo, hi);
        base = (t.beat_addr(n) / od_axi_txn::DATA_BYTES) * od_axi_txn::DATA_BYTES;
        for (int unsigned l = lo; l <= hi; l++) begin
          if (t.strb[n][l]) mem.wr(base + l, t.data[n][8 * l +: 8]);
        end
      end
    end
    t.bresp = resp;
    t.t_last_w = cycle;
    t.t_first = cycle + 64'(od_axi_traffic::urange(b_lat_min, b_lat_max));
    b_q.push_back(t);
  endfunction

  local function void add_w(od_axi_txn t, bit [63:0] data, bit [7:0] strb, bit last);
    if (last != (t.w_seen == t.beats() - 1)) begin
      err($sformatf("%s: WLAST %0d on beat %0d of %0d", t.sprint(), last, t.w_seen, t.beats()));
    end
    t.data.push_back(data);
    t.strb.push_back(strb);
    t.w_seen++;
    if (t.w_seen == t.beats()) begin
      void'(aw_acc.pop_front());
      write_complete(t);
    end
  endfunction

  function void drive();
    od_axi_txn t;
    rsp.aw_ready = (aw_acc.size() + b_q.size() < max_out) && pct(aw_ready_pct);
    rsp.w_ready = pct(w_ready_pct);
    rsp.ar_ready = (r_q.size() < max_out) && pct(ar_ready_pct);
    // B
    if (b_sel < 0) b_sel = choose(b_q);
    rsp.b_valid = (b_sel >= 0);
    if (b_sel >= 0) begin
      rsp.b.id = b_q[b_sel].id[od_axi_pkg::MST_ID_W-1:0];
      rsp.b.resp = b_q[b_sel].bresp;
    end else begin
      rsp.b = od_axi_pkg::mst_b_t'($urandom());
    end
    // R: one burst at a time, gaps only between beats that are not yet presented
    if (r_sel < 0) begin
      r_sel = choose(r_q);
      r_beat = 0;
    end
    if (r_sel >= 0 && !r_on && !pct(r_gap_pct)) begin
      bit [31:0] base;
      // the beat is read from the memory once and held until taken
      r_on = 1'b1;
      t = r_q[r_sel];
      base = (t.beat_addr(r_beat) / od_axi_txn::DATA_BYTES) * od_axi_txn::DATA_BYTES;
      rsp.r.id = t.id[od_axi_pkg::MST_ID_W-1:0];
      for (int l = 0; l < 8; l++) rsp.r.data[8 * l +: 8] = mem.rd(base + l);
      rsp.r.resp = mem.beat_resp(t.beat_addr(r_beat), t.bresp);
      rsp.r.last = (r_beat == t.beats() - 1);
    end
    rsp.r_valid = r_on;
    if (!r_on) begin
      rsp.r = od_axi_pkg::mst_r_t'({$urandom(), $urandom(), $urandom()});
    end
    vif.axim_rsp = rsp;
  endfunction

  function void drive_idle();
    rsp = '0;
    vif.axim_rsp = rsp;
  endfunction

  function void sample(longint unsigned cyc);
    od_axi_pkg::mst_req_t q;
    cycle = cyc;
    q = vif.axim_req;
    if (q.aw_valid && rsp.aw_ready) begin
      od_axi_txn t;
      t = from_ax(q.aw, 1'b1);
      n_aw++;
      aw_acc.push_back(t);
      while (early_data.size() != 0 && aw_acc.size() != 0 && aw_acc[0] == t) begin
        add_w(t, early_data.pop_front(), early_strb.pop_front(), early_last.pop_front());
      end
    end
    if (q.w_valid && rsp.w_ready) begin
      n_w++;
      if (aw_acc.size() != 0 && early_data.size() == 0) begin
        add_w(aw_acc[0], q.w.data, q.w.strb, q.w.last);
      end else begin
        early_data.push_back(q.w.data);
        early_strb.push_back(q.w.strb);
        early_last.push_back(q.w.last);
      end
    end
    if (rsp.b_valid && q.b_ready) begin
      n_b++;
      b_q.delete(b_sel);
      b_sel = -1;
    end
    if (q.ar_valid && rsp.ar_ready) begin
      od_axi_txn t;
      t = from_ax(q.ar, 1'b0);
      n_ar++;
      t.bresp = mem.resp_for(t);
      if (t.lock && t.bresp == od_axi_pkg::RESP_OKAY) begin
        mem.excl_read(t);
        t.bresp = od_axi_pkg::RESP_EXOKAY;
      end
      t.t_first = cycle + 64'(od_axi_traffic::urange(r_lat_min, r_lat_max));
      r_q.push_back(t);
    end
    if (rsp.r_valid && q.r_ready) begin
      n_r++;
      r_on = 1'b0;
      r_beat++;
      if (r_beat == r_q[r_sel].beats()) begin
        r_q.delete(r_sel);
        r_sel = -1;
        r_beat = 0;
      end
    end
  endfunction

  function string summary();
    return $sformatf("AW %0d, W %0d, B %0d, AR %0d, R %0d (%0d responses reordered)", n_aw, n_w,
                     n_b, n_ar, n_r, n_reordered);
  endfunction

endclass
