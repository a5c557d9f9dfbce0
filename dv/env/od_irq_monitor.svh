// od_irq_monitor: measures every interrupt entry and return of the design in cycles, by the end
// points of doc/trap.rst (Entry and return latency, cycle by cycle), through the probes of
// od_tb_irq_probe.svh, and checks them against the specification's bounds.
// * Entry: from cycle 0, the first cycle in which the synchronized request of the entered source
//   reaches the controller (its input s(t): the synchronizer output, the bus-error status, mtip
//   or msip) while the source can be taken (the model's winner over all sources, its effective
//   priority above odlevel and odthresh, its class enabled in mie, mstatus.MIE set; a request
//   that arrives masked counts from the cycle it becomes takeable), to the first cycle in which
//   the handler's first instruction is valid in D (od_align bundle_o, either slot, PC equal to
//   the record marked intr_before). The take is the cycle of irq_kill_o; a later vector redirect
//   without a take is a late arrival into an entry, and a kill while a tail chain is provisional
//   (from its MRET's W cycle until fetch reads the chained vector word) a late arrival into the
//   chain: the MRET's record (tail_chain) carries the source finally chained, and its entry is
//   measured to the chained handler's first instruction in D. Every entry must take
//   at most 12 cycles: late arrivals, overflow-trap entries and entries whose cycle 0 falls
//   while another interrupt sequence is in progress (another entry, a return, a tail chain, the
//   first cycles of a handler: architecture, decisions of the second design review) included;
//   the last are counted and marked "began during another sequence". A tail chain into a source
//   that was already takeable before the chaining MRET left W is also an entry of that source:
//   from its cycle 0 to the chained handler's first instruction in D, at most 12 cycles.
//   A source that stays takeable for more than 12 cycles without a take, a late arrival or a
//   chain to it fails (it cannot be entered within the bound), and so does a take that is never
//   followed by its handler's first instruction (unless an exception or a later redirect
//   cancelled it).
// * Return: from the cycle in which the MRET leaves D (the last cycle its PC is valid in D before
//   it leaves W) to the first cycle in which the instruction at the record's next_pc is valid in
//   D. Interrupt returns (complete_o in the cycle after W) and tail chains (record tail_chain)
//   must take at most 8 cycles; exception returns are measured and printed. An interrupt return
//   whose target lies in the region of +irq_ret_unbounded (od_test_irq: code fetched uncached
//   from AXI space, for which no page gives a return bound) is measured, counted and printed with
//   its worst case, and not held to the bound. A return cut by a
//   take or an exception before its target reached D, or by a kill between the MRET's issue and
//   its record (a late arrival into a chain, a take before the chained handler's first
//   instruction), is printed and not bounded.
// Each measurement is printed as an IRQ line; the worst cases per test are printed at the end.
class od_irq_monitor;

  localparam int unsigned EntryBound = 12;  // doc/trap.rst, Entry and return latency
  localparam int unsigned ReturnBound = 8;
  localparam int unsigned Hist = 512;       // cycles of D-stage history
  localparam int unsigned Timeout = 400;    // cycles for a return target to reach D
  localparam int unsigned MaxSrc = 128;
  // cycles from an instruction's W cycle to the cycle its retire record is sampled here: the
  // core's retire register (the FPU's FW cycle) and the registered retire_o of od_dsp_top
  localparam longint RetireLag = 2;
  localparam bit [31:0] MretRaw = 32'h3020_0073;
  localparam int KindPop = 0;
  localparam int KindChain = 1;
  localparam int KindExc = 2;

  typedef struct {
    int unsigned id;
    int unsigned prio;
    int unsigned level;       // odlevel at the take (the interrupted level)
    bit [1:0]    priv;        // privilege at the take
    longint      take;
    longint      start;
    longint      rise;
    bit          late;
    bit          busy;
    bit          cancel;      // an exception or a later vector redirect came after the take
    bit          chain_late;  // a late arrival into a tail chain (a kill while it is provisional)
  } take_t;

  typedef struct {
    bit [31:0]   target;
    bit [31:0]   pc;
    longint      issue;
    longint      w;
    int          kind;
    int unsigned id;
    bit          cut;         // a take or an exception came before the target reached D
    longint      req_start;   // chain: cycle 0 of the chained source when it was takeable
    bit          late_entry;  // chain: a late arrival into it, measured as its entry
  } ret_t;

  virtual od_tb_if     vif;
  od_tb_cfg            cfg;
  od_test_status       st;
  od_irq_ctrl_checker  chk;
  od_irq_coverage      cov;
  od_irq_sweep         sweep;
  int unsigned         n_ext;
  int unsigned         nsrc;
  longint              cycle;
  // D-stage and store-drain history
  bit                  hv[Hist][2];
  bit [31:0]           hpc[Hist][2];
  bit                  hdrain[Hist];
  // per source: input, last rise, start of the takeable run (-1: none), last four cycles
  bit                  s_q[MaxSrc];
  longint              last_rise[MaxSrc];
  longint              run_start[MaxSrc];
  longint              run_hist[4][MaxSrc];
  longint              last_take[MaxSrc]; // last take, late arrival or chain of the source
  longint              wd_run[MaxSrc];    // run start already reported as not taken
  longint              chain_start[MaxSrc]; // takeable run of a chained source at the chain's W
  longint              last_busy;
  bit                  prev_kill;
  longint              last_kill;     // last cycle with a take or a late arrival in FIRST
  bit                  prev_cut;      // a take or an exception in the previous cycle
  bit                  prev_complete; // complete_o in the previous cycle
  bit                  prev_chain;
  int unsigned         prev_cand_id;
  take_t               takes[$];
  ret_t                rets[$];
  // context of the entry in progress: what the old instructions did
  bit                  ctx_mac;
  bit                  ctx_loop;
  bit                  after_pop;    // the next record is the first after an interrupt return
  int unsigned         last_chain_id;
  longint              last_chain_w;
  bit                  chain_first;  // a chain's handler has not retired its first instruction
  // a tail chain is provisional (doc/trap.rst, Late arrival): from the chaining MRET's W cycle to
  // the cycle in which fetch reads the chained vector word without a late arrival; a kill in
  // that time is a late arrival into the chain, reported on the MRET's record, not a take
  bit                  chain_prov;
  int unsigned         chain_w_id;    // the candidate a chaining MRET chained to in its W cycle
  // results
  int unsigned         n_entry;
  int unsigned         n_checked;
  int unsigned         n_deferred;
  int unsigned         n_chain_entry;
  int unsigned         n_starved;
  bit                  keep_going;    // +irq_keep_going: bound violations fail at the end
  // +irq_ret_unbounded=BASE:SIZE (set by od_test_irq): interrupt returns into [BASE, BASE + SIZE)
  bit                  ret_free_on;
  bit [31:0]           ret_free_base;
  bit [31:0]           ret_free_size;
  int unsigned         n_pop_free;
  int unsigned         worst_pop_free;
  int unsigned         n_viol;
  string               first_viol;
  int unsigned         n_late;
  int unsigned         n_ovf;
  int unsigned         n_unf;
  int unsigned         n_pop;
  int unsigned         n_chain;
  int unsigned         n_exc_ret;
  int unsigned         n_chain_marks;
  int unsigned         worst_entry;
  longint              worst_entry_at;
  int unsigned         worst_deferred;
  int unsigned         worst_pop;
  int unsigned         worst_chain;
  int unsigned         worst_exc_ret;
  int unsigned         n_div_replay;
  int unsigned         n_cut;

  function new(virtual od_tb_if v, od_tb_cfg c, od_test_status s, od_irq_ctrl_checker k,
               od_irq_coverage cv);
    vif = v;
    cfg = c;
    st = s;
    chk = k;
    cov = cv;
    n_ext = c.dut_cfg.irq_sources;
    nsrc = n_ext + 5;
    n_entry = 0;
    n_checked = 0;
    n_deferred = 0;
    n_chain_entry = 0;
    n_starved = 0;
    n_late = 0;
    n_ovf = 0;
    n_unf = 0;
    n_pop = 0;
    n_chain = 0;
    n_exc_ret = 0;
    n_chain_marks = 0;
    worst_entry = 0;
    worst_entry_at = 0;
    worst_deferred = 0;
    worst_pop = 0;
    worst_chain = 0;
    worst_exc_ret = 0;
    n_div_replay = 0;
    n_cut = 0;
    sweep = new();
    keep_going = $test$plusargs("irq_keep_going");
    ret_free_on = 1'b0;
    ret_free_base = '0;
    ret_free_size = '0;
    n_pop_free = 0;
    worst_pop_free = 0;
    n_viol = 0;
    first_viol = "";
    clear();
  endfunction

  function void clear();
    cycle = 0;
    last_busy = -1;
    prev_kill = 1'b0;
    last_kill = -1;
    prev_cut = 1'b0;
    prev_complete = 1'b0;
    prev_chain = 1'b0;
    prev_cand_id = 0;
    takes.delete();
    rets.delete();
    ctx_mac = 1'b0;
    ctx_loop = 1'b0;
    after_pop = 1'b0;
    last_chain_id = '1;
    last_chain_w = -1;
    chain_first = 1'b0;
    chain_prov = 1'b0;
    chain_w_id = '1;
    for (int unsigned k = 0; k < MaxSrc; k++) begin
      s_q[k] = 1'b0;
      last_rise[k] = -1;
      run_start[k] = -1;
      last_take[k] = -1;
      wd_run[k] = -1;
      chain_start[k] = -1;
      for (int h = 0; h < 4; h++) run_hist[h][k] = -1;
    end
    for (int unsigned i = 0; i < Hist; i++) begin
      hv[i][0] = 1'b0;
      hv[i][1] = 1'b0;
      hdrain[i] = 1'b0;
    end
    if (sweep != null) sweep.clear();
  endfunction

  // an interrupt return into the region of +irq_ret_unbounded
  local function bit ret_free(bit [31:0] target);
    return ret_free_on && target >= ret_free_base && target - ret_free_base < ret_free_size;
  endfunction

  local function bit in_d(longint c, bit [31:0] pc);
    int unsigned i;
    i = int'(c % longint'(Hist));
    return (hv[i][0] && hpc[i][0] == pc) || (hv[i][1] && hpc[i][1] == pc);
  endfunction

  local function bit src_input(int unsigned k);
    if (k < n_ext) return vif.irq_sync[k];
    if (k == n_ext) return vif.irq_berr_out;
    if (k == n_ext + 1) return vif.irq_mtip;
    return vif.irq_msip;
  endfunction

  // 0 external level, 1 external edge, 2 bus error, 3 timer, 4 software
  function int src_class(int unsigned id);
    if (id == n_ext) return 2;
    if (id == n_ext + 1) return 3;
    if (id == n_ext + 2) return 4;
    return (id < nsrc && chk.model.edge_trig[id]) ? 1 : 0;
  endfunction

  local function bit is_mac(bit [31:0] raw);
    return raw[6:0] == 7'h7b && raw[14:12] == 3'd6;
  endfunction

  local function bit is_div(bit [31:0] raw);
    return raw[6:0] == 7'h33 && raw[31:25] == 7'h01 && raw[14];
  endfunction

  local function bit is_ctl(bit [31:0] raw, bit rvc);
    if (rvc) return raw[1:0] == 2'b01 && raw[15:13] inside {3'b001, 3'b101, 3'b110, 3'b111} ||
                    raw[1:0] == 2'b10 && raw[15:13] == 3'b100 && raw[6:2] == 5'd0;
    // branches, jumps, SYSTEM, and the custom-3 BRF and loop setups (not MAC, ACC, AR control)
    return raw[6:0] inside {7'h63, 7'h6f, 7'h67, 7'h73} ||
           (raw[6:0] == 7'h7b && !(raw[14:12] inside {3'd5, 3'd6, 3'd7}));
  endfunction

  // a latency above its bound: the test fails at once, or with +irq_keep_going at its end (every
  // violation is printed as an IRQ VIOLATION line, so a sweep reports all of them)
  local function void bound_fail(string msg);
    if (!keep_going) begin
      st.fail("irq monitor", msg);
      return;
    end
    n_viol++;
    if (n_viol == 1) first_viol = msg;
    $display("IRQ VIOLATION %s %s: %s", cfg.test_name, cfg.cfg_name, msg);
  endfunction

  // End of an interrupt test: the violations kept with +irq_keep_going
  function void final_check();
    if (n_viol == 0) return;
    st.fail("irq monitor", $sformatf({"%0d latencies above their bounds (worst entry %0d, ",
                                      "interrupt return %0d, tail chain %0d cycles); the ",
                                      "first: %s"}, n_viol, worst_entry, worst_pop, worst_chain,
                                     first_viol));
  endfunction

  // cycle 0 of a take in cycle `take` of source `id`: the start of the source's takeable run as
  // seen two cycles before the take (the controller's stages), else one cycle before, else in
  // the take cycle itself (a source that became takeable then, such as after a return lowered
  // odlevel); without any, two cycles before the take
  local function longint take_start(int unsigned id, longint take);
    for (longint h = 2; h >= 0; h--) begin
      longint v;
      if (take - h < 1 || take - h < cycle - 3) continue;
      v = run_hist[int'((take - h) % 4)][id];
      if (v >= 0) return v;
    end
    return take - 2;
  endfunction

  local function void entry_seen(od_pkg::od_retire_t r, longint t);
    int   ti;
    take_t tk;
    longint d;
    int unsigned lat;
    bit found;
    string ovf_s;
    string late_s;
    string busy_s;
    ti = -1;
    for (int i = takes.size() - 1; i >= 0; i--) begin
      if (takes[i].id == 32'(r.intr_id)) begin
        ti = i;
        break;
      end
    end
    if (ti < 0) begin
      if (last_chain_w >= 0 && 32'(r.intr_id) == last_chain_id) begin
        // the first instruction of a chained handler (the chain itself is on the MRET)
        n_chain_marks++;
        return;
      end
      st.fail("irq monitor", $sformatf({"cycle %0d: entry of source %0d reported at pc %08h ",
                                        "without a take of that source"}, t, r.intr_id, r.pc));
      return;
    end
    tk = takes[ti];
    for (int i = 0; i <= ti; i++) void'(takes.pop_front());
    found = 1'b0;
    d = 0;
    for (longint c = tk.take + 1; c < t && c > t - longint'(Hist); c++) begin
      if (in_d(c, r.pc)) begin
        d = c;
        found = 1'b1;
        break;
      end
    end
    if (!found) begin
      st.fail("irq monitor", $sformatf({"cycle %0d: the first handler instruction (pc %08h, ",
                                        "source %0d) was never valid in D after the take in ",
                                        "cycle %0d"}, t, r.pc, r.intr_id, tk.take));
      return;
    end
    lat = int'(d - tk.start);
    n_entry++;
    if (r.intr_ovf) n_ovf++;
    if (tk.late) n_late++;
    ovf_s = r.intr_ovf ? ", overflow trap" : "";
    late_s = tk.late ? ", late arrival" : "";
    busy_s = tk.busy ? " (began during another sequence)" : "";
    $display("%s", $sformatf({"IRQ ENTRY %s %s #%0d: source %0d prio %0d from level %0d%s%s, ",
              "request cycle %0d ",
              "(input rose %0d), take %0d, handler %08h in D %0d: %0d cycles%s"},
             cfg.test_name, cfg.cfg_name, n_entry, tk.id, tk.prio, tk.level,
             ovf_s, late_s, tk.start, tk.rise, tk.take, r.pc, d, lat, busy_s));
    if (tk.busy) begin
      n_deferred++;
      if (lat > worst_deferred) worst_deferred = lat;
    end
    n_checked++;
    if (lat > worst_entry) begin
      worst_entry = lat;
      worst_entry_at = tk.take;
    end
    if (lat > EntryBound) begin
      bound_fail($sformatf({"entry of source %0d took %0d cycles (request cycle ",
                            "%0d, D cycle %0d%s%s), above the bound of %0d"}, tk.id,
                           lat, tk.start, d, late_s, busy_s, EntryBound));
    end
    if (cov != null) begin
      bit drain;
      drain = 1'b0;
      for (longint c = tk.take - 1; c <= d; c++) begin
        if (c > 0 && hdrain[int'(c % longint'(Hist))]) drain = 1'b1;
      end
      cov.sample_entry(src_class(tk.id), tk.prio, tk.level, tk.late, r.intr_ovf, tk.priv == 2'b00,
                       ctx_mac, ctx_loop, drain);
    end
    ctx_mac = 1'b0;
    ctx_loop = 1'b0;
  endfunction

  local function void mret_seen(od_pkg::od_retire_t r, longint t);
    ret_t rt;
    bit found;
    if (r.trap) begin
      if (r.trap_cause == 6'd25) begin
        n_unf++;
        if (cov != null) cov.sample_event("underflow");
      end
      return;
    end
    rt.w = t - RetireLag;
    rt.target = r.next_pc;
    rt.pc = r.pc;
    rt.id = 32'(r.intr_id);
    // a take or an exception after the MRET's W cycle and before its record was seen
    rt.cut = prev_cut;
    found = 1'b0;
    rt.issue = 0;
    for (longint c = rt.w - 1; c > 0 && c > rt.w - longint'(Hist); c--) begin
      if (in_d(c, r.pc)) begin
        rt.issue = c;
        found = 1'b1;
        break;
      end
    end
    if (!found) begin
      st.fail("irq monitor", $sformatf("cycle %0d: the MRET at %08h was never seen in D", t, r.pc));
      return;
    end
    // a kill after the MRET issued and before its record: a late arrival into a chain or a take
    // in the chained handler's first cycles (doc/trap.rst: a cut return, not bounded)
    if (last_kill > rt.issue) rt.cut = 1'b1;
    // the MRET's W cycle is a W event for every take whose request came before it (known from
    // the record, RetireLag cycles after W)
    if (rt.w > last_busy) last_busy = rt.w;
    foreach (takes[i]) if (takes[i].start <= rt.w) takes[i].busy = 1'b1;
    rt.req_start = -1;
    rt.late_entry = 1'b0;
    if (r.tail_chain) begin
      rt.kind = KindChain;
      if (32'(r.intr_id) < MaxSrc) begin
        // the chained source's takeable run in the chaining MRET's W cycle (probed then: the
        // record comes some cycles later)
        rt.req_start = chain_start[32'(r.intr_id)];
        chain_start[32'(r.intr_id)] = -1;
        // late arrivals into this chain (doc/trap.rst): the chaining MRET's record carries the
        // source finally chained and its handler's first instruction no entry mark, so that
        // late arrival is measured as the chain's entry, from the start of the late source's
        // takeable run; the sources it replaced are not reported (they stay pending)
        begin
          take_t keep_t[$];
          longint late_start;
          late_start = -1;
          foreach (takes[i]) begin
            if (takes[i].chain_late ||
                (takes[i].late && !takes[i].cancel && takes[i].id == 32'(r.intr_id))) begin
              if (!takes[i].cancel && takes[i].id == 32'(r.intr_id)) begin
                if (late_start < 0 || takes[i].start < late_start) late_start = takes[i].start;
                rt.late_entry = 1'b1;
              end
            end else begin
              keep_t.push_back(takes[i]);
            end
          end
          takes = keep_t;
          if (rt.late_entry) begin
            // the chained source of the W cycle was replaced: its takeable run is not this one
            n_late++;
            rt.req_start = late_start;
            if (chain_w_id < MaxSrc) chain_start[chain_w_id] = -1;
          end
        end
      end
      last_chain_id = 32'(r.intr_id);
      last_chain_w = rt.w;
      chain_first = 1'b1;
      // the record leaves once the final vector word is known: the chain is no longer provisional
      chain_prov = 1'b0;
    end else if (prev_complete) begin
      // complete_o is in the cycle after W, RetireLag - 1 cycles before the record
      rt.kind = KindPop;
    end else begin
      rt.kind = KindExc;
    end
    rets.push_back(rt);
  endfunction

  // a tail chain into a source that was takeable before the chaining MRET left W: its entry,
  // from cycle 0 to the chained handler's first instruction in D (cycle t)
  local function void chain_entry(ret_t rt, longint t);
    int unsigned lat;
    lat = int'(t - rt.req_start);
    n_checked++;
    n_chain_entry++;
    n_deferred++;
    if (lat > worst_deferred) worst_deferred = lat;
    if (lat > worst_entry) begin
      worst_entry = lat;
      worst_entry_at = rt.w;
    end
    $display("%s", $sformatf({"IRQ ENTRY %s %s chain #%0d: source %0d by a tail chain (MRET W ",
              "%0d), request cycle %0d, handler %08h in D %0d: %0d cycles (began during another ",
              "sequence)"}, cfg.test_name, cfg.cfg_name, n_chain_entry, rt.id, rt.w, rt.req_start,
             rt.target, t, lat));
    if (lat > EntryBound) begin
      bound_fail($sformatf({"entry of source %0d by a tail chain took %0d cycles ",
                            "(request cycle %0d, D cycle %0d), above the bound of ",
                            "%0d"}, rt.id, lat, rt.req_start, t, EntryBound));
    end
  endfunction

  local function void resolve_returns(longint t);
    ret_t keep[$];
    foreach (rets[i]) begin
      ret_t rt;
      int unsigned lat;
      string kind;
      string note;
      rt = rets[i];
      if (t > rt.w && in_d(t, rt.target)) begin
        lat = int'(t - rt.issue);
        kind = (rt.kind == KindPop) ? "interrupt return" :
               (rt.kind == KindChain) ? "tail chain" : "exception return";
        note = rt.cut ? " (a new entry came first, not bounded)" :
               (rt.kind == KindPop && ret_free(rt.target)) ?
               " (into the +irq_ret_unbounded region: measured, not bounded)" : "";
        $display("IRQ RETURN %s %s: %s %08h to %08h, issue %0d, W %0d, in D %0d: %0d cycles%s",
                 cfg.test_name, cfg.cfg_name, kind, rt.pc, rt.target, rt.issue, rt.w, t, lat,
                 note);
        if (rt.cut) begin
          n_cut++;
          // the return is cut by the late arrival into the chain; that entry is bounded
          if (rt.late_entry && rt.req_start >= 0) chain_entry(rt, t);
        end else case (rt.kind)
          KindPop: begin
            n_pop++;
            if (ret_free(rt.target)) begin
              n_pop_free++;
              if (lat > worst_pop_free) worst_pop_free = lat;
            end else if (lat > worst_pop) begin
              worst_pop = lat;
            end
            after_pop = 1'b1;
          end
          KindChain: begin
            n_chain++;
            if (lat > worst_chain) worst_chain = lat;
            if (cov != null) cov.sample_event("tail_chain");
            if (rt.req_start >= 0) chain_entry(rt, t);
          end
          default: begin
            n_exc_ret++;
            if (lat > worst_exc_ret) worst_exc_ret = lat;
          end
        endcase
        if (!rt.cut && rt.kind != KindExc && lat > ReturnBound &&
            !(rt.kind == KindPop && ret_free(rt.target))) begin
          bound_fail($sformatf({"%s to %08h took %0d cycles (MRET issue %0d), above ",
                                "the bound of %0d"}, kind, rt.target, lat, rt.issue,
                               ReturnBound));
        end
      end else if (t - rt.w > longint'(Timeout)) begin
        // a return cut by a new entry reaches its target only after that handler: not measured
        if (rt.cut) n_cut++;
        else st.fail("irq monitor", $sformatf("MRET of cycle %0d: its target %08h never reached D",
                                              rt.w, rt.target));
      end else begin
        keep.push_back(rt);
      end
    end
    rets = keep;
  endfunction

  // takes whose handler never reached D: a failure unless they were cancelled
  local function void check_stale_takes();
    while (takes.size() != 0 && cycle - takes[0].take > longint'(Timeout)) begin
      take_t tk;
      tk = takes.pop_front();
      if (!tk.cancel) begin
        st.fail("irq monitor", $sformatf({"take of source %0d in cycle %0d (request cycle %0d): ",
                                          "no first handler instruction reported within %0d ",
                                          "cycles"}, tk.id, tk.take, tk.start, Timeout));
      end
    end
  endfunction

  // One cycle, sampled on the agents' strobe, after the checker has evaluated the model
  function void sample();
    int unsigned idx;
    int unsigned w;
    bit elig;
    bit busy_now;
    od_pkg::od_retire_bundle_t b;
    if (vif.irq_rst_n !== 1'b1) begin
      if (cycle != 0) clear();
      return;
    end
    cycle++;
    idx = int'(cycle % longint'(Hist));
    hv[idx][0] = vif.d_valid[0];
    hv[idx][1] = vif.d_valid[1];
    hpc[idx][0] = vif.d_pc[0];
    hpc[idx][1] = vif.d_pc[1];
    hdrain[idx] = vif.sb_itcm_drain;
    sweep.d_stage(cycle, vif.d_valid[0], vif.d_pc[0], vif.d_valid[1], vif.d_pc[1]);

    // source inputs and the takeable run of the model's winner
    for (int unsigned k = 0; k < nsrc; k++) begin
      bit s;
      s = src_input(k);
      if (s && !s_q[k]) begin
        last_rise[k] = cycle;
        sweep.rise(k, cycle);
      end
      s_q[k] = s;
    end
    w = chk.model.win_id;
    // a halted core takes no interrupt (doc/debug.rst, Run control): a request that arrives
    // while halted becomes takeable in the first cycle the core is no longer halted
    elig = chk.model.win_valid && chk.model.eff[w] > 32'(vif.irq_level) &&
           chk.model.eff[w] > 32'(vif.irq_thresh) && vif.csr_mie && vif.halted !== 1'b1;
    for (int unsigned k = 0; k < nsrc; k++) begin
      if (k == w && elig) begin
        if (run_start[k] < 0) run_start[k] = cycle;
      end else begin
        run_start[k] = -1;
      end
      run_hist[int'(cycle % 4)][k] = run_start[k];
    end

    // takes and late arrivals
    if (vif.trap_kill) begin
      take_t tk;
      tk.id = 32'(vif.irq_cand_id);
      tk.prio = 32'(vif.irq_cand_prio);
      tk.level = 32'(vif.irq_level);
      tk.priv = vif.csr_priv;
      tk.take = cycle;
      tk.start = take_start(tk.id, cycle);
      tk.rise = last_rise[tk.id];
      tk.late = 1'b0;
      tk.busy = last_busy >= tk.start;
      tk.cancel = 1'b0;
      tk.chain_late = chain_prov;
      if (chain_prov) begin
        // a late arrival into a provisional tail chain: it replaces the chained source (and any
        // source an earlier late arrival into this chain entered)
        tk.late = 1'b1;
        tk.busy = 1'b1;
        foreach (takes[i]) if (takes[i].chain_late) takes[i].cancel = 1'b1;
      end
      takes.push_back(tk);
      if (tk.id < MaxSrc) last_take[tk.id] = cycle;
      sweep.take(cycle);
      ctx_mac = 1'b0;
      ctx_loop = 1'b0;
    end else if (vif.trap_redir_valid && vif.trap_redir_cause == 3'(od_pkg::REDIR_VECTOR) &&
                 !prev_kill && !prev_chain) begin
      take_t tk;
      tk.id = prev_cand_id;
      tk.prio = (prev_cand_id < nsrc) ? chk.model.eff[prev_cand_id] : 0;
      tk.level = 32'(vif.irq_level);
      tk.priv = vif.csr_priv;
      tk.take = cycle - 1;
      tk.start = take_start(tk.id, cycle - 1);
      tk.rise = last_rise[tk.id];
      tk.late = 1'b1;
      tk.busy = 1'b1;
      tk.cancel = 1'b0;
      tk.chain_late = 1'b0;
      // the redirect supersedes the entry in progress, and a tail chain whose handler has not
      // reached D yet (late arrival into a chain): the new source's entry is measured instead
      foreach (takes[i]) takes[i].cancel = 1'b1;
      foreach (rets[i]) if (rets[i].kind == KindChain) rets[i].cut = 1'b1;
      takes.push_back(tk);
      if (tk.id < MaxSrc) last_take[tk.id] = cycle - 1;
    end

    // retire records (the instructions that left W RetireLag cycles ago)
    b = vif.retire;
    for (int s = 0; s < 2; s++) begin
      od_pkg::od_retire_t r;
      r = b[s];
      if (!r.valid) continue;
      // the first record after a chaining MRET ends the chain's sequence
      if (chain_first && !(!r.rvc && r.raw == MretRaw && r.tail_chain)) chain_first = 1'b0;
      if (after_pop) begin
        if (!r.trap && is_div(r.raw)) begin
          n_div_replay++;
          if (cov != null) cov.sample_ctx_div();
        end
        after_pop = 1'b0;
      end
      if (r.intr_before) entry_seen(r, cycle);
      if (!r.rvc && r.raw == MretRaw) begin
        mret_seen(r, cycle);
      end else if (takes.size() != 0 && !r.trap) begin
        // old instructions committing during the drain of an entry
        if (is_mac(r.raw)) ctx_mac = 1'b1;
        if (!is_ctl(r.raw, r.rvc) && r.next_pc != r.pc + (r.rvc ? 32'd2 : 32'd4)) ctx_loop = 1'b1;
      end
    end
    // a take or an exception before a return target reached D (the MRET whose record arrived in
    // this cycle included): that return is not bounded
    if (vif.trap_kill || vif.trap_exc) begin
      foreach (rets[i]) if (rets[i].w < cycle) rets[i].cut = 1'b1;
    end
    // an exception at W cancels an entry in progress (its source stays pending)
    if (vif.trap_exc) foreach (takes[i]) takes[i].cancel = 1'b1;
    resolve_returns(cycle);
    check_stale_takes();
    // a takeable source that was neither taken nor chained within the bound
    if (elig && run_start[w] >= 0 && cycle - run_start[w] > longint'(EntryBound) &&
        last_take[w] < run_start[w] && wd_run[w] != run_start[w]) begin
      wd_run[w] = run_start[w];
      n_starved++;
      bound_fail($sformatf({"source %0d takeable since cycle %0d (prio %0d, level ",
                            "%0d) has no take, late arrival or chain by cycle %0d: ",
                            "above the bound of %0d"}, w, run_start[w],
                           chk.model.eff[w], vif.irq_level, cycle, EntryBound));
    end

    busy_now = vif.trap_hold || vif.trap_mark || vif.trap_exc || vif.trap_mret || vif.trap_kill ||
               vif.trap_chain || chain_first;
    if (busy_now) last_busy = cycle;
    // the chain stays provisional until fetch reads its vector word in a cycle without a late
    // arrival (the sequencer forgets that read after a late arrival)
    if (chain_prov && vif.trap_vec_done && !vif.trap_kill) chain_prov = 1'b0;
    if (vif.trap_mret && vif.trap_chain) begin
      chain_prov = 1'b1;
      chain_w_id = 32'(vif.irq_cand_id);
    end
    // the W cycle of a chaining MRET: the chained source (the candidate) counts as taken
    if (vif.trap_mret && vif.trap_chain && 32'(vif.irq_cand_id) < MaxSrc) begin
      chain_start[32'(vif.irq_cand_id)] = run_start[32'(vif.irq_cand_id)];
      last_take[32'(vif.irq_cand_id)] = cycle;
    end
    prev_kill = vif.trap_kill;
    if (vif.trap_kill) last_kill = cycle;
    prev_cut = vif.trap_kill || vif.trap_exc;
    prev_complete = vif.irq_complete;
    prev_chain = vif.trap_mret && vif.trap_chain;
    prev_cand_id = 32'(vif.irq_cand_id);
  endfunction

  function void report();
    $display("%s", $sformatf({"IRQ LATENCY %s %s: %0d entries, %0d held to the bound of %0d ",
              "(worst %0d cycles, ",
              "take in cycle %0d), %0d of them began during another sequence (worst %0d), ",
              "%0d by a tail chain; %0d late arrivals, ",
              "%0d overflow traps, %0d underflows; %0d requests not taken within the bound"},
             cfg.test_name, cfg.cfg_name, n_entry,
             n_checked, EntryBound, worst_entry, worst_entry_at, n_deferred, worst_deferred,
             n_chain_entry, n_late, n_ovf, n_unf, n_starved));
    $display("%s", $sformatf({"IRQ LATENCY %s %s: %0d interrupt returns (worst %0d cycles), ",
              "%0d tail chains (worst %0d), bound %0d; %0d exception returns (worst %0d); ",
              "%0d returns cut by a new entry; %0d divides replayed after a return"},
             cfg.test_name, cfg.cfg_name, n_pop, worst_pop, n_chain, worst_chain, ReturnBound,
             n_exc_ret, worst_exc_ret, n_cut, n_div_replay));
    if (ret_free_on) begin
      $display("IRQ LATENCY %s %s: %0d interrupt returns into [%08h, +%08h) (worst %0d cycles), %s",
               cfg.test_name, cfg.cfg_name, n_pop_free, ret_free_base, ret_free_size,
               worst_pop_free, "measured, not bounded");
    end
    $display("IRQWORST %s %s entry=%0d return=%0d chain=%0d", cfg.test_name, cfg.cfg_name,
             worst_entry, worst_pop, worst_chain);
  endfunction

endclass
