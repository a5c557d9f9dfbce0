// od_biu_lsu: the load-store unit's side of the BIU data ports, running a random program of
// loads, stores and FENCEs in program order. Stores enter a model of the store buffer
// (Cfg.sb_entries entries) whose head is presented on st_req until granted; the program-order
// reference memory takes each store when it enters (stores to an error window write nothing).
// A load first waits, as the LSU does, until no buffered store and no write the BIU reports in
// flight (ld_overlap) writes one of its bytes, decided one cycle before its request is raised;
// the request is held until granted and the expected bytes are the reference's at the grant.
// A FENCE waits for an empty buffer and wr_idle. Every cycle ld_overlap and wr_idle are checked
// against the stores granted and not yet answered on B, and each paired AW + W on the bus
// against the granted store of the same order.
class od_biu_lsu;
  typedef struct {
    bit [31:2] waddr;
    bit [3:0]  be;
    bit [31:0] data;
  } st_t;

  typedef enum int unsigned {
    S_IDLE,
    S_STORE,
    S_LD_WAIT,
    S_LD_REQ,
    S_LD_RSP,
    S_FENCE
  } state_e;

  virtual od_biu_if            vif;
  od_biu_cfg                   cfg;
  od_biu_rng                   rng;
  od_biu_status                st;
  od_biu_slave                 slv;
  od_biu_mem                   ref_mem;
  st_t                         sbq          [$];  // store buffer model, oldest first
  st_t                         granted      [$];  // granted, AW + W not yet paired on the bus
  st_t                         inflight     [$];  // granted, B not yet taken
  state_e                      state;
  st_t                         pend_st;
  bit                   [31:0] ld_addr;
  bit                   [ 1:0] ld_size;
  bit                   [ 7:0] ld_exp       [4];
  int unsigned                 ld_start;
  int unsigned                 loads;
  int unsigned                 lat_min_seen;
  int unsigned                 lat_max_seen;
  int unsigned                 win_stores;

  function new(virtual od_biu_if vif, od_biu_cfg cfg, od_biu_rng rng, od_biu_status st,
               od_biu_slave slv);
    this.vif     = vif;
    this.cfg     = cfg;
    this.rng     = rng;
    this.st      = st;
    this.slv     = slv;
    ref_mem      = new();
    lat_min_seen = '1;
    on_reset();
  endfunction

  // Reset: buffered and in-flight stores are lost with the design's and the slave's state; the
  // reference restarts from the slave's memory.
  function void on_reset();
    sbq.delete();
    granted.delete();
    inflight.delete();
    state = S_IDLE;
    ref_mem.copy_from(slv.mem);
  endfunction

  static function bit [3:0] bytes_of(bit [1:0] off, bit [1:0] size);
    case (size)
      2'd0:    return 4'b0001 << off;
      2'd1:    return 4'b0011 << off;
      default: return 4'b1111;
    endcase
  endfunction

  static function bit [1:0] first_byte(bit [3:0] be);
    for (int k = 0; k < 4; k++) if (be[k]) return 2'(k);
    return 2'd0;
  endfunction

  static function bit overlaps(st_t s, bit [31:0] a, bit [1:0] size);
    return (s.waddr == a[31:2]) && ((s.be & bytes_of(a[1:0], size)) != 4'b0000);
  endfunction

  function bit [31:0] pick_addr(bit [1:0] size);
    bit [31:0] a;
    if (rng.chance(cfg.data_err_p)) begin
      a = (rng.below(2) != 0 ? SlvErrBase : DecErrBase) + rng.below(ErrBytes);
    end else if (rng.chance(cfg.hot_p)) begin
      a = DataBase + 4 * rng.below(cfg.hot_words) + rng.below(4);
    end else begin
      a = DataBase + rng.below(DataBytes);
    end
    return a & ~((32'd1 << size) - 1);
  endfunction

  function bit [1:0] pick_size();
    return 2'(rng.below(3));
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Drive (after the falling edge)
  // -----------------------------------------------------------------------------------------------
  function void drive(bit gen);
    bit [31:0] a;
    bit [1:0]  sz;
    if (sbq.size() != 0) begin
      vif.st_req.valid = 1'b1;
      vif.st_req.addr  = sbq[0].waddr;
      vif.st_req.be    = sbq[0].be;
      vif.st_req.data  = sbq[0].data;
    end else begin
      vif.st_req       = '0;
      vif.st_req.addr  = 30'(rng.next());
      vif.st_req.be    = 4'b1111;
      vif.st_req.data  = rng.next();
    end
    if (state == S_IDLE && gen && rng.chance(cfg.op_p)) begin
      if (rng.chance(cfg.fence_p)) begin
        state = S_FENCE;
      end else if (rng.chance(cfg.load_p)) begin
        ld_size = pick_size();
        ld_addr = pick_addr(ld_size);
        state   = S_LD_WAIT;
      end else begin
        sz            = pick_size();
        a             = pick_addr(sz);
        pend_st.waddr = a[31:2];
        pend_st.be    = bytes_of(a[1:0], sz);
        pend_st.data  = rng.next();
        state         = S_STORE;
      end
    end
    if (state == S_STORE && sbq.size() < SbN) begin
      sbq.push_back(pend_st);
      if (window_resp({pend_st.waddr, 2'b00}) == 2'b00) begin
        ref_mem.write_word({pend_st.waddr, 2'b00}, pend_st.be, pend_st.data);
      end
      state = S_IDLE;
    end
    vif.ld_req.valid = (state == S_LD_REQ);
    if (state inside {S_LD_WAIT, S_LD_REQ, S_LD_RSP}) begin
      vif.ld_req.addr = ld_addr;
      vif.ld_req.size = ld_size;
    end else begin
      sz              = pick_size();
      vif.ld_req.addr = rng.next() & ~((32'd1 << sz) - 1);
      vif.ld_req.size = sz;
    end
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Sample (settled, before the rising edge)
  // -----------------------------------------------------------------------------------------------
  function void sample(bit measure, bit rd_credits_used);
    bit                exp_ov;
    bit                sb_ov;
    st_t               s;
    od_biu_slave::wr_t e;
    state_e            st0;
    st0 = state;
    // ld_overlap and wr_idle from the stores granted in earlier cycles and not yet answered
    exp_ov = 1'b0;
    foreach (inflight[i]) exp_ov |= overlaps(inflight[i], vif.ld_req.addr, vif.ld_req.size);
    if (vif.ld_overlap !== exp_ov) begin
      st.error($sformatf("ld_overlap %0b for %08h size %0d, expected %0b", vif.ld_overlap,
                         vif.ld_req.addr, vif.ld_req.size, exp_ov));
    end
    if (vif.wr_idle !== (inflight.size() == 0)) begin
      st.error($sformatf("wr_idle %0b with %0d writes in flight", vif.wr_idle, inflight.size()));
    end
    sb_ov = 1'b0;
    foreach (sbq[i]) sb_ov |= overlaps(sbq[i], ld_addr, ld_size);
    // store grant
    if (vif.st_gnt) begin
      if (sbq.size() == 0) begin
        st.error("store granted without a store request");
      end else begin
        s = sbq.pop_front();
        granted.push_back(s);
        inflight.push_back(s);
        if (measure) win_stores++;
      end
    end
    if (inflight.size() > WrMax) begin
      st.error($sformatf("%0d stores granted and not answered", inflight.size()));
    end
    if (inflight.size() == WrMax) st.count("wr_credit_full");
    // each AW + W pair on the bus is the next granted store
    while (slv.wr_log.size() != 0) begin
      e = slv.wr_log.pop_front();
      if (granted.size() == 0) begin
        st.error($sformatf("write %08h on the bus without a granted store", e.addr));
      end else begin
        s = granted.pop_front();
        if (e.addr != {s.waddr, first_byte(s.be)} || e.data != {s.data, s.data} ||
            e.strb != (s.waddr[2] ? {s.be, 4'b0000} : {4'b0000, s.be})) begin
          st.error($sformatf("write AW %08h size %0d W %016h/%02h for store %08h be %04b %08h",
                             e.addr, e.size, e.data, e.strb, {s.waddr, 2'b00}, s.be, s.data));
        end
      end
    end
    // B responses retire the oldest store in flight
    if (slv.b_hs && slv.b_done.id == 4'(IdStore)) begin
      if (inflight.size() == 0) begin
        st.error("B response without a store in flight");
      end else begin
        s = inflight.pop_front();
        if (slv.b_done.addr[31:2] != s.waddr) begin
          st.error($sformatf("B for %08h while %08h is the oldest store", slv.b_done.addr,
                             {s.waddr, 2'b00}));
        end
        st.count("store_b");
      end
    end
    if (vif.ld_gnt && st0 != S_LD_REQ) st.error("load granted without a load request");
    if (vif.ld_rsp.valid && st0 != S_LD_RSP) st.error("load response without a load");
    case (st0)
      S_LD_WAIT: begin
        if (sb_ov) st.count("overlap_sb_wait");
        if (vif.ld_overlap) st.count("overlap_wait");
        if (!sb_ov && !vif.ld_overlap) begin
          state    = S_LD_REQ;
          ld_start = st.cycle + 1;
        end
      end
      S_LD_REQ: begin
        if (vif.ld_gnt) begin
          for (int i = 0; i < 4; i++) ld_exp[i] = ref_mem.rd(ld_addr + i);
          state = S_LD_RSP;
        end else if (rd_credits_used) begin
          st.count("ld_blocked_by_fetch_credits");
        end
      end
      S_LD_RSP: if (vif.ld_rsp.valid) check_load();
      S_FENCE: begin
        if (sbq.size() == 0 && vif.wr_idle) begin
          st.count("fence");
          state = S_IDLE;
        end
      end
      default: ;
    endcase
  endfunction

  function void check_load();
    od_biu_slave::rd_t l;
    int unsigned       lat;
    bit [7:0]          got;
    state = S_IDLE;
    lat   = st.cycle - ld_start;
    if (lat < lat_min_seen) lat_min_seen = lat;
    if (lat > lat_max_seen) lat_max_seen = lat;
    loads++;
    if (slv.load_log.size() == 0) begin
      st.error("load response without a load read on the bus");
      return;
    end
    l = slv.load_log.pop_front();
    if (l.addr != ld_addr || l.size != {1'b0, ld_size}) begin
      st.error($sformatf("load %08h size %0d read as %08h size %0d on the bus", ld_addr, ld_size,
                         l.addr, l.size));
    end
    if (vif.ld_rsp.err != (l.resp != 2'b00)) begin
      st.error($sformatf("load %08h err %0b, slave answered %0d", ld_addr, vif.ld_rsp.err,
                         l.resp));
    end
    if (l.resp != 2'b00) begin
      st.count("load_err");
    end else begin
      for (int i = 0; i < (1 << ld_size); i++) begin
        got = vif.ld_rsp.data[8*(int'(ld_addr[2:0])+i)+:8];
        if (got != ld_exp[i]) begin
          st.error($sformatf("load %08h size %0d byte %0d is %02h, expected %02h", ld_addr,
                             ld_size, i, got, ld_exp[i]));
        end
      end
    end
    st.count("load_rsp");
    if (cfg.perf == 3 && lat != cfg.lat_min + 2) begin
      st.error($sformatf("load latency %0d cycles, specified %0d", lat, cfg.lat_min + 2));
    end
  endfunction

  function bit idle();
    return sbq.size() == 0 && inflight.size() == 0 && state inside {S_IDLE, S_FENCE};
  endfunction
endclass
