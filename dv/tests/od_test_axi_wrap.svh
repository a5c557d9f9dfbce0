// od_test_axi_wrap: the corner case "a dual X/Y load and an AXI burst hitting one bank in the
// cycle a modulo pointer wraps" with the program axi_wrap_corner.S. For each modulo walk the
// program announces (MODBASE, MODCFG) the bank probe is told the Y buffer, length and step;
// for each run (PHASE c, k) the agent stops its bursts, waits k cycles and starts short bursts
// of every type into the reserved Y region again (writes and reads, 32- and 64-bit beats, so
// both banks are requested), all checked by the scoreboard; the dual loads are checked by the
// reference model and the program's sum. The probe counts the wrap cycles in which the slave
// requests the bank of the wrapping access, and those in which a forced cycle held the
// wrapping dual load. The test fails unless every walk had such a collision, in at least one
// run, and the single-bank walk (configuration 2) also had a forced cycle at a wrap.
class od_test_axi_wrap extends od_test_axi_base;

  localparam int NCFG = 4;

  longint unsigned same[NCFG];
  longint unsigned forced[NCFG];
  longint unsigned wraps_n[NCFG];
  int unsigned     phases_hit[NCFG];
  int unsigned     phases_run[NCFG];
  int              cur_cfg;

  function new(od_env_pkg::od_tb_cfg c, virtual od_tb_if v, od_env_pkg::od_backdoor b);
    super.new(c, v, b);
    for (int i = 0; i < NCFG; i++) begin
      same[i] = 0;
      forced[i] = 0;
      wraps_n[i] = 0;
      phases_hit[i] = 0;
      phases_run[i] = 0;
    end
    cur_cfg = -1;
  endfunction

  function od_env_pkg::od_axi_traffic bursts();
    od_env_pkg::od_axi_traffic p;
    p = new(cfg.dut_cfg, "wrap bursts");
    p.add_wr(reg_base[0], reg_size[0]);
    p.add_rd(reg_base[0], reg_size[0]);
    p.size_min = 2;
    p.size_max = 3;
    p.len_max_incr = 3;
    p.len_max_fixed = 3;
    p.pct_full_strb = 80;
    p.pct_unaligned = 0;
    p.a_delay_max = 1;
    p.w_delay_max = 0;
    p.b_ready_pct = 90;
    p.r_ready_pct = 90;
    p.max_inflight = 4;
    p.id_mode = 1;      // one ID
    return p;
  endfunction

  // The probe's counts of the run that just ended go to its configuration
  function void close_phase();
    if (cur_cfg < 0) return;
    same[cur_cfg] += env.axi_probe.n_wrap_same;
    forced[cur_cfg] += env.axi_probe.n_wrap_forced;
    wraps_n[cur_cfg] += env.axi_probe.n_wrap;
    if (env.axi_probe.n_wrap_same != 0) phases_hit[cur_cfg]++;
    phases_run[cur_cfg]++;
    env.axi_probe.clear();
    env.axi_probe.mod_on = 1'b0;
  endfunction

  virtual task body_axi();
    bit                    ok;
    od_env_pkg::od_axi_cmd c;
    bit [31:0]             mbase;
    get_regions(1, ok);
    if (!ok) return;
    mbase = 0;
    forever begin
      env.axi_mbox.next(c);
      if (c.cmd == 8'h00) return;
      case (c.cmd)
        od_env_pkg::od_axi_mbox::CMD_MODBASE: mbase = {c.arg, 8'h00};
        od_env_pkg::od_axi_mbox::CMD_MODCFG: begin
          int unsigned len;
          int          step;
          close_phase();
          cur_cfg = -1;
          len = 32'(c.arg[23:12]);
          step = int'(signed'(c.arg[11:0]));
          env.axi_probe.set_modulo(mbase - cfg.dut_cfg.ydtcm_base, len, step);
          // counted from the first run on (the program's scalar reference walk comes first)
          env.axi_probe.mod_on = 1'b0;
          $display("[%0t] modulo walk: Y base %08h, %0d bytes, step %0d", $time, mbase, len,
                   step);
        end
        od_env_pkg::od_axi_mbox::CMD_PHASE: begin
          int unsigned cf;
          int unsigned k;
          close_phase();
          cf = 32'(c.arg[15:8]);
          k = 32'(c.arg[7:0]);
          if (cf >= NCFG) begin
            env.st.fail("test", $sformatf("unknown configuration %0d", cf));
            return;
          end
          cur_cfg = cf;
          env.axi_probe.mod_on = 1'b1;
          env.axi_mst.stop();
          repeat (k) @(negedge vif.clk);
          env.axi_mst.start(bursts());
        end
        od_env_pkg::od_axi_mbox::CMD_STOP: begin
          close_phase();
          env.axi_mst.stop();
          for (int i = 0; i < NCFG; i++) begin
            $display("%s", $sformatf({"modulo walk %0d: %0d runs, %0d wrap cycles, %0d with ",
                                      "the slave on the same bank (in %0d runs), %0d with a ",
                                      "forced cycle before"}, i, phases_run[i], wraps_n[i],
                                     same[i], phases_hit[i], forced[i]));
            if (phases_run[i] == 0 || same[i] == 0) begin
              env.st.fail("test", $sformatf("walk %0d: no wrap cycle met a slave request", i));
            end
          end
          if (forced[2] == 0) begin
            env.st.fail("test", "walk 2: no forced cycle held a wrapping dual load");
          end
          return;
        end
        default: begin
          env.st.fail("test", $sformatf("unexpected program command %02h", c.cmd));
          return;
        end
      endcase
    end
  endtask

endclass
