// od_test_fir_axi: AXI slave bursts into Y DTCM during the 64-tap FIR of loop_fir (program
// fir_axi.S: the filter of loop_fir run five times, windows 0 (warm-up) and 1 without traffic).
// The agent streams 64-bit INCR bursts of 16 beats, full strobes, no idle cycle, B and R always
// ready (od_axi_traffic::set_stream); started and stopped by the program's commands:
//   START 1  writes into the Y region the program reserves (it never accesses it);
//   START 2  reads over the 128 bytes of coefficients (the banks and words the FIR reads in
//            every inner-loop bundle; read only, so the filter's result is unchanged and every
//            beat is checked by the scoreboard against the program image);
//   START 3  both together (writes and reads alternate).
// For each window (BEGIN/END k) the W and R handshakes into Y DTCM are counted from the
// monitor's snapshots at the retire of the two commands: windows 0 and 1 must have none; the
// figures are beats per cycle x 1000 in windows 2, 3 and 4, handed to the result list at the
// program's FIGURES (limits from the test list; the program's own figures are the slowdowns).
class od_test_fir_axi extends od_test_axi_base;

  localparam int unsigned COEF_BYTES = 128;    // 64 Q15 taps

  bit [31:0] coef_base;

  function new(od_env_pkg::od_tb_cfg c, virtual od_tb_if v, od_env_pkg::od_backdoor b);
    super.new(c, v, b);
    coef_base = '0;
  endfunction

  function od_env_pkg::od_axi_traffic profile(int unsigned k);
    od_env_pkg::od_axi_traffic p;
    p = new(cfg.dut_cfg, $sformatf("phase %0d", k));
    p.set_stream(k != 2, k != 1);
    if (k != 2) p.add_wr(reg_base[0], reg_size[0]);
    if (k != 1) p.add_rd(coef_base, COEF_BYTES);
    return p;
  endfunction

  virtual task body_axi();
    bit                    ok;
    od_env_pkg::od_axi_cmd c;
    od_env_pkg::od_axi_cmd wb[bit [23:0]];
    int                    y;
    get_regions(1, ok);
    if (!ok) return;
    env.axi_mbox.expect_cmd(od_env_pkg::od_axi_mbox::CMD_MODBASE, c, ok);
    if (!ok) return;
    coef_base = {c.arg, 8'h00};
    y = od_env_pkg::od_axi_txn::tcm_of(cfg.dut_cfg, reg_base[0]);
    if (od_env_pkg::od_axi_txn::tcm_of(cfg.dut_cfg, coef_base) != y ||
        od_env_pkg::od_axi_txn::tcm_of(cfg.dut_cfg, coef_base + COEF_BYTES - 1) != y) begin
      env.st.fail("test", $sformatf("coefficients at %08h are not in the region's TCM",
                                    coef_base));
      return;
    end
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
          $display("%s", $sformatf({"[%0t] FIR window %0d: %0d cycles, %0d write and %0d read ",
                                    "beats into Y DTCM (%0.3f + %0.3f beats per cycle)"},
                                   $time, c.arg, cyc, w, r, real'(w) / real'(cyc),
                                   real'(r) / real'(cyc)));
          case (c.arg)
            0, 1: begin
              if (w + r != 0 || env.axi_mst.inflight.size() != 0) begin
                env.st.fail("test", $sformatf("AXI traffic in window %0d (no traffic)", c.arg));
              end
            end
            2: env.axi_mbox.add_figure("FIR: write beats per cycle x 1000", (w * 1000) / cyc);
            3: env.axi_mbox.add_figure("FIR: read beats per cycle x 1000", (r * 1000) / cyc);
            4: begin
              env.axi_mbox.add_figure("FIR: write+read beats per cycle x 1000",
                                      ((w + r) * 1000) / cyc);
            end
            default: begin
              env.st.fail("test", $sformatf("unexpected window %0d", c.arg));
              return;
            end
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
