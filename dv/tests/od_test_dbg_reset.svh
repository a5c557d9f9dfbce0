// od_test_dbg_reset (+dbg_seq=reset, program dbg_reset): resets of doc/debug.rst (Resets).
//   * core reset alone while the program runs, under APB traffic (a second process reads ID,
//     STATUS, CTRL and BP_ADDR throughout): CTRL, BP_ADDR, WP_* and MEM_ADDR survive it;
//     during the reset STATUS shows IN_RESET and CORE_RESET, a GPR read and a MEM_DATA read end
//     with ERR_RESET while CTRL and BP_ADDR accesses complete without error; after it IN_RESET
//     clears, CORE_RESET stays until CLR_RESET; the program starts again from the boot address
//   * debug reset alone of a halted core (WAIT 2 released first), with a CTRL read whose access
//     phase spans the reset (handled as a new access: the reset value, no error): the core
//     resumes at DPC and runs on, the configuration is back at its reset values
//   * both resets while the core is halted at WAIT 3: the program starts again and ends at its
//     third WAIT 3 after a normal resume
class od_test_dbg_reset extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam bit [31:0] BpAddr = 32'hFFFF_FFF1;
  localparam bit [31:0] WpAddr = 32'hFFFF_FFF0;

  bit          traffic_on;
  bit          traffic_cfg;    // the traffic also checks the values of CTRL and BP_ADDR[0]
  int unsigned n_traffic;
  int unsigned n_in_reset_seen;

  function new();
    super.new("reset");
    traffic_on = 1'b0;
    traffic_cfg = 1'b1;
    n_traffic = 0;
    n_in_reset_seen = 0;
  endfunction

  task expect_reg(input bit [15:0] addr, input bit [31:0] value, input string what);
    bit [31:0] v;
    bit e;
    dbg.rd(addr, v, e);
    check(!e && v == value, $sformatf("%s: %04h reads %08h (err %0b), expected %08h", what, addr,
                                      v, e, value));
  endtask

  // Background reads that must complete without error in any reset state of the core
  task traffic();
    bit [31:0] v;
    bit e;
    while (traffic_on && !env.st.done) begin
      case ($urandom_range(3))
        0: begin
          dbg.rd(api::ID, v, e);
          check(!e, "ID read under core reset traffic");
        end
        1: begin
          dbg.rd(api::STATUS, v, e);
          check(!e, "STATUS read under core reset traffic");
          if (v[api::ST_IN_RESET]) n_in_reset_seen++;
        end
        2: begin
          dbg.rd(api::CTRL, v, e);
          check(!e && (v == 32'h2 || !traffic_cfg),
                $sformatf("CTRL read %08h (err %0b) under reset traffic", v, e));
        end
        default: begin
          dbg.rd(api::BP_BASE, v, e);
          check(!e && (v == BpAddr || !traffic_cfg),
                $sformatf("BP_ADDR[0] read %08h (err %0b) under reset traffic", v, e));
        end
      endcase
      n_traffic++;
    end
  endtask

  task configure_debug();
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit e;
    /* verilator lint_on UNUSEDSIGNAL */
    dbg.set_ctrl(1'b0, 1'b1);
    dbg.set_bp(0, BpAddr, 1'b1);
    dbg.set_wp(0, WpAddr, 32'h0, 1'b0, 1'b1);
    dbg.wr(api::MEM_ADDR, 32'h0002_0123, e);
    dbg.clr_reset();
  endtask

  task check_config_kept(input string what);
    expect_reg(api::CTRL, 32'h2, what);
    expect_reg(api::BP_BASE, BpAddr, what);
    expect_reg(api::WP_BASE, WpAddr, what);
    expect_reg(api::WP_BASE + 16'h8, 32'h2, what);
    expect_reg(api::MEM_ADDR, 32'h0002_0123, what);
  endtask

  task check_config_reset(input string what);
    expect_reg(api::CTRL, 32'h0, what);
    for (int unsigned n = 0; n < num_bp(); n++) expect_reg(api::BP_BASE + 16'(4 * n), 32'h0, what);
    for (int unsigned n = 0; n < num_wp(); n++) begin
      expect_reg(api::WP_BASE + 16'(16 * n), 32'h0, what);
      expect_reg(api::WP_BASE + 16'(16 * n + 8), 32'h0, what);
    end
    expect_reg(api::MEM_ADDR, 32'h0, what);
    expect_reg(api::MEM_CTRL, api::MEM_CTRL_RESET, what);
    expect_reg(api::ERR, 32'h0, what);
  endtask

  task core_reset_alone();
    bit [31:0] v;
    bit e;
    bit rst_done;
    wait_dbg_cycles(8);
    configure_debug();
    expect_reg(api::STATUS, 32'h0, "STATUS after CLR_RESET");
    wait_at(1);
    mb.wait_core_cycles($urandom_range(300, 20));
    traffic_on = 1'b1;
    rst_done = 1'b0;
    fork
      traffic();
      begin
        env.reset_and_restart(1200, 1'b1);
        rst_done = 1'b1;
      end
    join_none
    // while the core is held in reset
    wait_dbg_cycles(20);
    check(vif.rst_n === 1'b0, "the core reset ended before the checks");
    dbg.read_status(v, e);
    check(!e && v[api::ST_IN_RESET] && v[api::ST_CORE_RESET],
          $sformatf("STATUS %08h during a core reset (IN_RESET, CORE_RESET expected)", v));
    dbg.read_gpr(10, v, e);
    expect_err(e, api::ERR_RESET, "GPR read during a core reset");
    dbg.mem_read(cfg.dut_cfg.xdtcm_base, 2, v, e);
    expect_err(e, api::ERR_RESET, "MEM_DATA read during a core reset");
    dbg.wr(api::MEM_ADDR, 32'h0002_0123, e);
    dbg.set_bp(0, BpAddr, 1'b1);
    check(!dbg.last_err, "BP_ADDR write during a core reset");
    check_config_kept("during a core reset");
    // every check above ran while the core was held in reset (1200 core cycles)
    check(vif.rst_n === 1'b0, "the core reset ended before the last check of the reset phase");
    while (!rst_done) wait_dbg_cycles(1);
    traffic_on = 1'b0;
    wait_dbg_cycles(10);
    check(n_in_reset_seen != 0, "no STATUS read of the traffic saw IN_RESET");
    expect_reg(api::STATUS, 32'h4, "STATUS after a core reset (CORE_RESET kept)");
    check_config_kept("after a core reset");
    dbg.clr_reset();
    expect_reg(api::STATUS, 32'h0, "STATUS after CLR_RESET");
    dbg.set_ctrl(1'b0, 1'b0);
    // the second run of the program
    wait_at(1);
  endtask

  task dbg_reset_halted();
    bit [31:0] v;
    bit e;
    longint unsigned n0;
    od_env_pkg::od_apb_txn t;
    halt_at(2);
    // a7 is set: the program leaves its WAIT once the core runs
    configure_debug();
    n0 = mb.retired;
    t = new();
    t.addr = api::CTRL;
    t.write = 1'b0;
    fork
      env.apb.xfer(t);
      begin
        // into the access phase of the CTRL read, then the debug reset
        wait_dbg_cycles(3);
        env.dbg_reset(4, $urandom_range(3000, 100));
      end
    join
    check(!t.slverr && t.rdata == 32'h0, $sformatf({"CTRL read across a debug reset: %08h, ",
                                                    "PSLVERR %0b (a new access: reset value)"},
                                                   t.rdata, t.slverr));
    wait_dbg_cycles(8);
    dbg.read_status(v, e);
    check(!e && !v[api::ST_HALTED] && !v[api::ST_HALT_REQ],
          $sformatf("STATUS %08h after a debug reset of a halted core", v));
    mb.wait_core_cycles(100);
    check(mb.retired > n0, "the core does not run after a debug reset");
    check_config_reset("after a debug reset");
  endtask

  task both_resets();
    halt_at(3);
    configure_debug();
    traffic_on = 1'b1;
    traffic_cfg = 1'b0;
    fork
      traffic();
    join_none
    wait_dbg_cycles(2);
    env.reset_and_restart(40, 1'b0);
    wait_dbg_cycles(10);
    traffic_on = 1'b0;
    wait_dbg_cycles(20);
    check_config_reset("after both resets");
    // the third run
    wait_at(1);
    halt_at(2);
    resume_checked();
    halt_at(3);
    resume_checked();
  endtask

  virtual task body();
    core_reset_alone();
    dbg_reset_halted();
    both_resets();
  endtask

endclass
