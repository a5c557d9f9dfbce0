// od_test_axi_traffic: AXI slave bursts into Y DTCM while the program (axi_slave_traffic.S)
// runs dual-load kernels reading Y DTCM on alternating banks (a stream at the FIR's rate of
// one Y word per cycle, and a Q15 dot product). Phases, started and stopped by the program's
// commands (od_axi_mbox):
//   START 0  random traffic: writes of every burst type, size, strobe pattern and ID pattern
//            into the reserved Y region, reads of it and of the whole of every TCM (program
//            code and data included), random valid delays and B/R back-pressure;
//   START 1  64-bit INCR bursts of 16 beats streaming into the first half of the region (no
//            idle cycle, B always ready);
//   START 2  the same bursts as reads of the whole region (R always ready);
//   START 3  writes into the first half and reads of the second half together.
// Every read is checked by the scoreboard. For each measured window (BEGIN/END k) the beats
// into Y DTCM are counted from the monitor's snapshots at the retire of the two commands:
// windows 1 and 5 (no traffic) must have none; the figures are beats per cycle, in
// thousandths: writes in window 2, reads in window 3, both together in windows 4 and 6,
// handed to the result list at the program's FIGURES commands (limits from the test list).
class od_test_axi_traffic extends od_test_axi_base;

  function new(od_env_pkg::od_tb_cfg c, virtual od_tb_if v, od_env_pkg::od_backdoor b);
    super.new(c, v, b);
  endfunction

  function od_env_pkg::od_axi_traffic profile(int unsigned k);
    od_env_pkg::od_axi_traffic p;
    bit [31:0]                 b;
    bit [31:0]                 h;
    b = reg_base[0];
    h = reg_size[0] / 2;
    p = new(cfg.dut_cfg, $sformatf("phase %0d", k));
    case (k)
      0: begin
        p.add_wr(b, reg_size[0]);
        p.add_rd(b, reg_size[0]);
        add_tcm_reads(p);
        p.id_mode = 2;    // two IDs
        p.len_max_incr = 31;
      end
      1: begin
        p.set_stream(1'b1, 1'b0);
        p.add_wr(b, h);
      end
      2: begin
        p.set_stream(1'b0, 1'b1);
        p.add_rd(b, reg_size[0]);
      end
      default: begin
        p.set_stream(1'b1, 1'b1);
        p.add_wr(b, h);
        p.add_rd(b + h, h);
      end
    endcase
    return p;
  endfunction

  virtual task body_axi();
    bit                    ok;
    od_env_pkg::od_axi_cmd c;
    od_env_pkg::od_axi_cmd wb[bit [23:0]];
    int unsigned           y;
    get_regions(1, ok);
    if (!ok) return;
    if (reg_size[0] < 1024) begin
      env.st.fail("test", "the reserved Y region must be at least 1 KB");
      return;
    end
    y = od_env_pkg::od_axi_txn::tcm_of(cfg.dut_cfg, reg_base[0]);
    forever begin
      env.axi_mbox.next(c);
      if (c.cmd == 8'h00) return;     // the program has ended
      case (c.cmd)
        od_env_pkg::od_axi_mbox::CMD_START: begin
          env.axi_mst.start(profile(32'(c.arg)));
          $display("[%0t] AXI traffic phase %0d started", $time, c.arg);
        end
        od_env_pkg::od_axi_mbox::CMD_STOP: begin
          env.axi_mst.stop();
          $display("[%0t] AXI traffic phase %0d stopped (%0d bursts)", $time, c.arg,
                   env.axi_mst.traffic_issued);
        end
        od_env_pkg::od_axi_mbox::CMD_BEGIN: wb[c.arg] = c;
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
          // (a concatenated format string is not a format for Verilator's $display)
          $display("%s", $sformatf({"[%0t] window %0d: %0d cycles, %0d write and %0d read ",
                                    "beats into Y DTCM (%0.3f + %0.3f beats per cycle)"},
                                   $time, c.arg, cyc, w, r, real'(w) / real'(cyc),
                                   real'(r) / real'(cyc)));
          case (c.arg)
            1, 5: begin
              if (w + r != 0 || env.axi_mst.inflight.size() != 0) begin
                env.st.fail("test", $sformatf("AXI traffic in window %0d (no traffic)", c.arg));
              end
            end
            2: env.axi_mbox.add_figure("stream: write beats per cycle x 1000", (w * 1000) / cyc);
            3: env.axi_mbox.add_figure("stream: read beats per cycle x 1000", (r * 1000) / cyc);
            4: begin
              env.axi_mbox.add_figure("stream: write+read beats per cycle x 1000",
                                      ((w + r) * 1000) / cyc);
            end
            6: begin
              env.axi_mbox.add_figure("dot: write+read beats per cycle x 1000",
                                      ((w + r) * 1000) / cyc);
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
