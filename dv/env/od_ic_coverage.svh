// od_ic_coverage: functional coverage of the instruction cache (doc/testplan.rst, Instruction
// cache), sampled in every cycle from the cache probes of od_tb_if (dv/tb/od_tb_ic_probe.svh, the
// ports of od_icache and od_icache_port):
//   cg_ic_req    per request: a cached request answered from the arrays (hit), a demand burst
//                (miss), an uncached read of fetch with the cache disabled (bypass_off) or in the
//                non-cacheable window (bypass_nc)
//   cg_ic_pf     a prefetch decided: next-line (PFEN) or the line of an odicpf write
//   cg_ic_err    a parity event of a data word or of a tag; a refill beat with a bus error
//   cg_ic_mask   for every burst the cache's fill port issues: the allocation mask and the lock
//                mask in use (none, way 0, way 1, both)
//   cg_ic_maint  a maintenance operation: odicctl, odicinva, odicinvl, odicpf, odicncb, odicncm
//                write, FENCE.I
//   cg_ic_dbg    a debug inspection read; the invalidation of a debug write
// Covergroups go to the coverage file (--coverage-user); the same bins are counted by name for
// the summary line printed at the end of the test.
class od_ic_coverage;

  virtual od_tb_if vif;
  int              hits[string];

  // The simulator declares the sample arguments at class scope as well, and members of its own per
  // covergroup that the class does not use
  /* verilator lint_off VARHIDDEN */
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_ic_req with function sample(int req_kind);
    cp_kind: coverpoint req_kind {
      bins hit = {0};
      bins miss = {1};
      bins bypass_off = {2};
      bins bypass_nc = {3};
    }
  endgroup

  covergroup cg_ic_pf with function sample(int pf_kind);
    cp_kind: coverpoint pf_kind {
      bins next_line = {0};
      bins odicpf = {1};
    }
  endgroup

  covergroup cg_ic_err with function sample(int err_kind);
    cp_kind: coverpoint err_kind {
      bins parity_data = {0};
      bins parity_tag = {1};
      bins refill_err = {2};
    }
  endgroup

  covergroup cg_ic_mask with function sample(int alloc_mask, int lock_mask);
    cp_alloc: coverpoint alloc_mask {
      bins none = {0};
      bins way0 = {1};
      bins way1 = {2};
      bins both = {3};
    }
    cp_lock: coverpoint lock_mask {
      bins none = {0};
      bins way0 = {1};
      bins way1 = {2};
      bins both = {3};
    }
  endgroup

  covergroup cg_ic_maint with function sample(int op_kind);
    cp_op: coverpoint op_kind {
      bins ctl = {0};
      bins inva = {1};
      bins invl = {2};
      bins pf = {3};
      bins ncb = {4};
      bins ncm = {5};
      bins fencei = {6};
    }
  endgroup

  covergroup cg_ic_dbg with function sample(int dbg_kind);
    cp_kind: coverpoint dbg_kind {
      bins inspect = {0};
      bins inval = {1};
    }
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on VARHIDDEN */

  function new(virtual od_tb_if v);
    vif = v;
    cg_ic_req = new();
    cg_ic_pf = new();
    cg_ic_err = new();
    cg_ic_mask = new();
    cg_ic_maint = new();
    cg_ic_dbg = new();
  endfunction

  local function void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  local function void req(int k);
    string names[4] = '{"hit", "miss", "bypass_off", "bypass_nc"};
    cg_ic_req.sample(k);
    hit({"cg_ic_req.", names[k]});
  endfunction

  // One core cycle of the probes (out of reset)
  function void sample();
    string mnames[4] = '{"none", "way0", "way1", "both"};
    string onames[7] = '{"ctl", "inva", "invl", "pf", "ncb", "ncm", "fencei"};
    int op;
    if (vif.ic_hit) req(0);
    if (vif.ic_miss) req(1);
    // fetch sends an uncached line around the cache when it is disabled or the line is in
    // the window (od_icache route_en_o, route_nc_o)
    if (vif.ic_bypass) req(vif.ic_en ? 3 : 2);
    if (vif.ic_nl_pf) begin
      cg_ic_pf.sample(0);
      hit("cg_ic_pf.next_line");
    end
    if (vif.ic_cmd_pf) begin
      cg_ic_pf.sample(1);
      hit("cg_ic_pf.odicpf");
    end
    if (vif.ic_perr) begin
      cg_ic_err.sample(vif.ic_perr_tag ? 1 : 0);
      hit(vif.ic_perr_tag ? "cg_ic_err.parity_tag" : "cg_ic_err.parity_data");
    end
    if (vif.ic_fill_err) begin
      cg_ic_err.sample(2);
      hit("cg_ic_err.refill_err");
    end
    if (vif.ic_fill_take && vif.ic_fill_burst) begin
      cg_ic_mask.sample(int'(vif.ic_alloc), int'(vif.ic_lock));
      hit({"cg_ic_mask.alloc_", mnames[vif.ic_alloc]});
      hit({"cg_ic_mask.lock_", mnames[vif.ic_lock]});
    end
    if (vif.ic_csr_we && (vif.ic_csr_addr >= 12'h7C8) && (vif.ic_csr_addr <= 12'h7CD)) begin
      op = int'(vif.ic_csr_addr) - 'h7C8;
      cg_ic_maint.sample(op);
      hit({"cg_ic_maint.", onames[op]});
    end
    if (vif.ic_fencei) begin
      cg_ic_maint.sample(6);
      hit("cg_ic_maint.fencei");
    end
    if (vif.ic_dbg_rd) begin
      cg_ic_dbg.sample(0);
      hit("cg_ic_dbg.inspect");
    end
    if (vif.ic_dbg_inval) begin
      cg_ic_dbg.sample(1);
      hit("cg_ic_dbg.inval");
    end
  endfunction

  // Samples at the bus agents' strobe (the cycle's values settled), while the core is out of
  // reset
  task run();
    forever begin
      @(posedge vif.smp);
      if (vif.core_rst_n === 1'b1) sample();
    end
  endtask

  function void report();
    string s;
    s = "";
    foreach (hits[k]) s = {s, $sformatf(" %s=%0d", k, hits[k])};
    $display("COVERAGE icache:%s", (s == "") ? " (no cache event)" : s);
  endfunction

endclass
