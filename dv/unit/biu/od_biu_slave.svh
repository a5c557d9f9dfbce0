// od_biu_slave: AXI4 slave memory model on the BIU's master port. Random ready on AR, AW and W;
// each accepted transaction answers after a random latency; read responses are in order per ID
// and interleaved at random between the three read IDs (fetch, load, debug); B responses in write
// order per ID (store, debug), interleaved at random between the two. Addresses in
// the two error windows answer SLVERR or DECERR and write nothing; reads and writes elsewhere
// get an injected SLVERR at a configured rate (an injected write error still writes). A write
// takes effect in the memory when its B is taken. Checks the master's side of the protocol
// (a valid, once raised, stays with its payload until taken; single-beat INCR fields; the
// specification's IDs, attributes, sizes and alignment; strobes exactly the addressed bytes) and
// counts the transactions in flight on the bus. Debug transactions are logged apart from the
// core's, for the debug requester.
class od_biu_slave;
  typedef struct {
    bit [3:0]    id;
    bit [31:0]   addr;
    bit [2:0]    size;
    bit [1:0]    resp;
    int unsigned ready_at;
    int unsigned seq;  // acceptance order over both read IDs
  } rd_t;

  typedef struct {
    bit [3:0]  id;
    bit [31:0] addr;
    bit [2:0]  size;
  } aw_t;

  typedef struct {
    bit [63:0] data;
    bit [7:0]  strb;
  } w_t;

  typedef struct {
    bit [3:0]    id;
    bit [31:0]   addr;
    bit [2:0]    size;
    bit [63:0]   data;
    bit [7:0]    strb;
    bit [1:0]    resp;
    bit          apply;
    int unsigned ready_at;
  } wr_t;

  virtual od_biu_if vif;
  od_biu_cfg        cfg;
  od_biu_rng        rng;
  od_biu_status     st;
  od_biu_mem        mem;

  rd_t              rq                [3] [$];  // per read ID (fetch, load, debug), oldest first
  rd_t              fetch_log         [$];  // accepted fetch reads, for the fetch agent
  rd_t              load_log          [$];  // accepted loads, for the load-store agent
  rd_t              dbg_rd_log        [$];  // accepted debug reads, for the debug requester
  aw_t              awq               [$];
  w_t               wq                [$];
  wr_t              bq                [2] [$];  // paired writes waiting for B (store, debug)
  wr_t              wr_log            [$];  // paired store writes, for the load-store agent
  wr_t              dbg_wr_log        [$];  // paired debug writes, for the debug requester
  int unsigned      last_b_at         [2];  // per write ID: B order follows the write order
  bit               r_busy;
  int unsigned      r_sel;
  bit               b_busy;
  int unsigned      b_sel;
  int unsigned      rd_out;  // reads accepted on AR, R not yet taken
  int unsigned      wr_out;  // writes accepted on AW, B not yet taken
  int unsigned      rd_seq;
  // handshakes of the current cycle, for the other classes
  bit               r_hs;
  rd_t              r_done;
  bit               b_hs;
  wr_t              b_done;
  // previous cycle, for the stability checks
  bit               ar_wait;
  bit               aw_wait;
  bit               w_wait;
  axi_req_t         prev;

  function new(virtual od_biu_if vif, od_biu_cfg cfg, od_biu_rng rng, od_biu_status st);
    this.vif = vif;
    this.cfg = cfg;
    this.rng = rng;
    this.st  = st;
    mem      = new();
    on_reset();
  endfunction

  function void on_reset();
    foreach (rq[i]) rq[i].delete();
    fetch_log.delete();
    load_log.delete();
    dbg_rd_log.delete();
    awq.delete();
    wq.delete();
    foreach (bq[i]) bq[i].delete();
    wr_log.delete();
    dbg_wr_log.delete();
    r_busy    = 1'b0;
    b_busy    = 1'b0;
    rd_out    = 0;
    wr_out    = 0;
    last_b_at = '{0, 0};
    ar_wait   = 1'b0;
    aw_wait   = 1'b0;
    w_wait    = 1'b0;
    r_hs      = 1'b0;
    b_hs      = 1'b0;
  endfunction

  function int unsigned latency();
    return rng.range(cfg.lat_min, cfg.lat_max);
  endfunction

  // Queue of a read ID and of a write ID
  static function int unsigned rd_idx(bit [3:0] id);
    return (id == 4'(IdFetch)) ? 0 : (id == 4'(IdLoad)) ? 1 : 2;
  endfunction

  static function int unsigned wr_idx(bit [3:0] id);
    return (id == 4'(IdDebug)) ? 1 : 0;
  endfunction

  // Bytes of the beat that a transfer of size at addr covers
  static function bit [7:0] lanes(bit [31:0] addr, bit [2:0] size);
    bit [7:0] m;
    m = 8'((1 << (1 << size)) - 1);
    return m << addr[2:0];
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Drive (after the falling edge): readies and responses
  // -----------------------------------------------------------------------------------------------
  function void drive();
    int unsigned cand[$];
    rd_t         r;
    vif.axi_rsp          = '0;
    vif.axi_rsp.ar_ready = rng.chance(cfg.ar_ready_p);
    vif.axi_rsp.aw_ready = rng.chance(cfg.aw_ready_p);
    vif.axi_rsp.w_ready  = rng.chance(cfg.w_ready_p);
    if (!r_busy) begin
      for (int i = 0; i < 3; i++) begin
        if (rq[i].size() != 0 && rq[i][0].ready_at <= st.cycle) cand.push_back(i);
      end
      if (cand.size() != 0 && rng.chance(cfg.resp_p)) begin
        r_sel  = cand[rng.below(cand.size())];
        r_busy = 1'b1;
      end
    end
    if (r_busy) begin
      r = rq[r_sel][0];
      vif.axi_rsp.r_valid = 1'b1;
      vif.axi_rsp.r.id    = r.id;
      vif.axi_rsp.r.resp  = r.resp;
      vif.axi_rsp.r.last  = 1'b1;
      vif.axi_rsp.r.data  = (r.resp != 2'b00) ? rng.next64() : mem.beat(r.addr);
    end else begin
      vif.axi_rsp.r.data = rng.next64();  // junk without valid
    end
    cand.delete();
    if (!b_busy) begin
      for (int i = 0; i < 2; i++) begin
        if (bq[i].size() != 0 && bq[i][0].ready_at <= st.cycle) cand.push_back(i);
      end
      if (cand.size() != 0 && rng.chance(cfg.resp_p)) begin
        b_sel  = cand[rng.below(cand.size())];
        b_busy = 1'b1;
      end
    end
    if (b_busy) begin
      vif.axi_rsp.b_valid = 1'b1;
      vif.axi_rsp.b.id    = bq[b_sel][0].id;
      vif.axi_rsp.b.resp  = bq[b_sel][0].resp;
    end
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Sample (settled, before the rising edge): handshakes and protocol checks
  // -----------------------------------------------------------------------------------------------
  function void sample();
    axi_req_t q;
    q    = vif.axi_req;
    r_hs = 1'b0;
    b_hs = 1'b0;
    if (ar_wait && !(q.ar_valid && q.ar == prev.ar)) st.error("AR withdrawn or changed");
    if (aw_wait && !(q.aw_valid && q.aw == prev.aw)) st.error("AW withdrawn or changed");
    if (w_wait && !(q.w_valid && q.w == prev.w)) st.error("W withdrawn or changed");
    if (!q.r_ready || !q.b_ready) st.error("r_ready or b_ready low");
    if (q.ar_valid && !vif.axi_rsp.ar_ready) st.count("ar_stall");
    if (q.aw_valid && !vif.axi_rsp.aw_ready) st.count("aw_stall");
    if (q.w_valid && !vif.axi_rsp.w_ready) st.count("w_stall");
    ar_wait = q.ar_valid && !vif.axi_rsp.ar_ready;
    aw_wait = q.aw_valid && !vif.axi_rsp.aw_ready;
    w_wait  = q.w_valid && !vif.axi_rsp.w_ready;
    prev    = q;
    // R and B first: a transaction accepted in this cycle cannot answer in it
    if (r_busy && q.r_ready) begin
      r_hs   = 1'b1;
      r_done = rq[r_sel].pop_front();
      r_busy = 1'b0;
      rd_out--;
      if (r_done.id == 4'(IdLoad) && rq[0].size() != 0 && rq[0][0].seq < r_done.seq) begin
        st.count("rd_reorder");
      end
      if (r_done.id == 4'(IdDebug) && (rq[0].size() != 0 || rq[1].size() != 0)) begin
        st.count("dbg_rd_overtakes");
      end
    end
    if (b_busy && q.b_ready) begin
      b_hs   = 1'b1;
      b_done = bq[b_sel].pop_front();
      b_busy = 1'b0;
      if (b_done.id == 4'(IdDebug) && bq[0].size() != 0) st.count("dbg_b_overtakes");
      wr_out--;
      if (b_done.apply) begin
        for (int k = 0; k < 8; k++) begin
          if (b_done.strb[k]) mem.wr[{b_done.addr[31:3], 3'(k)}] = b_done.data[8*k+:8];
        end
      end
    end
    if (q.ar_valid && vif.axi_rsp.ar_ready) accept_ar(q.ar);
    if (q.aw_valid && vif.axi_rsp.aw_ready) begin
      check_ax(q.aw, "AW");
      if (q.aw.id == 4'(IdStore)) begin
        if (q.aw.cache != 4'b0000 || q.aw.prot != 3'b000) st.error("store AW cache/prot");
      end else if (q.aw.id == 4'(IdDebug)) begin
        if (q.aw.cache != 4'b0000 || q.aw.prot != 3'b001) st.error("debug AW cache/prot");
      end else begin
        st.error($sformatf("AW ID %0d", q.aw.id));
      end
      if (q.aw.size > 3'd2) st.error($sformatf("AW size %0d above the word", q.aw.size));
      if (wq.size() == 0) st.count("aw_before_w");
      awq.push_back('{id: q.aw.id, addr: q.aw.addr, size: q.aw.size});
      wr_out++;
      if (wr_out > WrMax) st.error($sformatf("%0d writes outstanding on the bus", wr_out));
    end
    if (q.w_valid && vif.axi_rsp.w_ready) begin
      if (!q.w.last) st.error("W beat of a single-beat write without last");
      if (awq.size() == 0) st.count("w_before_aw");
      wq.push_back('{data: q.w.data, strb: q.w.strb});
    end
    while (awq.size() != 0 && wq.size() != 0) pair();
  endfunction

  function void check_ax(od_axi_pkg::mst_ax_t a, string ch);
    if (a.len != 8'd0) st.error($sformatf("%s len %0d (single beats only)", ch, a.len));
    if (a.burst != od_axi_pkg::BURST_INCR) st.error($sformatf("%s burst %0d", ch, a.burst));
    if (a.lock) st.error($sformatf("%s lock set", ch));
    if (a.qos != 4'd0) st.error($sformatf("%s qos %0d", ch, a.qos));
    if ((a.addr & ((32'd1 << a.size) - 1)) != 0) begin
      st.error($sformatf("%s address %08h not aligned to size %0d", ch, a.addr, a.size));
    end
  endfunction

  function void accept_ar(od_axi_pkg::mst_ax_t a);
    rd_t r;
    check_ax(a, "AR");
    if (a.id == 4'(IdFetch)) begin
      if (a.size != 3'd3) st.error($sformatf("fetch AR size %0d", a.size));
      if (a.cache != 4'b0010 || a.prot != 3'b100) st.error("fetch AR cache/prot");
    end else if (a.id == 4'(IdLoad)) begin
      if (a.size > 3'd2) st.error($sformatf("load AR size %0d", a.size));
      if (a.cache != 4'b0000 || a.prot != 3'b000) st.error("load AR cache/prot");
    end else if (a.id == 4'(IdDebug)) begin
      if (a.size > 3'd2) st.error($sformatf("debug AR size %0d", a.size));
      if (a.cache != 4'b0000 || a.prot != 3'b001) st.error("debug AR cache/prot");
    end else begin
      st.error($sformatf("AR ID %0d", a.id));
      return;
    end
    r.id       = a.id;
    r.addr     = a.addr;
    r.size     = a.size;
    r.resp     = window_resp(a.addr);
    r.ready_at = st.cycle + latency();
    r.seq      = rd_seq++;
    if (r.resp == 2'b00 && rng.chance(cfg.rd_err_p)) r.resp = 2'b10;
    rq[rd_idx(a.id)].push_back(r);
    if (a.id == 4'(IdFetch)) fetch_log.push_back(r);
    else if (a.id == 4'(IdLoad)) load_log.push_back(r);
    else dbg_rd_log.push_back(r);
    rd_out++;
    if (rd_out > RdMax) st.error($sformatf("%0d reads outstanding on the bus", rd_out));
  endfunction

  function void pair();
    aw_t         a;
    w_t          w;
    wr_t         e;
    int unsigned k;
    a = awq.pop_front();
    w = wq.pop_front();
    if (w.strb != lanes(a.addr, a.size)) begin
      st.error($sformatf("W strobes %02h for AW %08h size %0d", w.strb, a.addr, a.size));
    end
    k          = wr_idx(a.id);
    e.id       = a.id;
    e.addr     = a.addr;
    e.size     = a.size;
    e.data     = w.data;
    e.strb     = w.strb;
    e.resp     = window_resp(a.addr);
    e.apply    = (e.resp == 2'b00);
    e.ready_at = st.cycle + latency();
    if (e.ready_at < last_b_at[k]) e.ready_at = last_b_at[k];
    last_b_at[k] = e.ready_at;
    if (e.resp == 2'b00 && rng.chance(cfg.wr_err_p)) e.resp = 2'b10;
    bq[k].push_back(e);
    if (k == 0) wr_log.push_back(e);
    else dbg_wr_log.push_back(e);
  endfunction

  function bit idle();
    return rq[0].size() == 0 && rq[1].size() == 0 && rq[2].size() == 0 && awq.size() == 0 &&
        wq.size() == 0 && bq[0].size() == 0 && bq[1].size() == 0;
  endfunction
endclass
