// od_test_ind_biu: top-level test of the AXI4 master port (bus interface unit, doc/biu.rst)
// written from the specification. Runs the program like od_test_program with the AXI slave
// agent set up by plusargs, and watches the master port itself:
//   * every AR, AW and W against the transaction table of doc/biu.rst (fetch: ID 0, one 64-bit
//     aligned INCR beat, AxCACHE 0010, AxPROT 100; load: ID 1, one beat of the access size at
//     the aligned access address, AxCACHE and AxPROT 0; store: ID 2, one beat of 1, 2 or 4
//     bytes, the word in both halves of the data bus, wstrb exactly the addressed bytes,
//     wlast 1; lock and qos 0 everywhere); r_ready and b_ready always set out of reset;
//   * the reads and writes in flight (address handshake to the last R beat or B) never above
//     Cfg.axim_rd_outstanding / axim_wr_outstanding, and with +ind_full reaching both limits.
// The program checks the architectural effects (load data, precise faults with mtval, the
// bus-error capture); the scoreboard checks every committed instruction against the reference
// model. Plusargs:
//   +ind_err=BASE:SIZE     bursts touching [BASE, BASE + SIZE) get SLVERR (hex)
//   +ind_decerr=BASE:SIZE  ... DECERR
//   +ind_ready=PCT         AW, W and AR ready in PCT percent of the cycles
//   +ind_lat=MIN:MAX       B and R latency in cycles
//   +ind_gap=PCT           random gaps before R beats
//   +ind_reorder=0|1       responses of different IDs may overtake each other
//   +ind_full              the port must have had Cfg.axim_rd_outstanding reads and
//                          Cfg.axim_wr_outstanding writes in flight at once
//   +reset_at=N            reset under traffic after N cycles, then the program runs again
//   +ind_reset_wr          ... at the first cycle from N on with a write in flight
class od_test_ind_biu extends od_test_base;

  int unsigned                  rd_out;
  int unsigned                  wr_out;
  int unsigned                  rd_max;
  int unsigned                  wr_max;
  longint unsigned              n_ar_fetch;
  longint unsigned              n_ar_load;
  longint unsigned              n_aw;
  longint unsigned              n_w;
  int unsigned                  n_bad;
  od_axi_pkg::mst_ax_t          aw_wait[$];    // AW seen, W not yet
  od_axi_pkg::mst_w_t           w_wait[$];     // W seen before its AW

  function new(od_env_pkg::od_tb_cfg c, virtual od_tb_if v, od_env_pkg::od_backdoor b);
    super.new(c, v, b);
    rd_out = 0;
    wr_out = 0;
    rd_max = 0;
    wr_max = 0;
    n_ar_fetch = 0;
    n_ar_load = 0;
    n_aw = 0;
    n_w = 0;
    n_bad = 0;
  endfunction

  local function void bad(string what);
    n_bad++;
    if (n_bad <= 10) env.st.fail("biu port", what);
  endfunction

  local function void check_ar(od_axi_pkg::mst_ax_t a);
    bit [31:0] nb;
    if (a.burst != od_axi_pkg::BURST_INCR || a.lock || a.qos != 0 || a.len != 0) begin
      bad($sformatf("AR %08h id %0d: burst %0d lock %0d qos %0d len %0d (one INCR beat, lock 0)",
                    a.addr, a.id, a.burst, a.lock, a.qos, a.len));
    end
    case (a.id)
      4'd0: begin
        n_ar_fetch++;
        if (a.size != 3'd3 || a.addr[2:0] != 3'd0 || a.cache != 4'b0010 || a.prot != 3'b100) begin
          bad($sformatf("fetch AR %08h: size %0d cache %b prot %b (3, aligned, 0010, 100)",
                        a.addr, a.size, a.cache, a.prot));
        end
      end
      4'd1: begin
        n_ar_load++;
        nb = 32'd1 << a.size;
        if (a.size > 3'd2 || a.addr % nb != 0 || a.cache != 4'b0000 || a.prot != 3'b000) begin
          bad($sformatf("load AR %08h: size %0d cache %b prot %b (0..2, aligned, 0000, 000)",
                        a.addr, a.size, a.cache, a.prot));
        end
      end
      default: bad($sformatf("AR %08h with ID %0d (fetch 0, load 1)", a.addr, a.id));
    endcase
  endfunction

  local function void check_aw(od_axi_pkg::mst_ax_t a);
    bit [31:0] nb;
    n_aw++;
    nb = 32'd1 << a.size;
    if (a.id != 4'd2 || a.burst != od_axi_pkg::BURST_INCR || a.lock || a.qos != 0 ||
        a.len != 0 || a.size > 3'd2 || a.addr % nb != 0 || a.cache != 4'b0000 ||
        a.prot != 3'b000) begin
      bad($sformatf({"AW %08h: id %0d burst %0d lock %0d len %0d size %0d cache %b prot %b ",
                     "(2, INCR, 0, 0, 0..2 aligned, 0000, 000)"}, a.addr, a.id, a.burst,
                    a.lock, a.len, a.size, a.cache, a.prot));
    end
  endfunction

  // A W beat against its AW: strobes exactly the addressed bytes, the word in both halves
  local function void check_w(od_axi_pkg::mst_ax_t a, od_axi_pkg::mst_w_t w);
    bit [7:0] exp_strb;
    n_w++;
    exp_strb = 8'(((1 << (1 << a.size)) - 1) << a.addr[2:0]);
    if (!w.last || w.strb != exp_strb || w.data[63:32] != w.data[31:0]) begin
      bad($sformatf("W of AW %08h size %0d: strb %b (expected %b) last %0d data %016h",
                    a.addr, a.size, w.strb, exp_strb, w.last, w.data));
    end
  endfunction

  task watch();
    od_axi_pkg::mst_req_t q;
    od_axi_pkg::mst_rsp_t r;
    forever begin
      @(posedge vif.smp);
      if (vif.rst_n !== 1'b1) begin
        rd_out = 0;
        wr_out = 0;
        aw_wait.delete();
        w_wait.delete();
        continue;
      end
      q = vif.axim_req;
      r = vif.axim_rsp;
      if (q.r_ready !== 1'b1 || q.b_ready !== 1'b1) bad("r_ready or b_ready low out of reset");
      if (q.ar_valid && r.ar_ready) begin
        check_ar(q.ar);
        rd_out++;
      end
      if (q.aw_valid && r.aw_ready) begin
        check_aw(q.aw);
        wr_out++;
        if (w_wait.size() != 0) check_w(q.aw, w_wait.pop_front());
        else aw_wait.push_back(q.aw);
      end
      if (q.w_valid && r.w_ready) begin
        if (aw_wait.size() != 0) check_w(aw_wait.pop_front(), q.w);
        else w_wait.push_back(q.w);
      end
      if (rd_out > rd_max) rd_max = rd_out;
      if (wr_out > wr_max) wr_max = wr_out;
      if (rd_out > cfg.dut_cfg.axim_rd_outstanding) begin
        bad($sformatf("%0d reads in flight, the limit is %0d", rd_out,
                      cfg.dut_cfg.axim_rd_outstanding));
      end
      if (wr_out > cfg.dut_cfg.axim_wr_outstanding) begin
        bad($sformatf("%0d writes in flight, the limit is %0d", wr_out,
                      cfg.dut_cfg.axim_wr_outstanding));
      end
      if (r.r_valid && q.r_ready && r.r.last && rd_out != 0) rd_out--;
      if (r.b_valid && q.b_ready && wr_out != 0) wr_out--;
    end
  endtask

  local function bit region_arg(string name, bit [1:0] resp);
    string     s;
    bit [31:0] base;
    bit [31:0] size;
    if (!$value$plusargs({name, "=%s"}, s)) return 1'b1;
    if ($sscanf(s, "%h:%h", base, size) != 2) begin
      env.st.fail("test", {"bad +", name, "=", s});
      return 1'b0;
    end
    env.axi_slv.mem.add_err_region(base, size, resp);
    return 1'b1;
  endfunction

  local function bit slave_args();
    string       s;
    int unsigned v;
    int unsigned lo;
    int unsigned hi;
    if (!region_arg("ind_err", 2'b10) || !region_arg("ind_decerr", 2'b11)) return 1'b0;
    if ($value$plusargs("ind_ready=%d", v)) begin
      env.axi_slv.drv.aw_ready_pct = v;
      env.axi_slv.drv.w_ready_pct = v;
      env.axi_slv.drv.ar_ready_pct = v;
    end
    if ($value$plusargs("ind_lat=%s", s)) begin
      if ($sscanf(s, "%d:%d", lo, hi) != 2 || lo > hi) begin
        env.st.fail("test", {"bad +ind_lat=", s});
        return 1'b0;
      end
      env.axi_slv.drv.b_lat_min = lo;
      env.axi_slv.drv.b_lat_max = hi;
      env.axi_slv.drv.r_lat_min = lo;
      env.axi_slv.drv.r_lat_max = hi;
    end
    if ($value$plusargs("ind_gap=%d", v)) env.axi_slv.drv.r_gap_pct = v;
    if ($value$plusargs("ind_reorder=%d", v)) env.axi_slv.drv.reorder = (v != 0);
    return 1'b1;
  endfunction

  local function void need(int unsigned have, int unsigned lim, string what);
    if (have < lim) begin
      env.st.fail("test", $sformatf("at most %0d %s in flight on the master port, %0d needed",
                                    have, what, lim));
    end
  endfunction

  virtual task body();
    bit reset_wr;
    reset_wr = $test$plusargs("ind_reset_wr");
    if (!slave_args()) return;
    fork
      watch();
    join_none
    load_and_start();
    if (cfg.reset_at != 0) begin
      while (!env.st.done && env.mon.cycle < cfg.reset_at) @(negedge vif.clk);
      if (env.st.done) begin
        if (env.st.passed) env.st.fail("test", "program ended before the reset point");
        return;
      end
      // the reset goes in the first cycle from the reset point on with a transfer in flight
      // (with +ind_reset_wr: a write in flight)
      repeat (2000) begin
        if ((wr_out != 0 || (rd_out != 0 && !reset_wr)) || env.st.done) break;
        @(negedge vif.clk);
      end
      if (env.st.done || (wr_out == 0 && (rd_out == 0 || reset_wr))) begin
        env.st.fail("test", "no AXI transfer in flight within 2000 cycles of the reset point");
        return;
      end
      $display("[%0t] reset with %0d reads and %0d writes in flight on the master port", $time,
               rd_out, wr_out);
      env.reset_and_restart(7);
    end
    env.wait_done();
    $display("%s", $sformatf({"BIU port: %0d fetch reads, %0d load reads, %0d writes ",
                              "(%0d W beats); at most %0d reads and %0d writes in flight ",
                              "(limits %0d and %0d)"}, n_ar_fetch, n_ar_load, n_aw, n_w, rd_max,
                             wr_max, cfg.dut_cfg.axim_rd_outstanding,
                             cfg.dut_cfg.axim_wr_outstanding));
    if ($test$plusargs("ind_full")) begin
      need(rd_max, cfg.dut_cfg.axim_rd_outstanding, "reads");
      need(wr_max, cfg.dut_cfg.axim_wr_outstanding, "writes");
    end
  endtask

endclass
