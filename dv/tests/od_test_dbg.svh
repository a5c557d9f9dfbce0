// od_test_dbg: the top-level debug tests (+test=dbg). Runs the program from reset like
// od_test_program while the debug sequence named by +dbg_seq=NAME (od_test_dbg_* classes) drives
// the debug port through the APB agent. The APB checker also applies the port rule of doc/debug.rst
// (PREADY only in an access phase). The test fails when the sequence has not finished within 1000
// debug cycles of the program's end, or when the program expected more halts (its EXPECT command)
// than the sequence saw.
//   +dbg_seq=NAME          regs, err, halt, step, bp, wp, ebreak, mem, mem_starve, reset, cdc,
//                          random; loop_step, loop_halt, lb_inspect, lb_lock, lb_irq_lock, irq
//                          (loops, loop buffer and interrupts under debug); reset_cmd, fs,
//                          irq_chain, mem_force (commands in reset, FP state, handlers, forced
//                          slot); ecc (TCM words with ECC errors); reset_read, reset_trace,
//                          reset_ebreak, reset_hor, reset_cfg, reset_tcm_wr, reset_axi_rd
//                          (reset sweeps: a core reset across a memory read and a trace-window
//                          access, a debug reset across an EBREAK halt, halt on reset,
//                          configuration writes, TCM partial writes and AXI-space reads);
//                          skew, skew_trace (the first operation or trace access after each
//                          reset with one synchronizer bit late, +sync_skew=NAME);
//                          ic_inspect (instruction-cache tag and
//                          data inspection without a state change); trace_local (the trace
//                          window under core-local accesses in every cycle); reset_mix,
//                          reset_mix_trc (core and debug resets of every kind at swept phases
//                          under continuous debug or trace-window traffic)
//   +apb_idle=MIN:RAND     idle cycles between transfers (default 0:3)
class od_test_dbg extends od_test_base;

  od_test_dbg_seq seq;

  function new(od_env_pkg::od_tb_cfg c, virtual od_tb_if v, od_env_pkg::od_backdoor b);
    super.new(c, v, b);
  endfunction

  static function od_test_dbg_seq create_seq(string name);
    case (name)
      "regs": begin
        od_test_dbg_regs s;
        s = new();
        return s;
      end
      "err": begin
        od_test_dbg_err s;
        s = new();
        return s;
      end
      "halt": begin
        od_test_dbg_halt s;
        s = new();
        return s;
      end
      "step": begin
        od_test_dbg_step s;
        s = new();
        return s;
      end
      "bp": begin
        od_test_dbg_bp s;
        s = new();
        return s;
      end
      "wp": begin
        od_test_dbg_wp s;
        s = new();
        return s;
      end
      "ebreak": begin
        od_test_dbg_ebreak s;
        s = new();
        return s;
      end
      "ecc": begin
        od_test_dbg_ecc s;
        s = new();
        return s;
      end
      "ic_inspect": begin
        od_test_dbg_ic_inspect s;
        s = new();
        return s;
      end
      "mem": begin
        od_test_dbg_mem s;
        s = new();
        return s;
      end
      "mem_starve": begin
        od_test_dbg_mem_starve s;
        s = new();
        return s;
      end
      "reset": begin
        od_test_dbg_reset s;
        s = new();
        return s;
      end
      "cdc": begin
        od_test_dbg_cdc s;
        s = new();
        return s;
      end
      "random": begin
        od_test_dbg_random s;
        s = new();
        return s;
      end
      "loop_step": begin
        od_test_dbg_loop_step s;
        s = new();
        return s;
      end
      "loop_halt": begin
        od_test_dbg_loop_halt s;
        s = new();
        return s;
      end
      "lb_inspect": begin
        od_test_dbg_loop_lb_inspect s;
        s = new();
        return s;
      end
      "lb_lock": begin
        od_test_dbg_lb_lock s;
        s = new();
        return s;
      end
      "lb_irq_lock": begin
        od_test_dbg_lb_irq_lock s;
        s = new();
        return s;
      end
      "irq": begin
        od_test_dbg_irq s;
        s = new();
        return s;
      end
      "reset_cmd": begin
        od_test_dbg_reset_cmd s;
        s = new();
        return s;
      end
      "fs": begin
        od_test_dbg_fs s;
        s = new();
        return s;
      end
      "irq_chain": begin
        od_test_dbg_irq_chain s;
        s = new();
        return s;
      end
      "mem_force": begin
        od_test_dbg_mem_force s;
        s = new();
        return s;
      end
      "reset_read": begin
        od_test_dbg_reset_read s;
        s = new();
        return s;
      end
      "reset_trace": begin
        od_test_dbg_reset_trace s;
        s = new();
        return s;
      end
      "reset_ebreak": begin
        od_test_dbg_reset_ebreak s;
        s = new();
        return s;
      end
      "reset_hor": begin
        od_test_dbg_reset_hor s;
        s = new();
        return s;
      end
      "reset_cfg": begin
        od_test_dbg_reset_cfg s;
        s = new();
        return s;
      end
      "reset_tcm_wr": begin
        od_test_dbg_reset_tcm_wr s;
        s = new();
        return s;
      end
      "reset_axi_rd": begin
        od_test_dbg_reset_axi_rd s;
        s = new();
        return s;
      end
      "skew": begin
        od_test_dbg_skew s;
        s = new();
        return s;
      end
      "skew_trace": begin
        od_test_dbg_skew_trace s;
        s = new();
        return s;
      end
      "trace_local": begin
        od_test_dbg_trace_local s;
        s = new();
        return s;
      end
      "reset_mix": begin
        od_test_dbg_reset_mix s;
        s = new();
        return s;
      end
      "reset_mix_trc": begin
        od_test_dbg_reset_mix_trc s;
        s = new();
        return s;
      end
      default: return null;
    endcase
  endfunction

  virtual task body();
    string name;
    string s;
    int unsigned imin;
    int unsigned irand;
    if (!$value$plusargs("dbg_seq=%s", name)) begin
      env.st.fail("test", "no +dbg_seq=NAME given");
      return;
    end
    seq = create_seq(name);
    if (seq == null) begin
      env.st.fail("test", {"unknown debug sequence ", name});
      return;
    end
    seq.bind_env(env, vif);
    env.apb.chk.strict = 1'b1;
    if ($value$plusargs("apb_idle=%s", s)) begin
      if ($sscanf(s, "%d:%d", imin, irand) == 2) begin
        env.apb.idle_cycles = imin;
        env.apb.idle_rand = irand;
      end else begin
        env.st.fail("test", {"bad +apb_idle=", s});
        return;
      end
    end
    seq.configure();
    load_and_start();
    fork
      seq.run();
    join_none
    env.wait_done();
    // the last resume may let the program end before the sequence's own last checks return
    for (int i = 0; i < 1000 && !seq.finished; i++) @(posedge env.apb.vif.clk);
    if (!seq.finished) env.st.fail("test", {"debug sequence ", name, " did not finish"});
    if (env.dbg_mbox.expect_halts > seq.halt_count) begin
      env.st.fail("test", $sformatf("the program expected %0d halts, the sequence saw %0d",
                                    env.dbg_mbox.expect_halts, seq.halt_count));
    end
  endtask

endclass
