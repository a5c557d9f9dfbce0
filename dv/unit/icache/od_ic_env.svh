// od_ic_env: the environment of the instruction-cache unit bench: drives od_icache's inputs one
// step after each rising edge, samples its outputs two steps later, and connects the bus agent,
// the model and the scoreboard. Sequences set the next cycle's inputs and call tick(); the
// tasks below are the fetch, CSR, register, debug and maintenance operations. In serial mode
// every fill request the BIU takes must be the model's next expected one (address, burst).
// Port checks: req_ready_o always 1; CSR reads answered in their cycle (hit for 0x7C8..0x7CD
// only); register responses in the next cycle; debug inspection answers two cycles after the
// read; event and parity pulses counted.
class od_ic_env;
  virtual od_ic_if vif;
  od_ic_rng        rng;
  od_ic_mem        mem;
  od_ic_model      model;
  od_ic_bus        bus;
  od_ic_sb         sb;
  int unsigned     cyc;
  bit              serial;
  string           errs[$];
  // inputs of the next cycle
  bit              n_req;
  fl_t             n_addr;
  bit              n_pair;
  bit              n_kill;
  bit              n_fencei;
  bit              n_csr_re;
  bit [11:0]       n_csr_raddr;
  bit              n_csr_we;
  bit [11:0]       n_csr_waddr;
  bit [31:0]       n_csr_wdata;
  bit              n_reg_v;
  bit              n_reg_we;
  bit [31:0]       n_reg_addr;
  bit [31:0]       n_reg_wdata;
  bit              n_dbg;
  bit              n_dbg_way;
  bit [11:0]       n_dbg_set;
  bit [1:0]        n_dbg_line;
  bit              n_dinv;       // a debug write granted (the unit's dbg_wr_i) ...
  bit [31:0]       n_dinv_addr;
  bit              dinv_cmd;     // ... is the invalidation command of the next cycle
  bit [31:0]       dinv_cmd_addr;
  entry_t          n_entry;
  // results
  bit              csr_hit;
  bit [31:0]       csr_rdata;
  bit              reg_pending;
  bit              reg_x_err;
  bit [31:0]       reg_x_data;
  bit              reg_check;
  bit [31:0]       reg_rdata;
  bit              reg_err;
  typedef struct {
    int unsigned due;
    int          way;
    int unsigned set;
    int          line;
    bit [31:0]   t;
    bit [31:0]   tm;
    data_t       d;
    bit [3:0]    dp;
    bit          dk;
  } dbgx_t;
  dbgx_t           dbgq[$];
  bit [31:0]       dbg_log[$];  // IC_TAG of every inspection answer, in order (for sequences)
  int unsigned     n_dbg_rsp;
  int unsigned     evt_cnt[4];
  int unsigned     perr_cnt;
  int unsigned     last_accept;
  int unsigned     op_cycle;   // last cycle with a slot-taking operation (maintenance, debug)
  od_ic_bus::rd_t  takes[$];   // fill requests taken, in order (for the sequences)
  int unsigned     n_unexp;
  bit              verbose;
  bit              dbg_strict;
  bit              refetch_q;   // a CSR write or FENCE.I in the previous cycle
  int unsigned     last_csr;    // cycle of the last CSR write or FENCE.I
  int unsigned     last_inval;  // cycle of the last invalidation (the model's buffers are made
                                // at the BIU's take, the design's at the miss: near an
                                // invalidation the model cannot tell which got noalloc)
  localparam int unsigned CsrGap = 4;
  bit              relax;       // +ic_relax: requests kept 3 cycles away from operations
  int              watch;       // +ic_watch=SET: inspect that set after every fetch (diagnosis)
  int unsigned     dbg_lat_max;
  localparam int unsigned DbgLatMax = 6;
  // burst watch (sequences): cycles with a burst for line fw_line on fill_req_o while fw_on
  bit              fw_on;
  ln_t             fw_line;
  int unsigned     fw_cycles;
  int unsigned     fw_first;

  function new(virtual od_ic_if vif, od_ic_rng rng);
    this.vif   = vif;
    this.rng   = rng;
    this.mem   = new();
    this.model = new();
    this.bus   = new(rng, mem);
    this.sb    = new(model, mem);
    cyc        = 0;
    serial     = 1'b1;
    op_cycle   = 0;
    clear_inputs();
    verbose = $test$plusargs("ic_verbose");
    relax   = $test$plusargs("ic_relax");
    if (!$value$plusargs("ic_watch=%d", watch)) watch = -1;
    last_csr = 0;
    last_inval = 0;
    fw_on = 1'b0;
  endfunction

  function void err(string s);
    errs.push_back($sformatf("cycle %0d: %s", cyc, s));
  endfunction

  function void clear_inputs();
    n_req    = 1'b0;
    n_pair   = 1'b0;
    n_kill   = 1'b0;
    n_fencei = 1'b0;
    n_csr_re = 1'b0;
    n_csr_we = 1'b0;
    n_reg_v  = 1'b0;
    n_reg_we = 1'b0;
    n_dbg    = 1'b0;
    n_dinv   = 1'b0;
  endfunction

  function void drive_idle();
    vif.req_valid  = 1'b0;
    vif.req_addr   = '0;
    vif.req_pair   = 1'b0;
    vif.kill       = 1'b0;
    vif.fill_ready = 1'b0;
    vif.beat_valid = 1'b0;
    vif.beat_data  = '0;
    vif.beat_err   = 1'b0;
    vif.fencei     = 1'b0;
    vif.csr_re     = 1'b0;
    vif.csr_raddr  = '0;
    vif.csr_we     = 1'b0;
    vif.csr_waddr  = '0;
    vif.csr_wdata  = '0;
    vif.reg_valid  = 1'b0;
    vif.reg_we     = 1'b0;
    vif.reg_addr   = '0;
    vif.reg_be     = '0;
    vif.reg_wdata  = '0;
    vif.dbg_valid  = 1'b0;
    vif.dbg_way    = 1'b0;
    vif.dbg_set    = '0;
    vif.dbg_line   = '0;
    vif.dbg_wr     = 1'b0;
    vif.dbg_wr_addr = '0;
  endfunction

  task reset(int unsigned n);
    @(posedge vif.clk_i);
    #1;
    drive_idle();
    vif.rst_ni = 1'b0;
    repeat (n) @(posedge vif.clk_i);
    #1;
    vif.rst_ni = 1'b1;
    model.reset();
    bus.reset();
    sb.q.delete();
    dbgq.delete();
    reg_pending = 1'b0;
    dinv_cmd    = 1'b0;
    clear_inputs();
  endtask

  // One cycle: drive, sample, check
  task tick();
    od_ic_bus::rd_t rd;
    @(posedge vif.clk_i);
    #1;
    cyc++;
    // every committed write of the cache's CSRs, and FENCE.I, refetch the next instruction:
    // fetch's kill in the next cycle (doc/icache.rst, Maintenance operations)
    if (refetch_q) n_kill = 1'b1;
    refetch_q = n_csr_we || n_fencei;
    bus.drive(cyc);
    vif.req_valid  = n_req;
    vif.req_addr   = n_addr;
    vif.req_pair   = n_pair;
    vif.kill       = n_kill;
    vif.fill_ready = bus.ready;
    vif.beat_valid = bus.beat_v;
    vif.beat_data  = bus.beat_v ? bus.beat_data : '0;
    vif.beat_err   = bus.beat_v ? bus.beat_err : 1'b0;
    vif.fencei     = n_fencei;
    vif.csr_re     = n_csr_re;
    vif.csr_raddr  = n_csr_raddr;
    vif.csr_we     = n_csr_we;
    vif.csr_waddr  = n_csr_waddr;
    vif.csr_wdata  = n_csr_wdata;
    vif.reg_valid  = n_reg_v;
    vif.reg_we     = n_reg_we;
    vif.reg_addr   = Cfg.periph_base + n_reg_addr;
    vif.reg_be     = 4'hF;
    vif.reg_wdata  = n_reg_wdata;
    vif.dbg_valid  = n_dbg;
    vif.dbg_way    = n_dbg_way;
    vif.dbg_set    = n_dbg_set;
    vif.dbg_line   = n_dbg_line;
    vif.dbg_wr     = n_dinv;
    vif.dbg_wr_addr = n_dinv_addr;
    #2;
    if (verbose) begin
      $write("%0d: req %0d %h p%0d k%0d | rsp %0d %h e%0d | ", cyc, n_req, {n_addr, 3'b0},
             n_pair, n_kill, vif.rsp_valid, vif.rsp_data, vif.rsp_err);
      $write("fill %0d %h b%0d rdy %0d | ", vif.fill_valid, {vif.fill_addr, 3'b0},
             vif.fill_burst, bus.ready);
      $display("beat %0d %h e%0d | dbg %0d->%0d csr %0d/%0d evt %b perr %0d", bus.beat_v,
               {bus.beat_addr, 3'b0}, bus.beat_err, n_dbg, vif.dbg_rvalid, n_csr_re, n_csr_we,
               vif.evt, vif.perr);
    end
    // fetch side
    if (vif.req_ready !== 1'b1) err("req_ready_o is not 1");
    sb.response(cyc, vif.rsp_valid === 1'b1, vif.rsp_data, vif.rsp_err, vif.rsp_data2,
                vif.rsp_err2);
    if (n_kill) sb.kill(cyc);
    if (n_req) begin
      n_entry.addr = n_addr;
      n_entry.pair = n_pair;
      n_entry.acc  = cyc;
      sb.push(n_entry);
      last_accept = cyc;
    end
    // bus side
    if (fw_on && vif.fill_valid === 1'b1 && vif.fill_burst === 1'b1 &&
        vif.fill_addr[31:5] == fw_line) begin
      if (fw_cycles == 0) fw_first = cyc;
      fw_cycles++;
    end
    // a kill makes the single reads of the requests before it optional (withdrawn or taken)
    if (n_kill) model.kill(n_req ? model.n_pred : 0);
    if (bus.sample(cyc, vif.fill_valid === 1'b1, vif.fill_addr, vif.fill_burst === 1'b1, n_kill,
                   rd)) begin
      takes.push_back(rd);
      // a second burst for a line in flight only after the first buffer got noalloc
      if (rd.burst && model.find_lfb(rd.addr[31:5]) >= 0 && cyc > last_inval + 64)
        err($sformatf("burst for line %h while a buffer that answers it is filling",
                      {rd.addr, 3'b0}));
      if (rd.burst) model.burst_taken(rd.id, rd.addr);
      if (serial) check_fill(rd);
    end
    if (bus.beat_v && bus.beat_rd.burst) begin
      model.burst_beat(bus.beat_rd.id, bus.beat_addr, bus.beat_data, bus.beat_err);
    end
    // CSR bus: read in the cycle, write broadcast (the model takes it now)
    if (n_csr_re) begin
      csr_hit   = vif.csr_hit === 1'b1;
      csr_rdata = vif.csr_rdata;
      if (csr_hit != model.csr_owned(n_csr_raddr)) begin
        err($sformatf("CSR %h: hit %0d, expected %0d", n_csr_raddr, csr_hit,
                      model.csr_owned(n_csr_raddr)));
      end
    end
    if (n_csr_we) begin
      if (n_csr_waddr inside {CSR_ICINVA, CSR_ICINVL}) last_inval = cyc;
      model.csr_write(n_csr_waddr, n_csr_wdata);
      op_cycle = cyc;
    end
    if (n_fencei) begin
      last_csr   = cyc;
      last_inval = cyc;
      model.inval_all();
      op_cycle = cyc;
    end
    // a debug write granted in cycle g invalidates its line from g + 1 (doc/icache.rst, Debug)
    if (dinv_cmd) begin
      last_inval = cyc;
      model.inval_line(dinv_cmd_addr);
      op_cycle = cyc;
    end
    dinv_cmd      = n_dinv;
    dinv_cmd_addr = n_dinv_addr;
    // register port: response to the previous cycle's request
    if (reg_pending) begin
      reg_rdata = vif.reg_rdata;
      reg_err   = vif.reg_err === 1'b1;
      if (vif.reg_rvalid !== 1'b1) err("register response missing");
      else if (reg_err != reg_x_err || (reg_check && reg_rdata != reg_x_data)) begin
        err($sformatf("register response %h err %0d, expected %h err %0d", reg_rdata, reg_err,
                      reg_x_data, reg_x_err));
      end
    end else if (vif.reg_rvalid === 1'b1) begin
      err("register response without a request");
    end
    reg_pending = n_reg_v;
    if (n_reg_v) begin
      bit [31:0] v;
      if (n_reg_we) begin
        reg_x_err  = !model.reg_write(n_reg_addr, n_reg_wdata);
        reg_x_data = '0;
      end else begin
        reg_x_err  = !model.reg_read(n_reg_addr, v);
        reg_x_data = reg_x_err ? '0 : v;
      end
    end
    // debug inspection: answers in order; dbg_strict: two cycles after the read (the page's
    // figure), otherwise within DbgLatMax cycles (the page's "two cycles later" read from the
    // slot the read takes)
    if (vif.dbg_rvalid === 1'b1) begin
      if (dbgq.size() == 0) begin
        err("debug inspection answer without a read");
      end else begin
        dbgx_t x;
        x = dbgq.pop_front();
        n_dbg_rsp++;
        dbg_log.push_back(vif.dbg_tag);
        dbg_lat_max = (cyc - x.due + 2 > dbg_lat_max) ? cyc - x.due + 2 : dbg_lat_max;
        if (dbg_strict && cyc != x.due)
          err($sformatf("debug inspection answered %0d cycles after the read, the page gives 2",
                        cyc - x.due + 2));
        if (serial && ((vif.dbg_tag ^ x.t) & x.tm) != 0)
          err($sformatf("IC_TAG %h, expected %h (mask %h) (way %0d set %0d line %0d)",
                        vif.dbg_tag, x.t, x.tm, x.way, x.set, x.line));
        if (serial && x.dk && ({vif.dbg_dhi, vif.dbg_dlo} != x.d || vif.dbg_dpar != x.dp)) begin
          err($sformatf("IC_DHI/DLO/DPAR %h%h/%h, expected %h/%h", vif.dbg_dhi, vif.dbg_dlo,
                        vif.dbg_dpar, x.d, x.dp));
        end
      end
    end
    if (dbgq.size() != 0 && cyc >= dbgq[0].due - 2 + DbgLatMax) begin
      err($sformatf("debug inspection not answered within %0d cycles", DbgLatMax));
      void'(dbgq.pop_front());
    end
    if (n_dbg) begin
      dbgx_t x;
      model.inspect(int'(n_dbg_way), 32'(n_dbg_set), int'(n_dbg_line), x.t, x.tm, x.d, x.dp, x.dk);
      x.due  = cyc + 2;
      x.way  = int'(n_dbg_way);
      x.set  = 32'(n_dbg_set);
      x.line = int'(n_dbg_line);
      dbgq.push_back(x);
      op_cycle = cyc;
    end
    // events
    for (int i = 0; i < 4; i++) if (vif.evt[i] === 1'b1) evt_cnt[i]++;
    if (vif.perr === 1'b1) perr_cnt++;
    clear_inputs();
  endtask

  local function void check_fill(od_ic_bus::rd_t rd);
    xfill_t x;
    // an optional single read (of a killed request) that is not this one was withdrawn
    while (model.xfill.size() != 0 && model.xfill[0].opt &&
           (model.xfill[0].addr != rd.addr || model.xfill[0].burst != rd.burst))
      void'(model.xfill.pop_front());
    if (model.xfill.size() == 0) begin
      err($sformatf("fill request %h burst %0d that the model does not expect", {rd.addr, 3'b0},
                    rd.burst));
      n_unexp++;
      return;
    end
    x = model.xfill.pop_front();
    if (x.addr != rd.addr || x.burst != rd.burst) begin
      err($sformatf("fill request %h burst %0d, the model expects %h burst %0d (%s)",
                    {rd.addr, 3'b0}, rd.burst, {x.addr, 3'b0}, x.burst, x.kind.name()));
    end
  endfunction

  task idle(int unsigned n);
    repeat (n) tick();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Operations (serial mode: the caller keeps the cache quiet around them where it says so)
  // ---------------------------------------------------------------------------------------------
  // CSR writes (and FENCE.I) are serializing and refetch: two are never closer than CsrGap
  // cycles in the pipeline
  task csr_write(bit [11:0] n, bit [31:0] v);
    while (cyc < last_csr + CsrGap) tick();
    last_csr    = cyc + 1;
    n_csr_we    = 1'b1;
    n_csr_waddr = n;
    n_csr_wdata = v;
    tick();
  endtask

  // the gap before a FENCE.I pulse (set n_fencei after it)
  task csr_gap();
    while (cyc < last_csr + CsrGap) tick();
  endtask

  task csr_read(bit [11:0] n, output bit [31:0] v);
    n_csr_re    = 1'b1;
    n_csr_raddr = n;
    tick();
    v = csr_rdata;
  endtask

  task reg_write(bit [31:0] off, bit [31:0] v);
    n_reg_v     = 1'b1;
    n_reg_we    = 1'b1;
    n_reg_addr  = off;
    n_reg_wdata = v;
    reg_check   = 1'b1;
    tick();
    tick();
  endtask

  // check 0: the data is not compared with the model (err still is)
  task reg_read(bit [31:0] off, output bit [31:0] v, output bit e, input bit check = 1'b1);
    n_reg_v    = 1'b1;
    n_reg_we   = 1'b0;
    n_reg_addr = off;
    reg_check  = check;
    tick();
    tick();
    v = reg_rdata;
    e = reg_err;
  endtask

  task dbg_read(int w, int unsigned s, int j);
    n_dbg      = 1'b1;
    n_dbg_way  = w[0];
    n_dbg_set  = 12'(s);
    n_dbg_line = 2'(j);
    tick();
  endtask

  // every way and fetch line of set s through the inspection port, one read every third cycle
  // (a debugger's reads come through the APB window, several cycles apart); back to back when
  // b2b is set
  task dbg_set(int unsigned s, bit b2b = 1'b0);
    for (int w = 0; w < Ways; w++) for (int j = 0; j < 4; j++) begin
      dbg_read(w, s, j);
      if (!b2b) idle(2);
    end
    idle(3);
  endtask

  // Wait until no fill buffer is busy, no prefetch pending and the bus is idle (odicctl
  // FILLBUSY and PFBUSY polled); every fill request the model expects must have been issued
  task quiesce();
    bit [31:0]   v;
    int unsigned calm;
    int unsigned n;
    calm = 0;
    n    = 0;
    while (calm < 4) begin
      csr_read(CSR_ICCTL, v);
      // idle: no bus activity, no fill buffer or prefetch busy, and every request answered (a
      // single read still waiting for the bus agent's ready is neither on the bus nor busy)
      if (bus.idle() && v[CTL_FILLBUSY] == 1'b0 && v[CTL_PFBUSY] == 1'b0 && sb.q.size() == 0) begin
        calm++;
      end else begin
        calm = 0;
      end
      if (++n > 4000) begin
        err("the cache does not become idle (FILLBUSY/PFBUSY, requests answered) in 4000 cycles");
        break;
      end
    end
    // the optional single reads not taken were withdrawn
    for (int i = model.xfill.size() - 1; i >= 0; i--) if (model.xfill[i].opt) model.xfill.delete(i);
    if (serial && model.xfill.size() != 0) begin
      err($sformatf("%0d fill request(s) the model expects were not issued, first %h (%s)",
                    model.xfill.size(), {model.xfill[0].addr, 3'b0},
                    model.xfill[0].kind.name()));
      model.xfill.delete();
    end
    if (sb.q.size() != 0) begin
      err($sformatf("%0d request(s) without a response at quiesce", sb.q.size()));
      sb.q.delete();
    end
  endtask

  // Serial fetch: the model predicts the lookup; the request is issued, answered and checked
  // (timing: all parts from the arrays with the queue empty: one cycle; a miss: the fill
  // request valid two cycles after the request, the response in the cycle of the beat; a bypass
  // read: its request valid one cycle after, the response in the cycle of its beat). Ends with
  // quiesce() when a fill request was expected. Returns the response latency.
  task fetch(fl_t a, bit pair, output int lat, input bit kill = 1'b0);
    part_t       p[2];
    int unsigned nx0;
    int unsigned nt0;
    int unsigned t;
    bit          allhit;
    bit          stolen;
    if (relax) while (op_cycle + 3 > cyc + 1) tick();
    takes.delete();
    nx0 = model.xfill.size();
    nt0 = 0;
    model.predict(a, pair, p);
    allhit = (p[0].src == SRC_HIT) && (!pair || p[1].src == SRC_HIT);
    stolen = n_csr_we || n_dbg || dinv_cmd || n_fencei || (op_cycle + 1 >= cyc + 1);
    n_entry.part  = p;
    n_entry.timed = allhit && !stolen && sb.q.size() == 0;
    n_entry.lat   = 1;
    n_req  = 1'b1;
    n_addr = a;
    n_pair = pair;
    n_kill = kill;
    tick();
    t = cyc;
    while (sb.n_rsp == 0 || sb.last_rsp_cycle < t || sb.q.size() != 0) begin
      tick();
      if (cyc > t + 3000) begin
        err($sformatf("request %h: no response within 3000 cycles", {a, 3'b0}));
        sb.q.delete();
        break;
      end
    end
    lat = int'(sb.last_rsp_cycle - t);
    if (allhit && stolen && lat > 2)
      err($sformatf("hit %h answered after %0d cycles with one slot taken", {a, 3'b0}, lat));
    // miss and bypass timing (first fill request taken during this fetch)
    if (!allhit && takes.size() > nt0) begin
      od_ic_bus::rd_t r;
      int unsigned    bc;
      r = takes[nt0];
      if (p[0].src == SRC_BYP && r.fv != t + 1) begin
        err($sformatf("bypass %h: fill request valid %0d cycles after the request (page: 1)",
                      {a, 3'b0}, r.fv - t));
      end
      if (p[0].src == SRC_FILL && r.addr == a && r.fv != t + 2 &&
          !(op_cycle + 1 >= t && r.fv == t + 3)) begin
        err($sformatf("miss %h: fill request valid %0d cycles after the request, the page gives 2",
                      {a, 3'b0}, r.fv - t));
      end
      // the response comes in the cycle of the latest beat it needs
      bc = 0;
      for (int k = 0; k < (pair ? 2 : 1); k++) begin
        if (p[k].src != SRC_HIT && bus.beat_cycle.exists(a + fl_t'(k)) &&
            bus.beat_cycle[a + fl_t'(k)] > t && bus.beat_cycle[a + fl_t'(k)] > bc) begin
          bc = bus.beat_cycle[a + fl_t'(k)];
        end
      end
      // a pair with one part from the arrays looks up again after each NEW/LOOK round: the
      // beat's cycle or the next
      if (bc != 0 && sb.last_rsp_cycle != bc &&
          !(pair && (p[0].src == SRC_HIT || p[1].src == SRC_HIT) && sb.last_rsp_cycle == bc + 1))
      begin
        err($sformatf("request %h (pair %0d): answered in cycle %0d, its last beat came in %0d",
                      {a, 3'b0}, pair, sb.last_rsp_cycle, bc));
      end
    end
    if (model.xfill.size() != 0 || takes.size() != nt0 || !bus.idle()) quiesce();
    if (watch >= 0) begin
      $display("%0d: watch after fetch %h pair %0d", cyc, {a, 3'b0}, pair);
      dbg_set(watch);
    end
  endtask

  // Issue one request in the next cycle without waiting (the model predicts it in serial mode
  // unless stress; timed when all parts hit with an empty queue)
  task issue(fl_t a, bit pair, bit kill = 1'b0, bit predict = 1'b1);
    part_t p[2];
    if (predict) begin
      model.predict(a, pair, p);
    end else begin
      p[0] = '{SRC_ANY, -1};
      p[1] = '{SRC_ANY, -1};
    end
    n_entry.part  = p;
    n_entry.timed = 1'b0;
    n_entry.lat   = -1;
    n_req  = 1'b1;
    n_addr = a;
    n_pair = pair;
    n_kill = kill;
    tick();
  endtask

  // Wait until every outstanding request is answered
  task drain();
    int unsigned t;
    t = cyc;
    while (sb.q.size() != 0) begin
      tick();
      if (cyc > t + 4000) begin
        err("outstanding requests not answered within 4000 cycles");
        sb.q.delete();
      end
    end
  endtask
endclass
