// od_dbg_test_reset: a reset of one side must not hang the other (doc/debug.rst, Resets).
// Core reset alone: an access that waits for a TCM grant or a BIU response ends with
// ERR_RESET, breakpoints, watchpoints and CTRL are kept, a halted core comes out of reset
// running, STATUS.CORE_RESET is set. Debug reset alone: a halted core is released and runs on,
// the configuration returns to its reset values, an APB transfer in progress completes after
// the reset. Then random resets of either side under random traffic: every transfer completes
// and the unit works normally afterwards.
class od_dbg_test_reset extends od_dbg_test;
  function new(od_dbg_env env);
    super.new(env);
  endfunction

  // A transfer whose result is not checked; only its completion matters (the BFM flags a hang)
  task automatic any_xfer(bit write, logic [15:0] a, logic [31:0] d);
    logic [31:0] rd;
    bit          err;
    env.apb.xfer(write, a, d, 4'hF, rd, err);
  endtask

  task automatic traffic(int unsigned n);
    for (int i = 0; i < n; i++) begin
      case ($urandom_range(
          7
      ))
        0:       any_xfer(1'b1, od_dbg_pkg::REG_CMD, 32'h1);
        1:       any_xfer(1'b1, od_dbg_pkg::REG_CMD, 32'h2);
        2:       any_xfer(1'b0, od_dbg_pkg::WIN_GPR + 16'(4 * $urandom_range(31)), '0);
        3:       any_xfer(1'b1, od_dbg_pkg::WIN_GPR + 16'(4 * $urandom_range(31)), $urandom());
        4: begin
          any_xfer(1'b1, od_dbg_pkg::REG_MEM_ADDR, CFG.xdtcm_base + ($urandom() & 32'hFC));
          any_xfer($urandom_range(1), od_dbg_pkg::REG_MEM_DATA, $urandom());
        end
        5: begin
          any_xfer(1'b1, od_dbg_pkg::REG_MEM_ADDR, 32'h8000_0000 + ($urandom() & 32'hFC));
          any_xfer($urandom_range(1), od_dbg_pkg::REG_MEM_DATA, $urandom());
        end
        6:       any_xfer(1'b0, od_dbg_pkg::REG_STATUS, '0);
        default: any_xfer(1'b1, od_dbg_pkg::REG_CMD, 32'h4);
      endcase
    end
  endtask

  // After a reset: the unit answers normally and run control works
  task automatic sane(string what);
    env.wr(od_dbg_pkg::REG_CTRL, 32'h0, what);
    env.rd_exp(od_dbg_pkg::REG_CTRL, 32'h0, what);
    env.halt({what, ": halt"});
    env.resume({what, ": resume"});
    env.cmd(od_dbg_pkg::CMD_CLR_RESET, what);
  endtask

  task automatic run();
    logic        [31:0] rd;
    bit                 err;
    int unsigned        n0;
    env.prog_spin();
    env.cif.p_hold = 20;
    // Core reset while a memory read waits for a grant that never comes
    env.wr(od_dbg_pkg::WIN_BP, (PROG_BASE + 32'h3000) | 32'h1, "BP0");
    env.wr(od_dbg_pkg::REG_CTRL, 32'h0, "CTRL");
    env.cmd(od_dbg_pkg::CMD_CLR_RESET, "clear the reset flag");
    env.cif.p_gnt = 0;
    env.mem_setup(CFG.xdtcm_base + 32'h10, 2, 1'b0);
    fork
      env.apb.read(od_dbg_pkg::REG_MEM_DATA, rd, err);
      begin
        env.dbg_cycles(60);
        env.reset_core(40);
      end
    join
    od_dbg_log::check(err, "TCM read across a core reset ends with PSLVERR");
    env.rd_exp(od_dbg_pkg::REG_ERR, 32'(od_dbg_pkg::ERR_RESET), "ERR_RESET");
    env.wr(od_dbg_pkg::REG_ERR, '0, "clear ERR");
    env.cif.p_gnt = 100;
    env.rd_exp(od_dbg_pkg::WIN_BP, (PROG_BASE + 32'h3000) | 32'h1, "BP0 kept across core reset");
    env.rd_exp(od_dbg_pkg::REG_STATUS, 32'h4, "reset flag after the core reset");
    // Core reset while a BIU read waits for its response
    env.cif.biu_lat_min = 400;
    env.cif.biu_lat_max = 400;
    env.mem_setup(32'h8000_0100, 2, 1'b0);
    fork
      env.apb.read(od_dbg_pkg::REG_MEM_DATA, rd, err);
      begin
        env.dbg_cycles(20);
        env.reset_core(10);
      end
    join
    env.cif.biu_lat_min = 1;
    env.cif.biu_lat_max = 4;
    env.core_cycles(50);
    od_dbg_log::check(err, "BIU read across a core reset ends with PSLVERR");
    env.wr(od_dbg_pkg::REG_ERR, '0, "clear ERR");
    // Core reset of a halted core: it comes out of reset running (no halt on reset)
    env.halt();
    env.reset_core(15);
    n0 = env.commits();
    env.core_cycles(200);
    env.rd_exp(od_dbg_pkg::REG_STATUS, 32'h4, "running after the core reset");
    od_dbg_log::check(env.commits() > n0, "the core runs after its reset");
    sane("after core resets");
    // Debug reset of a halted core: the core is released; configuration back to reset values
    env.wr(od_dbg_pkg::REG_CTRL, 32'h1, "CTRL");
    env.halt();
    n0 = env.commits();
    env.reset_dbg(5);
    env.core_cycles(200);
    od_dbg_log::check(env.commits() > n0, "a debug reset releases the halted core");
    env.rd_exp(od_dbg_pkg::REG_STATUS, 32'h0, "STATUS after the debug reset");
    env.rd_exp(od_dbg_pkg::WIN_BP, 32'h0, "BP0 reset by the debug reset");
    env.rd_exp(od_dbg_pkg::REG_CTRL, 32'h0, "CTRL reset by the debug reset");
    // Debug reset during transfers in progress: they complete after the reset
    env.cif.p_gnt = 5;
    env.mem_setup(CFG.ydtcm_base + 32'h40, 2, 1'b0);
    fork
      env.apb.read(od_dbg_pkg::REG_MEM_DATA, rd, err);
      begin
        env.dbg_cycles(7);
        env.reset_dbg(3);
      end
    join
    env.cif.p_gnt = 100;
    sane("after a debug reset during a transfer");
    // Random resets of either side under random traffic
    env.cif.p_gnt       = 60;
    env.cif.p_biu_gnt   = 60;
    env.cif.biu_lat_max = 20;
    for (int i = 0; i < 24; i++) begin
      fork
        traffic(12);
        begin
          env.dbg_cycles($urandom_range(150));
          case ($urandom_range(
              2
          ))
            0: env.reset_core($urandom_range(1, 30));
            1: env.reset_dbg($urandom_range(1, 6));
            default: begin
              fork
                env.reset_core($urandom_range(1, 30));
                env.reset_dbg($urandom_range(1, 6));
              join
            end
          endcase
        end
      join
      env.wr(od_dbg_pkg::REG_ERR, '0, "clear ERR");
      sane($sformatf("random reset %0d", i));
    end
    env.cif.p_gnt       = 100;
    env.cif.p_biu_gnt   = 100;
    env.cif.biu_lat_max = 4;
    od_dbg_log::check(!env.apb.hung, "no transfer hung");
  endtask
endclass
