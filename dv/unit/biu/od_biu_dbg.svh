// od_biu_dbg: the debug unit's side of the BIU debug port (od_dbg_access), and its checker.
// It presents one random read or write at a time (byte, halfword or word; a window only the
// debugger writes, the instruction window, the error windows), holds it until dbg_gnt, and
// checks from the BIU page: no grant in the first cycle of a request (counted from the cycle
// after an abandoned access's response), no grant while an
// abandoned access is still on the bus, an aged request never passed by a fetch line request
// (read) or a store (write), the AXI transaction the slave saw (ID, address, size, strobes,
// data), the response exactly one cycle after the debug R or B handshake and only then, its
// error from the slave's answer, and the bytes of a read against its own reference memory.
// Abandoning a request (the debug unit reset alone, one to four cycles in which no request is
// presented) drops it; a granted one stays on the bus,
// and its response, which arrives while the requester waits for nothing or for a grant, is
// counted and dropped as od_dbg_access drops it.
class od_biu_dbg;
  typedef enum int unsigned {
    D_IDLE,
    D_REQ,
    D_RSP
  } state_e;

  typedef struct {
    bit        we;
    bit [31:0] addr;
    bit [1:0]  size;
    bit [3:0]  be;
    bit [31:0] wdata;
  } acc_t;

  virtual od_biu_if            vif;
  od_biu_cfg                   cfg;
  od_biu_rng                   rng;
  od_biu_status                st;
  od_biu_slave                 slv;
  od_biu_mem                   ref_mem;
  state_e                      state;
  acc_t                        cur;
  int unsigned                 req_start;  // first cycle the request was presented
  // cycles the request was presented, not granted, with no abandoned access on the bus
  int unsigned                 presented;
  bit                          stale;  // an abandoned, granted access is still on the bus
  bit                          stale_we;  // ... and it is a write
  int unsigned                 rst_hold;  // cycles the abandoning debug reset still lasts
  bit                   [ 7:0] exp         [4];
  bit                          rsp_due;  // a debug R or B was taken in the previous cycle
  bit                          rsp_due_err;
  int unsigned                 accesses;
  int unsigned                 lat_min_seen;
  int unsigned                 lat_max_seen;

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

  // Core reset: od_dbg_access is reset with the BIU (AND of both resets) and the slave loses
  // the transactions in flight; the reference restarts from the slave's memory.
  function void on_reset();
    state    = D_IDLE;
    stale    = 1'b0;
    rst_hold = 0;
    rsp_due = 1'b0;
    ref_mem.copy_from(slv.mem);
  endfunction

  function acc_t new_access();
    acc_t a;
    int unsigned w;
    a.we   = rng.chance(cfg.dbg_write_p);
    a.size = 2'(rng.below(3));
    w      = rng.below(1000);
    if (w < cfg.dbg_err_p) begin
      a.addr = (rng.below(2) != 0 ? SlvErrBase : DecErrBase) + rng.below(ErrBytes);
    end else if (!a.we && w < cfg.dbg_err_p + 300) begin
      a.addr = InstrBase + rng.below(InstrBytes);
    end else begin
      a.addr = DbgBase + rng.below(DbgBytes);
    end
    a.addr  = a.addr & ~((32'd1 << a.size) - 1);
    a.be    = od_biu_lsu::bytes_of(a.addr[1:0], a.size);
    a.wdata = rng.next();
    return a;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Drive (after the falling edge)
  // -----------------------------------------------------------------------------------------------
  function void drive(bit gen);
    if (gen && state != D_IDLE && rng.chance(cfg.dbg_abandon_p)) begin
      st.count("dbg_abandon");
      if (state == D_RSP) begin
        stale    = 1'b1;
        stale_we = cur.we;
      end
      state    = D_IDLE;
      rst_hold = rng.range(1, 4);
    end else if (rst_hold != 0) begin
      rst_hold--;
    end
    if (state == D_IDLE && rst_hold == 0 && gen && rng.chance(cfg.dbg_p)) begin
      cur       = new_access();
      state     = D_REQ;
      req_start = st.cycle;
      presented = 0;
      if (stale) st.count("dbg_wait_stale");
    end
    vif.dbg_req = '0;
    if (state == D_REQ) begin
      vif.dbg_req.valid = 1'b1;
      vif.dbg_req.we    = cur.we;
      vif.dbg_req.addr  = cur.addr;
      vif.dbg_req.size  = cur.size;
      vif.dbg_req.be    = cur.be;
      vif.dbg_req.wdata = cur.wdata;
    end else begin
      vif.dbg_req.we    = rng.below(2) != 0;
      vif.dbg_req.addr  = rng.next();
      vif.dbg_req.wdata = rng.next();
    end
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Sample (settled, before the rising edge)
  // -----------------------------------------------------------------------------------------------
  function void sample(bit measure);
    state_e st0;
    bit     stale0;
    bit     aged;
    st0    = state;
    stale0 = stale;
    aged   = (st0 == D_REQ) && (presented != 0) && !stale0;
    // The response: exactly one cycle after a debug R or B handshake, with its error
    if (vif.dbg_rsp.valid !== rsp_due || (rsp_due && vif.dbg_rsp.err !== rsp_due_err)) begin
      st.error($sformatf("debug response valid %0b err %0b, expected %0b err %0b",
                         vif.dbg_rsp.valid, vif.dbg_rsp.err, rsp_due, rsp_due_err));
    end
    if (vif.dbg_rsp.valid) begin
      if (st0 == D_RSP) begin
        check_response();
      end else if (stale) begin
        drop_stale();
      end else begin
        st.error("debug response without a debug access");
      end
    end
    // The grant
    if (vif.dbg_gnt) begin
      if (st0 != D_REQ) begin
        st.error("debug grant without a debug request");
      end else if (stale0) begin
        st.error("debug request granted while an abandoned access is on the bus");
      end else if (presented == 0) begin
        st.error("debug request granted in its first cycle with the port free");
      end else begin
        granted();
      end
    end
    // Priority of an aged request: before fetch and stores, after a load
    if (aged) begin
      if (!cur.we && vif.line_req.valid && vif.line_req_ready) begin
        st.error("fetch line accepted ahead of an aged debug read");
      end
      if (cur.we && vif.st_gnt) st.error("store granted ahead of an aged debug write");
      if (vif.dbg_gnt && !cur.we && vif.line_req.valid) st.count("dbg_over_fetch");
      if (vif.dbg_gnt && cur.we && vif.st_req.valid) st.count("dbg_over_store");
      if (!vif.dbg_gnt && !cur.we && vif.ld_gnt) st.count("dbg_behind_load");
      if (!vif.dbg_gnt) st.count("dbg_wait");
    end
    if (state == D_REQ && !stale0) presented++;
    // end of the cycle: a debug R or B taken now is answered in the next cycle
    rsp_due = 1'b0;
    if (slv.r_hs && slv.r_done.id == 4'(IdDebug)) begin
      rsp_due     = 1'b1;
      rsp_due_err = (slv.r_done.resp != 2'b00);
    end
    if (slv.b_hs && slv.b_done.id == 4'(IdDebug)) begin
      if (rsp_due) st.error("debug R and B in one cycle");
      rsp_due     = 1'b1;
      rsp_due_err = (slv.b_done.resp != 2'b00);
    end
  endfunction

  function void granted();
    state = D_RSP;
    if (cur.we) begin
      // only the debugger writes these bytes, one access at a time: the write lands (at its B)
      // before any later debug access is granted; an error window writes nothing
      if (window_resp(cur.addr) == 2'b00) ref_mem.write_word(cur.addr, cur.be, cur.wdata);
    end else begin
      for (int i = 0; i < 4; i++) exp[i] = ref_mem.rd(cur.addr + i);
    end
  endfunction

  // The abandoned access's response: its transaction is on the bus and leaves the slave's log
  function void drop_stale();
    stale = 1'b0;
    st.count("dbg_stale_rsp");
    if (!stale_we && slv.dbg_rd_log.size() != 0) void'(slv.dbg_rd_log.pop_front());
    else if (stale_we && slv.dbg_wr_log.size() != 0) void'(slv.dbg_wr_log.pop_front());
    else st.error("stale debug response without its transaction on the bus");
  endfunction

  function void check_response();
    od_biu_slave::rd_t r;
    od_biu_slave::wr_t w;
    int unsigned       lat;
    bit [7:0]          got;
    bit                err;
    state = D_IDLE;
    lat   = st.cycle - req_start;
    if (lat < lat_min_seen) lat_min_seen = lat;
    if (lat > lat_max_seen) lat_max_seen = lat;
    accesses++;
    if (cur.we) begin
      if (slv.dbg_wr_log.size() == 0) begin
        st.error("debug write answered without a debug write on the bus");
        return;
      end
      w = slv.dbg_wr_log.pop_front();
      if (w.addr != cur.addr || w.size != {1'b0, cur.size} || w.data != {cur.wdata, cur.wdata} ||
          w.strb != (cur.addr[2] ? {cur.be, 4'b0000} : {4'b0000, cur.be})) begin
        st.error($sformatf("debug write %08h size %0d %08h seen as AW %08h size %0d W %016h/%02h",
                           cur.addr, cur.size, cur.wdata, w.addr, w.size, w.data, w.strb));
      end
      err = (w.resp != 2'b00);
      st.count(err ? "dbg_wr_err" : "dbg_wr");
    end else begin
      if (slv.dbg_rd_log.size() == 0) begin
        st.error("debug read answered without a debug read on the bus");
        return;
      end
      r = slv.dbg_rd_log.pop_front();
      if (r.addr != cur.addr || r.size != {1'b0, cur.size}) begin
        st.error($sformatf("debug read %08h size %0d seen as %08h size %0d", cur.addr, cur.size,
                           r.addr, r.size));
      end
      err = (r.resp != 2'b00);
      if (!err) begin
        for (int i = 0; i < (1 << cur.size); i++) begin
          got = vif.dbg_rsp.rdata[8*(int'(cur.addr[1:0])+i)+:8];
          if (got != exp[i]) begin
            st.error($sformatf("debug read %08h size %0d byte %0d is %02h, expected %02h",
                               cur.addr, cur.size, i, got, exp[i]));
          end
        end
      end
      st.count(err ? "dbg_rd_err" : "dbg_rd");
    end
    if (cfg.perf == 4 && lat != cfg.lat_min + 3) begin
      st.error($sformatf("debug access latency %0d cycles, specified %0d", lat,
                         cfg.lat_min + 3));
    end
  endfunction

  function bit idle();
    return state == D_IDLE && !stale;
  endfunction
endclass
