// od_test_axi_starve: the starvation bound (doc/tcm.rst, doc/axi_slave.rst) while the program
// (axi_starve.S) reads Y DTCM bank 0 in every cycle. Phases (od_axi_mbox START k):
//   0  calibration, banks free: single-beat probes one at a time (64-bit and 32-bit writes and
//      reads into bank 0 of the reserved region, 4-beat bursts), their AXI latency recorded;
//   1  the same probes while the core hammers bank 0;
//   2  64-bit writes and reads streaming, full strobes;
//   3  writes with partial strobes (read-modify-writes in the bank) and reads streaming.
// The bank probe (od_axi_bank_probe) measures the wait of every slave request at the Y arbiter.
// Figures handed over at the program's FIGURES (limits in the test list):
//   #3  longest wait of a slave request in windows 2 and 3, in cycles (bound: L + 1 = 11)
//   #4  longest wait in window 4, partial-write case included (bound: 2 (L + 1) = 22: a forced
//       cycle that finds the bank busy with a held merge leaves the request to the next one)
//   #5  largest extra AXI latency of a single-beat probe in window 2 over its calibrated
//       latency (bound: L = 10 refused cycles)
//   #6  beats per cycle x 1000 into Y DTCM in window 3 (one bank-0 word per forced slot:
//       at least 1000 / 11)
//   #7  slave requests in the partial-write case in window 4 (shows that it was reached)
class od_test_axi_starve extends od_test_axi_base;

  localparam int NPROBE = 6;
  // doc/tcm.rst: reset value of the starvation limit L, and the bounds that follow from it
  localparam int unsigned LIMIT = 10;
  localparam int unsigned WAIT_MAX = LIMIT + 1;
  localparam int unsigned WAIT_MAX_PW = 2 * (LIMIT + 1);

  int unsigned lat_quiet[NPROBE];
  int unsigned lat_load[NPROBE];
  int unsigned n_quiet[NPROBE];
  int unsigned n_load[NPROBE];
  bit          probing;
  int unsigned probe_phase;
  int unsigned max_wait_23;
  int unsigned extra_lat;
  longint      bpc_full;

  function new(od_env_pkg::od_tb_cfg c, virtual od_tb_if v, od_env_pkg::od_backdoor b);
    super.new(c, v, b);
    for (int i = 0; i < NPROBE; i++) begin
      lat_quiet[i] = 0;
      lat_load[i] = 0;
      n_quiet[i] = 0;
      n_load[i] = 0;
    end
    probing = 1'b0;
    max_wait_23 = 0;
  endfunction

  static function string probe_name(int k);
    case (k)
      0: return "W 64-bit";
      1: return "W 32-bit bank 0";
      2: return "R 64-bit";
      3: return "R 32-bit bank 0";
      4: return "W 4 x 64-bit";
      default: return "R 4 x 64-bit";
    endcase
  endfunction

  function od_env_pkg::od_axi_txn probe(int k);
    bit [31:0] a;
    a = reg_base[0] + 8 * $urandom_range(reg_size[0] / 8 - 5);
    case (k)
      0: return mk(1'b1, a, 0, 3, od_axi_pkg::BURST_INCR, probe_name(k));
      1: return mk(1'b1, a, 0, 2, od_axi_pkg::BURST_INCR, probe_name(k));
      2: return mk(1'b0, a, 0, 3, od_axi_pkg::BURST_INCR, probe_name(k));
      3: return mk(1'b0, a, 0, 2, od_axi_pkg::BURST_INCR, probe_name(k));
      4: return mk(1'b1, a, 3, 3, od_axi_pkg::BURST_INCR, probe_name(k));
      default: return mk(1'b0, a, 3, 3, od_axi_pkg::BURST_INCR, probe_name(k));
    endcase
  endfunction

  // One probe at a time until the phase changes
  task probe_loop(int unsigned phase);
    int k;
    k = 0;
    while (probing && probe_phase == phase && !env.st.done) begin
      od_env_pkg::od_axi_txn t;
      int unsigned           lat;
      t = probe(k);
      env.axi_mst.do_txn(t);
      lat = 32'(t.t_done - t.t_addr);
      if (phase == 0) begin
        if (lat > lat_quiet[k]) lat_quiet[k] = lat;
        n_quiet[k]++;
      end else begin
        if (lat > lat_load[k]) lat_load[k] = lat;
        n_load[k]++;
      end
      k = (k + 1) % NPROBE;
      repeat (2) @(negedge vif.clk);
    end
  endtask

  function od_env_pkg::od_axi_traffic stream(bit partial);
    od_env_pkg::od_axi_traffic p;
    bit [31:0]                 h;
    h = reg_size[0] / 2;
    p = new(cfg.dut_cfg, partial ? "stream, partial strobes" : "stream");
    p.set_stream(1'b1, 1'b1);
    p.add_wr(reg_base[0], h);
    p.add_rd(reg_base[0] + h, h);
    if (partial) begin
      p.pct_full_strb = 0;
      p.pct_no_strb = 0;
      p.pct_strb_outside = 0;
    end
    return p;
  endfunction

  virtual task body_axi();
    bit                    ok;
    od_env_pkg::od_axi_cmd c;
    od_env_pkg::od_axi_cmd wb[bit [23:0]];
    int unsigned           y;
    get_regions(1, ok);
    if (!ok) return;
    y = od_env_pkg::od_axi_txn::tcm_of(cfg.dut_cfg, reg_base[0]);
    forever begin
      env.axi_mbox.next(c);
      if (c.cmd == 8'h00) return;
      case (c.cmd)
        od_env_pkg::od_axi_mbox::CMD_START: begin
          $display("[%0t] AXI phase %0d started", $time, c.arg);
          case (c.arg)
            0, 1: begin
              probing = 1'b1;
              probe_phase = 32'(c.arg);
              fork
                probe_loop(32'(c.arg));
              join_none
            end
            2: env.axi_mst.start(stream(1'b0));
            default: env.axi_mst.start(stream(1'b1));
          endcase
        end
        od_env_pkg::od_axi_mbox::CMD_STOP: begin
          probing = 1'b0;
          env.axi_mst.stop();
        end
        od_env_pkg::od_axi_mbox::CMD_BEGIN: begin
          wb[c.arg] = c;
          env.axi_probe.clear();
        end
        od_env_pkg::od_axi_mbox::CMD_END: begin
          longint unsigned cyc;
          longint unsigned w;
          longint unsigned r;
          if (!wb.exists(c.arg)) begin
            env.st.fail("test", $sformatf("END of window %0d without BEGIN", c.arg));
            return;
          end
          cyc = c.cycle - wb[c.arg].cycle;
          w = c.w_beats[y] - wb[c.arg].w_beats[y];
          r = c.r_beats[y] - wb[c.arg].r_beats[y];
          $display("[%0t] window %0d: %0d cycles, %0d + %0d beats; %s", $time, c.arg, cyc, w, r,
                   env.axi_probe.summary());
          case (c.arg)
            1: if (w + r != 0) env.st.fail("test", "AXI traffic in window 1 (no traffic)");
            2: begin
              int unsigned extra;
              max_wait_23 = env.axi_probe.max_wait;
              extra = 0;
              for (int k = 0; k < NPROBE; k++) begin
                $display("  probe %-16s: %0d quiet (longest latency %0d), %0d loaded (%0d)",
                         probe_name(k), n_quiet[k], lat_quiet[k], n_load[k], lat_load[k]);
                if (k < 4 && n_load[k] != 0 && lat_load[k] > lat_quiet[k] &&
                    lat_load[k] - lat_quiet[k] > extra) begin
                  extra = lat_load[k] - lat_quiet[k];
                end
                if (n_quiet[k] == 0 || n_load[k] == 0) begin
                  env.st.fail("test", $sformatf("probe %s did not run in both phases",
                                                probe_name(k)));
                end
              end
              extra_lat = extra;
            end
            3: begin
              if (env.axi_probe.max_wait > max_wait_23) max_wait_23 = env.axi_probe.max_wait;
              if (env.axi_probe.n_req_pw != 0) begin
                env.st.fail("test", "partial-write case without partial writes (window 3)");
              end
              bpc_full = ((w + r) * 1000) / cyc;
            end
            4: begin
              int unsigned m;
              m = env.axi_probe.max_wait;
              if (env.axi_probe.max_wait_pw > m) m = env.axi_probe.max_wait_pw;
              // the bounds are checked here as well, whatever limits the test list gives
              if (max_wait_23 > WAIT_MAX) begin
                env.st.fail("test", $sformatf("a slave request waited %0d cycles (bound %0d)",
                                              max_wait_23, WAIT_MAX));
              end
              if (m > WAIT_MAX_PW) begin
                env.st.fail("test", $sformatf({"a slave request waited %0d cycles with ",
                                               "partial writes (bound %0d)"}, m, WAIT_MAX_PW));
              end
              if (extra_lat > LIMIT) begin
                env.st.fail("test", $sformatf("a probe took %0d cycles more than with free banks",
                                              extra_lat));
              end
              env.axi_mbox.add_figure("longest wait, full strobes, cycles", longint'(max_wait_23));
              env.axi_mbox.add_figure("longest wait with partial writes, cycles", longint'(m));
              env.axi_mbox.add_figure("extra AXI latency of a single-beat probe, cycles",
                                      longint'(extra_lat));
              env.axi_mbox.add_figure("beats per cycle x 1000, full strobes", bpc_full);
              env.axi_mbox.add_figure("requests in the partial-write case",
                                      env.axi_probe.n_req_pw);
            end
            default: ;
          endcase
        end
        od_env_pkg::od_axi_mbox::CMD_FIGURES: ;
        default: begin
          env.st.fail("test", $sformatf("unexpected program command %02h", c.cmd));
          return;
        end
      endcase
    end
  endtask

endclass
