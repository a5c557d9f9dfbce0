// od_test_ecc_axi (+test=ecc_axi): the TCM ECC seen through the AXI slave (doc/tcm.rst, ECC;
// doc/axi_slave.rst). The program (ecc_axi.S, ecc_sat.S, ecc_icmd.S) makes the errors with
// ECCINJ and core stores, announces its buffers (MODBASE: X, Y, ITCM buffer, in that order) and
// starts each phase (START k); it checks the ECC registers itself. The test names the words it
// expects uncorrectable to the scoreboard (od_axi_scoreboard::set_ue), which then expects
// SLVERR on the read beats that read them and on the write bursts whose partial-strobe word
// meets them, and the corrected data everywhere else. Buffer layout (ecc_bufs.inc): DTCM words
// w0 corrected (bank 0), w3 uncorrectable (bank 1), w4 corrected, w7 uncorrectable; ITCM lines
// 0 (half 0 corrected), 1 (half 1 uncorrectable), 2 (half 0 corrected), 3 (half 0
// uncorrectable). Phases:
//   1  single-beat reads: w0 (OKAY, corrected data), w2/w3 (SLVERR); ITCM lines 0 and 1;
//   2  partial writes: w4 strobes 0x03 (OKAY, merged from the corrected word), w7 strobes 0x30
//      (SLVERR, not written), read back (w7 still SLVERR), full write of w7 (OKAY), read back;
//      ITCM line 2 strobes 0x03, line 3 strobes 0x06 (SLVERR), full line write, read backs;
//   3  one 4-beat INCR read over w0..w7 of Y and one over ITCM lines 0..3: SLVERR on the beat
//      of the remaining uncorrectable word only;
//   10 saturation (ecc_sat.S): FIXED 16-beat reads of an ITCM line with an uncorrectable half
//      and of an X and a Y word pair, both uncorrectable, until every uncorrectable counter
//      passes 0xFFFF;
//   20 random reads and writes in the reserved Y region (ecc_icmd.S) until STOP; PHASE 21: the
//      program starts the Y DTCM initialization engine: the shadow becomes 0 (reads that start
//      before the engine can have ended may see the old bytes; writes completed by then are
//      forgotten), and no R beat of the Y DTCM may come while the engine runs.
class od_test_ecc_axi extends od_test_axi_base;

  bit [31:0]       bufs[$];
  int unsigned     n_phase;

  function new(od_env_pkg::od_tb_cfg c, virtual od_tb_if v, od_env_pkg::od_backdoor b);
    super.new(c, v, b);
    n_phase = 0;
  endfunction

  function void fail(string msg);
    env.st.fail("ecc_axi", msg);
  endfunction

  // One burst of one beat of 8 bytes with the given strobes (data random)
  task one(bit wr, bit [31:0] a, bit [7:0] strb, bit [1:0] resp, string tag);
    od_env_pkg::od_axi_txn t;
    t = mk(wr, a, 0, 3, od_axi_pkg::BURST_INCR, tag);
    if (wr) t.strb[0] = strb;
    env.axi_mst.do_txn(t);
    if (wr && t.bresp != resp) fail($sformatf("%s at %08h: B %0d, expected %0d", tag, a, t.bresp,
                                             resp));
    if (!wr && t.rresp[0] != resp) fail($sformatf("%s at %08h: R %0d, expected %0d", tag, a,
                                                  t.rresp[0], resp));
  endtask

  task phase1();
    for (int k = 0; k < 3; k++) begin
      bit [31:0] b;
      b = bufs[k];
      if (k < 2) begin
        one(1'b0, b + 0, 8'h00, od_axi_pkg::RESP_OKAY, "read of w0/w1 (w0 corrected)");
        one(1'b0, b + 8, 8'h00, od_axi_pkg::RESP_SLVERR, "read of w2/w3 (w3 uncorrectable)");
      end else begin
        one(1'b0, b + 0, 8'h00, od_axi_pkg::RESP_OKAY, "read of ITCM line 0 (half 0 corrected)");
        one(1'b0, b + 8, 8'h00, od_axi_pkg::RESP_SLVERR,
            "read of ITCM line 1 (half 1 uncorrectable)");
      end
    end
  endtask

  task phase2();
    for (int k = 0; k < 3; k++) begin
      bit [31:0] b;
      b = bufs[k];
      if (k < 2) begin
        one(1'b1, b + 16, 8'h03, od_axi_pkg::RESP_OKAY, "partial write into w4 (corrected)");
        one(1'b1, b + 24, 8'h30, od_axi_pkg::RESP_SLVERR,
            "partial write into w7 (uncorrectable)");
        one(1'b0, b + 16, 8'h00, od_axi_pkg::RESP_OKAY, "read back of w4/w5");
        one(1'b0, b + 24, 8'h00, od_axi_pkg::RESP_SLVERR, "read back of w6/w7 (w7 unchanged)");
        one(1'b1, b + 24, 8'hF0, od_axi_pkg::RESP_OKAY, "full write of w7");
        one(1'b0, b + 24, 8'h00, od_axi_pkg::RESP_OKAY, "read back of w6/w7 after the full write");
      end else begin
        one(1'b1, b + 16, 8'h03, od_axi_pkg::RESP_OKAY, "partial write into ITCM line 2 half 0");
        one(1'b1, b + 24, 8'h06, od_axi_pkg::RESP_SLVERR,
            "partial write into ITCM line 3 half 0 (uncorrectable)");
        one(1'b0, b + 16, 8'h00, od_axi_pkg::RESP_OKAY, "read back of ITCM line 2");
        one(1'b0, b + 24, 8'h00, od_axi_pkg::RESP_SLVERR, "read back of ITCM line 3 (unchanged)");
        one(1'b1, b + 24, 8'hFF, od_axi_pkg::RESP_OKAY, "full write of ITCM line 3");
        one(1'b0, b + 24, 8'h00, od_axi_pkg::RESP_OKAY, "read back of ITCM line 3");
      end
    end
  endtask

  task phase3();
    for (int k = 1; k < 3; k++) begin
      od_env_pkg::od_axi_txn t;
      t = mk(1'b0, bufs[k], 3, 3, od_axi_pkg::BURST_INCR, "4-beat read over the buffer");
      env.axi_mst.do_txn(t);
      for (int n = 0; n < 4; n++) begin
        bit [1:0] e;
        e = (n == 1) ? od_axi_pkg::RESP_SLVERR : od_axi_pkg::RESP_OKAY;
        if (t.rresp[n] != e) fail($sformatf("4-beat read at %08h: beat %0d R %0d, expected %0d",
                                            bufs[k], n, t.rresp[n], e));
      end
    end
  endtask

  // FIXED 16-beat reads: n[k] bursts at bufs[k] (X, Y, ITCM), two ITCM to one X and one Y
  task phase_sat();
    int unsigned n[3];
    int unsigned k;
    int unsigned lim;
    n[0] = 2050;    // X: 65,600 uncorrectable code words (two per beat)
    n[1] = 2050;    // Y: the same
    n[2] = 4098;    // ITCM: 65,568 beats, one uncorrectable code word each
    lim = cfg.dut_cfg.axis_outstanding;
    k = 0;
    while ((n[0] + n[1] + n[2]) != 0 && !env.st.done) begin
      int unsigned sel;
      sel = (k % 4 == 1) ? 0 : (k % 4 == 3) ? 1 : 2;
      k++;
      if (n[sel] == 0) continue;
      while (env.axi_mst.inflight.size() >= lim && !env.st.done) @(negedge vif.clk);
      env.axi_mst.issue(mk(1'b0, bufs[sel], 15, 3, od_axi_pkg::BURST_FIXED, "saturation"));
      n[sel]--;
      @(negedge vif.clk);
    end
  endtask

  function od_env_pkg::od_axi_traffic init_profile();
    od_env_pkg::od_axi_traffic p;
    p = new(cfg.dut_cfg, "traffic across the initialization");
    p.add_wr(reg_base[0], reg_size[0]);
    p.add_rd(reg_base[0], reg_size[0]);
    p.count = 0;
    p.len_max_incr = 15;
    return p;
  endfunction

  // The Y DTCM engine started near command cycle c0 (AXI agent cycle)
  task init_started(longint unsigned c0);
    longint unsigned w;
    longint unsigned r0;
    w = longint'(cfg.dut_cfg.ydtcm_bytes) / 8;    // words per bank
    env.axi_mst.sb.init_tcm(2, c0 + w + 300, c0 + w + 300);
    fork
      begin
        while (env.axi_mst.cycle < c0 + 100 && !env.st.done) @(negedge vif.clk);
        r0 = env.axi_mst.mon.r_beats[2];
        while (env.axi_mst.cycle < c0 + w - 10 && !env.st.done) @(negedge vif.clk);
        if (!env.st.done && env.axi_mst.mon.r_beats[2] != r0) begin
          fail($sformatf({"%0d R beats of the Y DTCM between cycles %0d and %0d, while its ",
                          "initialization engine runs (started near %0d)"},
                         env.axi_mst.mon.r_beats[2] - r0, c0 + 100, c0 + w - 10, c0));
        end
        $display("[%0t] Y DTCM initialization window %0d..%0d: %0d R beats", $time, c0 + 100,
                 c0 + w - 10, env.axi_mst.mon.r_beats[2] - r0);
      end
    join_none
  endtask

  virtual task body_axi();
    od_env_pkg::od_axi_cmd c;
    bit                    ok;
    env.axi_mst.drv.b_ready_pct = 100;
    env.axi_mst.drv.r_ready_pct = 100;
    forever begin
      env.axi_mbox.next(c);
      if (c.cmd == 8'h00) return;
      case (c.cmd)
        od_env_pkg::od_axi_mbox::CMD_REGION: begin
          od_env_pkg::od_axi_cmd s;
          env.axi_mbox.expect_cmd(od_env_pkg::od_axi_mbox::CMD_SIZE, s, ok);
          if (!ok) return;
          reg_base.push_back({c.arg, 8'h00});
          reg_size.push_back({s.arg, 8'h00});
          env.axi_mst.sb.add_region({c.arg, 8'h00}, {s.arg, 8'h00});
        end
        od_env_pkg::od_axi_mbox::CMD_MODBASE: bufs.push_back({c.arg, 8'h00});
        od_env_pkg::od_axi_mbox::CMD_START: begin
          n_phase++;
          $display("[%0t] ECC phase %0d", $time, c.arg);
          case (c.arg)
            1: begin
              foreach (bufs[k]) begin
                if (k < 2) begin
                  env.axi_mst.sb.set_ue(bufs[k] + 12, 1'b1);
                  env.axi_mst.sb.set_ue(bufs[k] + 28, 1'b1);
                end else begin
                  env.axi_mst.sb.set_ue(bufs[k] + 12, 1'b1);
                  env.axi_mst.sb.set_ue(bufs[k] + 24, 1'b1);
                end
              end
              phase1();
            end
            2: phase2();
            3: phase3();
            10: begin
              env.axi_mst.sb.set_ue(bufs[2] + 4, 1'b1);
              for (int k = 0; k < 2; k++) begin
                env.axi_mst.sb.set_ue(bufs[k], 1'b1);
                env.axi_mst.sb.set_ue(bufs[k] + 4, 1'b1);
              end
              phase_sat();
            end
            20: env.axi_mst.start(init_profile());
            default: fail($sformatf("unknown phase %0d", c.arg));
          endcase
          $display("[%0t] ECC phase %0d done", $time, c.arg);
        end
        od_env_pkg::od_axi_mbox::CMD_PHASE: begin
          if (c.arg == 21) init_started(c.axi_cycle);
        end
        od_env_pkg::od_axi_mbox::CMD_STOP: begin
          env.axi_mst.stop();
          env.axi_mst.quiesce(QUIESCE_CYCLES, ok);
          if (!ok) fail("bursts did not complete after STOP");
        end
        default: ;
      endcase
    end
  endtask

  // body_axi returns at the program's end: seq_done is then set after wait_done
  virtual task body();
    load_and_start();
    if (env.st.done) return;
    fork
      body_axi();
    join_none
    env.wait_done();
    seq_done = 1'b1;
    if (n_phase == 0) fail("the program started no phase");
    finish_axi();
  endtask

endclass
