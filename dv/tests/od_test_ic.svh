// od_test_ic: top-level test of the instruction cache (doc/icache.rst) with a known AXI read
// latency. Runs the program like od_test_program with the AXI slave agent set to a fixed
// latency, and watches the fetch reads on the master port:
//   * +ic_lat=L: every read's first R handshake comes exactly L cycles after its AR handshake
//     (the page's L: AR handshake to the R handshake of the first beat) when no other read's
//     beats are still to come, else in the cycle after the last beat of the read before it;
//     the other beats follow one per cycle: AR and AW always ready, no gap between R beats,
//     responses in order; B also after L cycles. A fetch read whose first beat comes at any
//     other cycle fails the test: the program's figures assume this slave.
//   * every fetch read (ID 0) is one 64-bit aligned INCR beat (bypass) or a 4-beat WRAP burst
//     of 64-bit beats at the critical fetch line (a line fill), and with +ic_fills=MIN at least
//     MIN line fills were seen;
//   * +ic_beat_err=BASE:SIZE: the read beats whose 64-bit word lies in [BASE, BASE + SIZE)
//     answer SLVERR, the other beats of their burst OKAY (a refill beat with an error
//     response).
// The program measures the cache's timing (mcycle) and checks the architectural effects; the
// scoreboard checks every retired instruction against the reference model.
class od_test_ic extends od_test_base;

  int unsigned     lat;
  longint unsigned cyc;
  longint unsigned ar_cyc[$];     // AR handshake cycles of the reads not yet answered (ID 0)
  bit              in_burst;      // a read's beats are arriving
  longint unsigned prev_last;     // cycle of the last beat of the read before
  longint unsigned n_single;
  longint unsigned n_fill;
  longint unsigned n_lat_bad;
  int unsigned     lat_min_seen;
  int unsigned     lat_max_seen;

  function new(od_env_pkg::od_tb_cfg c, virtual od_tb_if v, od_env_pkg::od_backdoor b);
    super.new(c, v, b);
    lat = 4;
    cyc = 0;
    in_burst = 1'b0;
    prev_last = 0;
    n_single = 0;
    n_fill = 0;
    n_lat_bad = 0;
    lat_min_seen = '1;
    lat_max_seen = 0;
  endfunction

  local function void check_fetch_ar(od_axi_pkg::mst_ax_t a);
    if (a.len == 8'd0 && a.burst == od_axi_pkg::BURST_INCR && a.size == 3'd3 &&
        a.addr[2:0] == 3'd0) begin
      n_single++;
    end else if (a.len == 8'd3 && a.burst == od_axi_pkg::BURST_WRAP && a.size == 3'd3 &&
                 a.addr[2:0] == 3'd0) begin
      n_fill++;
    end else begin
      env.st.fail("ic port", $sformatf({"fetch AR %08h: len %0d burst %0d size %0d (one INCR ",
                                        "beat or a 4-beat WRAP burst of 64-bit beats)"},
                                       a.addr, a.len, a.burst, a.size));
    end
  endfunction

  task watch();
    od_axi_pkg::mst_req_t q;
    od_axi_pkg::mst_rsp_t r;
    forever begin
      @(posedge vif.smp);
      if (vif.rst_n !== 1'b1) begin
        ar_cyc.delete();
        in_burst = 1'b0;
        continue;
      end
      cyc++;
      q = vif.axim_req;
      r = vif.axim_rsp;
      // the slave answers one read at a time, in order (no reordering), so a read's first
      // beat comes L cycles after its AR or right after the last beat of the read before it
      if (r.r_valid && q.r_ready) begin
        if (!in_burst && r.r.id == '0) begin
          longint unsigned ar;
          longint unsigned exp_cyc;
          if (ar_cyc.size() == 0) begin
            env.st.fail("ic port", "fetch R beat without a fetch read in flight");
          end else begin
            ar = ar_cyc.pop_front();
            exp_cyc = ar + longint'(lat);
            if (prev_last + 1 > exp_cyc) exp_cyc = prev_last + 1;
            if (int'(cyc - ar) < lat_min_seen) lat_min_seen = int'(cyc - ar);
            if (int'(cyc - ar) > lat_max_seen) lat_max_seen = int'(cyc - ar);
            if (cyc != exp_cyc) begin
              n_lat_bad++;
              if (n_lat_bad <= 5) begin
                env.st.fail("ic port", $sformatf({"fetch read answered %0d cycles after its ",
                                                  "AR, the slave of this test answers it after ",
                                                  "%0d"}, cyc - ar, exp_cyc - ar));
              end
            end
          end
        end
        in_burst = !r.r.last;
        if (r.r.last) prev_last = cyc;
      end
      if (q.ar_valid && r.ar_ready && q.ar.id == '0) begin
        check_fetch_ar(q.ar);
        ar_cyc.push_back(cyc);
      end
    end
  endtask

  local function bit region_arg(string name);
    string     s;
    bit [31:0] base;
    bit [31:0] size;
    if (!$value$plusargs({name, "=%s"}, s)) return 1'b1;
    if ($sscanf(s, "%h:%h", base, size) != 2) begin
      env.st.fail("test", {"bad +", name, "=", s});
      return 1'b0;
    end
    env.axi_slv.mem.add_beat_err_region(base, size, 2'b10);
    return 1'b1;
  endfunction

  local function bit slave_args();
    int unsigned v;
    if ($value$plusargs("ic_lat=%d", v)) lat = v;
    if (lat < 1) begin
      env.st.fail("test", "+ic_lat must be at least 1 (the slave agent answers a cycle later)");
      return 1'b0;
    end
    if (!region_arg("ic_beat_err")) return 1'b0;
    // the agent presents the first beat r_lat + 1 cycles after the AR handshake
    env.axi_slv.drv.aw_ready_pct = 100;
    env.axi_slv.drv.w_ready_pct = 100;
    env.axi_slv.drv.ar_ready_pct = 100;
    env.axi_slv.drv.r_lat_min = lat - 1;
    env.axi_slv.drv.r_lat_max = lat - 1;
    env.axi_slv.drv.b_lat_min = lat;
    env.axi_slv.drv.b_lat_max = lat;
    env.axi_slv.drv.r_gap_pct = 0;
    env.axi_slv.drv.reorder = 1'b0;
    return 1'b1;
  endfunction

  virtual task body();
    int unsigned fills_min;
    if (!slave_args()) return;
    fork
      watch();
    join_none
    load_and_start();
    env.wait_done();
    $display("%s", $sformatf({"IC port: %0d line fills, %0d single fetch reads; first beat ",
                              "%0d..%0d cycles after AR (L = %0d)"}, n_fill, n_single,
                             (n_fill + n_single == 0) ? 0 : lat_min_seen, lat_max_seen, lat));
    if ($value$plusargs("ic_fills=%d", fills_min) && n_fill < longint'(fills_min)) begin
      env.st.fail("test", $sformatf("%0d line fills on the master port, at least %0d expected",
                                    n_fill, fills_min));
    end
  endtask

endclass
