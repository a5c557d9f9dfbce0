// od_pmp_test: drives od_pmp through od_pmp_if and checks it against od_pmp_model every cycle.
// Cycle: inputs change after the falling edge (a CSR write of the W stage, a CSR read number,
// the privilege, a fetch line and two data accesses); shortly after, the combinational answers
// are compared with the model in its state before the write; the write then takes effect at
// the rising edge in both. Episodes: reset (in some profiles asserted asynchronously in the
// middle of a cycle while requests and writes keep changing), program a configuration, check.
class od_pmp_test;
  virtual od_pmp_if  vif;
  od_pmp_cfg         prof;
  od_pmp_model       model;
  od_pmp_gen         gen;
  od_pmp_events      ev;
  od_pmp_rng         rng;
  string             cfg_name;
  int unsigned       n_impl;
  int unsigned       cycle;
  int unsigned       errors;
  int unsigned       checks;
  local bit          in_reset;
  local int unsigned reset_left;  // cycles until release of a reset under traffic

  function new(virtual od_pmp_if v, od_pmp_cfg p, string cname, int unsigned n, string seed);
    vif      = v;
    prof     = p;
    cfg_name = cname;
    n_impl   = n;
    rng      = new({seed, "/", cname});
    model    = new(n);
    gen      = new(rng, p, n);
    ev       = new();
    cycle    = 0;
    errors   = 0;
    checks   = 0;
    in_reset = 1'b0;
  endfunction

  local function void fail(string what);
    errors++;
    if (errors <= 10) $display("MISMATCH cfg %s cycle %0d: %s", cfg_name, cycle, what);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Checks of one cycle
  // ---------------------------------------------------------------------------------------------
  local function void check_csr_read();
    logic [11:0] a;
    a = vif.csr_rd_req.addr;
    checks++;
    if (vif.csr_rd_rsp.hit !== model.csr_hit(a)) begin
      fail($sformatf("CSR %h hit %b, expected %b", a, vif.csr_rd_rsp.hit, model.csr_hit(a)));
    end else if (model.csr_hit(a) && vif.csr_rd_rsp.rdata !== model.csr_read(a)) begin
      fail($sformatf("CSR %h read %h, expected %h", a, vif.csr_rd_rsp.rdata, model.csr_read(a)));
    end
    if (!model.csr_hit(a)) begin
      ev.hit(od_pmp_events::EV_RD_OTHER);
    end else if ((a >= 12'h3B0 && int'(a - 12'h3B0) >= n_impl) ||
                 (a >= 12'h3A0 && a <= 12'h3AF && 4 * int'(a - 12'h3A0) >= n_impl)) begin
      ev.hit(od_pmp_events::EV_RD_UNIMPL);
    end
  endfunction

  // Event counts for one decided access
  local function void note_access(bit priv_m, longint unsigned a, int unsigned nbytes,
                                  od_pmp_model::acc_e kind, bit allow, int entry);
    int m;
    if (entry < 0) begin
      if (priv_m) ev.hit(od_pmp_events::EV_M_NOMATCH_ALLOW);
      else ev.hit(od_pmp_events::EV_U_NOMATCH_DENY);
      return;
    end
    m = model.mode(entry);
    case (m)
      1: begin
        longint unsigned lo;
        longint unsigned hi;
        ev.hit(od_pmp_events::EV_TOR_DECIDES);
        if (entry == 0) ev.hit(od_pmp_events::EV_TOR0_DECIDES);
        model.entry_range(entry, lo, hi);
        if (hi > 64'h1_0000_0000) ev.hit(od_pmp_events::EV_TOR_ABOVE_4G);
      end
      2:       ev.hit(od_pmp_events::EV_NA4_DECIDES);
      3: begin
        int unsigned t;
        t = model.napot_ones(entry);
        ev.napot_size[t]++;
      end
      default: ;
    endcase
    if (priv_m && model.locked(entry)) begin
      ev.hit(allow ? od_pmp_events::EV_M_LOCK_ALLOW : od_pmp_events::EV_M_LOCK_DENY);
    end
    if (priv_m && !model.locked(entry) && !model.cfg[entry][int'(kind)]) begin
      ev.hit(od_pmp_events::EV_M_UNLOCKED_ALLOW);
    end
    if (!priv_m) ev.hit(allow ? od_pmp_events::EV_U_ALLOW : od_pmp_events::EV_U_DENY);
    // a higher-numbered entry also holds the access and would decide otherwise
    for (int j = entry + 1; j < n_impl; j++) begin
      longint unsigned lo;
      longint unsigned hi;
      model.entry_range(j, lo, hi);
      if (a >= lo && a + nbytes <= hi && model.entry_decides(j, priv_m, kind) != allow) begin
        ev.hit(od_pmp_events::EV_PRIORITY);
        break;
      end
    end
  endfunction

  // Inverted TOR entries with the access between their bounds
  local function void note_tor_empty(longint unsigned a);
    for (int i = 1; i < n_impl; i++) begin
      if (model.mode(
              i
          ) == 1 && model.addr[i-1] > model.addr[i] && a >= (longint'(model.addr[i]) << 2) &&
              a < (longint'(model.addr[i-1]) << 2)) begin
        ev.hit(od_pmp_events::EV_TOR_EMPTY);
      end
    end
  endfunction

  local function void check_fetch();
    bit priv_m;
    bit exp    [2];
    int entry;
    bit parcel;
    priv_m = (vif.priv == 2'b11);
    if (!vif.fetch_req.valid) begin
      checks++;
      if (vif.fetch_allow !== 2'b11)
        fail($sformatf("fetch allow %b without valid", vif.fetch_allow));
      return;
    end
    for (int k = 0; k < 2; k++) begin
      longint unsigned a;
      a      = (longint'(vif.fetch_req.addr) << 3) + 4 * k;
      // instruction fetch is checked per 2-byte parcel; both parcels of a word must agree
      exp[k] = model.check(priv_m, a, 2, od_pmp_model::ACC_X, entry);
      note_access(priv_m, a, 2, od_pmp_model::ACC_X, exp[k], entry);
      note_tor_empty(a);
      parcel = model.check(priv_m, a + 2, 2, od_pmp_model::ACC_X, entry);
      if (parcel != exp[k]) fail($sformatf("model: parcels of word %h differ", a));
      exp[k] = exp[k] & parcel;
      checks++;
      if (vif.fetch_allow[k] !== exp[k]) begin
        fail($sformatf(
             "fetch line %h word %0d priv %b: allow %b, expected %b",
             {
               vif.fetch_req.addr, 3'b000
             },
             k,
             vif.priv,
             vif.fetch_allow[k],
             exp[k]
             ));
      end
      if (!exp[k]) ev.hit(od_pmp_events::EV_FETCH_DENY);
    end
    if (exp[0] != exp[1]) ev.hit(od_pmp_events::EV_FETCH_SPLIT);
  endfunction

  local function void check_data(int k);
    bit                 priv_m;
    bit                 exp;
    int                 entry;
    int unsigned        nbytes;
    od_pmp_model::acc_e kind;
    longint unsigned    a;
    priv_m = (vif.priv == 2'b11);
    checks++;
    if (!vif.data_req[k].valid) begin
      if (vif.data_allow[k] !== 1'b1)
        fail($sformatf("data %0d allow %b without valid", k, vif.data_allow[k]));
      return;
    end
    nbytes = 1 << vif.data_req[k].size;
    kind   = vif.data_req[k].store ? od_pmp_model::ACC_W : od_pmp_model::ACC_R;
    a      = longint'(vif.data_req[k].addr);
    exp    = model.check(priv_m, a, nbytes, kind, entry);
    note_access(priv_m, a, nbytes, kind, exp, entry);
    note_tor_empty(a);
    if (vif.data_req[k].store && !exp && model.check(
            priv_m, a, nbytes, od_pmp_model::ACC_R, entry
        )) begin
      ev.hit(od_pmp_events::EV_STORE_DENY_READ_OK);
    end
    if (vif.data_allow[k] !== exp) begin
      fail($sformatf(
           "data %0d %s %h size %0d priv %b: allow %b, expected %b",
           k,
           vif.data_req[k].store ? "store" : "load",
           vif.data_req[k].addr,
           nbytes,
           vif.priv,
           vif.data_allow[k],
           exp
           ));
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stimulus of one cycle
  // ---------------------------------------------------------------------------------------------
  local function void drive(bit wr, od_pmp_gen::wr_t w);
    logic [31:0] a;
    vif.csr_wr.we       = wr;
    vif.csr_wr.addr     = wr ? w.a : 12'(rng.below(4096));
    vif.csr_wr.wdata    = wr ? w.d : rng.word();
    vif.csr_rd_req.re   = rng.chance(80);
    vif.csr_rd_req.addr = gen.read_addr();
    vif.priv            = rng.chance(50) ? 2'b11 : 2'b00;
    a                   = gen.pick_addr(model);
    vif.fetch_req.valid = rng.chance(90);
    vif.fetch_req.addr  = a[31:3];
    for (int k = 0; k < 2; k++) begin
      logic [1:0] size;
      size = 2'(rng.below(3));
      a    = (k == 0 || rng.chance(30)) ? gen.pick_addr(model) : a;
      if (size == 2'd0) a[1:0] = 2'(rng.below(4));
      if (size == 2'd1) a[1:0] = {1'(rng.below(2)), 1'b0};
      if (size == 2'd2) a[1:0] = 2'b00;
      vif.data_req[k].valid = rng.chance(85);
      vif.data_req[k].addr  = a;
      vif.data_req[k].size  = size;
      vif.data_req[k].store = rng.chance(50);
    end
  endfunction

  local task one_cycle(bit wr, od_pmp_gen::wr_t w);
    @(negedge vif.clk);
    cycle++;
    if (in_reset && reset_left == 0) begin
      vif.rst_n = 1'b1;
      in_reset  = 1'b0;
    end
    drive(wr, w);
    #1;
    check_csr_read();
    check_fetch();
    check_data(0);
    check_data(1);
    if (wr && !in_reset) begin
      model.csr_write(w.a, w.d);
      if (model.last_ignored_lock != 0 && w.a >= 12'h3B0) begin
        ev.hit(od_pmp_events::EV_WR_ADDR_LOCKED);
      end
      if (model.last_ignored_lock != 0 && w.a < 12'h3B0) begin
        ev.hit(od_pmp_events::EV_WR_CFG_LOCKED);
      end
      if (model.last_ignored_tor != 0) ev.hit(od_pmp_events::EV_WR_ADDR_TOR_LOCKED);
      if (model.last_rw01 != 0) ev.hit(od_pmp_events::EV_WR_RW01);
      if (model.last_unimpl != 0) ev.hit(od_pmp_events::EV_WR_UNIMPL);
    end
    if (in_reset) reset_left--;
  endtask

  // Asynchronous reset in the middle of the cycle; released at a falling edge 1 to 3 cycles later
  local task reset_under_traffic();
    od_pmp_gen::wr_t w;
    #2;
    vif.rst_n = 1'b0;
    model.reset();
    in_reset   = 1'b1;
    reset_left = 1 + rng.below(3);
    ev.hit(od_pmp_events::EV_RESET_TRAFFIC);
    while (in_reset) begin
      w = gen.random_write(model);
      one_cycle(1'b1, w);
    end
  endtask

  // Reset for one cycle with no CSR write pending
  local task plain_reset();
    @(negedge vif.clk);
    vif.rst_n     = 1'b0;
    vif.csr_wr.we = 1'b0;
    model.reset();
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
  endtask

  task run();
    od_pmp_gen::wr_t q    [$];
    od_pmp_gen::wr_t w;
    od_pmp_gen::wr_t none;
    string           miss;
    none      = '{a: 12'h000, d: 32'h0};
    vif.rst_n = 1'b0;
    drive(1'b0, none);
    repeat (3) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    for (int unsigned e = 0; e < prof.episodes && errors == 0; e++) begin
      if (e != 0) begin
        if (rng.chance(prof.p_reset_traffic)) reset_under_traffic();
        else plain_reset();
      end
      gen.config_writes(q);
      while (q.size() != 0) begin
        if (rng.chance(75)) begin
          w = q.pop_front();
          one_cycle(1'b1, w);
        end else begin
          one_cycle(1'b0, none);
        end
      end
      for (int unsigned c = 0; c < prof.check_cycles && errors == 0; c++) begin
        if (rng.chance(prof.p_wr_check)) one_cycle(1'b1, gen.random_write(model));
        else one_cycle(1'b0, none);
      end
    end
    miss = ev.missing(prof.p_reset_traffic != 0, prof.need_all_napot);
    $display("cfg %s test %s: %0d cycles, %0d checks, %0d mismatches", cfg_name, prof.name, cycle,
             checks, errors);
    $display("events %s", ev.summary());
    if (errors == 0 && miss == "") begin
      $display("PASS cfg %s test %s", cfg_name, prof.name);
    end else begin
      if (miss != "") $display("MISSING events:%s", miss);
      $display("FAIL cfg %s test %s", cfg_name, prof.name);
    end
  endtask
endclass
