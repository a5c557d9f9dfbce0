// od_test_dbg_cdc (+dbg_seq=cdc, program dbg_cdc): round-trip latency of the debug port against
// doc/debug.rst (Accesses and latency), in debug cycles of the access phase with its completing
// cycle (od_apb_txn::latency):
//   local register (ID, STATUS, ERR, MEM_ADDR, MEM_CTRL)   exactly 2 (one wait state)
//   core-side debug register (CTRL, BP_ADDR, WP_*)          5 to 9
//   GPR of a halted core                                     6 to 11
//   memory read, X DTCM granted at once                      6 to 12
// The upper bounds are the page's test-bench bounds at 10 ns. For another debug period Td the
// page's description of the round trip gives the split: 6 debug cycles on the APB side plus one
// for its response synchronizer, the rest in core cycles (Tc = 2.5 ns): 8, 16 and 20 core cycles
// for the three kinds, which reproduces 9, 11 and 12 at 10 ns. The upper bound is then
// 7 + ceil(C * Tc / Td); the lower bound is 5 (the page's figure at 10 ns: 5, 6, 6).
// Then 600 back-to-back accesses (no idle cycle between transfers: the next setup phase follows
// the completing cycle) of random kinds on a halted core: local, core-side registers, GPRs and X
// DTCM words, every read returning the value written last and every latency within its bounds.
class od_test_dbg_cdc extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  typedef enum int {
    K_LOCAL,
    K_DBGREG,
    K_GPR,
    K_MEM
  } kind_e;

  localparam int unsigned TcorePs = 2500;
  localparam int unsigned NumB2B = 600;

  longint unsigned dbg_period_ps;
  int unsigned     lo_b[4];
  int unsigned     hi_b[4];
  int unsigned     n_kind[4];
  int unsigned     max_kind[4];
  int unsigned     min_kind[4];
  bit [31:0]       buf_base;

  function new();
    super.new("cdc");
    foreach (n_kind[k]) begin
      n_kind[k] = 0;
      max_kind[k] = 0;
      min_kind[k] = 1000;
    end
  endfunction

  static function int unsigned ceil_div(longint unsigned a, longint unsigned b);
    return int'((a + b - 1) / b);
  endfunction

  virtual function void configure();
    int unsigned c[4] = '{0, 8, 16, 20};
    dbg_period_ps = 10000;
    void'($value$plusargs("dbg_period_ps=%d", dbg_period_ps));
    lo_b[K_LOCAL] = 2;
    hi_b[K_LOCAL] = 2;
    for (int k = 1; k < 4; k++) begin
      hi_b[k] = 7 + ceil_div(longint'(c[k]) * TcorePs, dbg_period_ps);
      lo_b[k] = (dbg_period_ps == 10000 && k != K_DBGREG) ? 6 : 5;
    end
    $display({"cdc: debug period %0d ps; bounds local %0d..%0d, debug register %0d..%0d, ",
              "GPR %0d..%0d, memory %0d..%0d"},
             dbg_period_ps, lo_b[0], hi_b[0], lo_b[1], hi_b[1], lo_b[2], hi_b[2], lo_b[3],
             hi_b[3]);
  endfunction

  // an output of the call that this test does not need (or read for the predictor)
  /* verilator lint_off UNUSEDSIGNAL */
  function void measure(kind_e k, string what);
  /* verilator lint_on UNUSEDSIGNAL */
    int unsigned l;
    string names[4] = '{"local", "debug register", "GPR", "memory"};
    l = int'(env.apb.last.latency());
    n_kind[k]++;
    if (l > max_kind[k]) max_kind[k] = l;
    if (l < min_kind[k]) min_kind[k] = l;
    check(l >= lo_b[k] && l <= hi_b[k], $sformatf("%s (%s): %0d debug cycles, bounds %0d..%0d",
                                                  what, names[k], l, lo_b[k], hi_b[k]));
  endfunction

  task rd_k(input kind_e k, input bit [15:0] addr, output bit [31:0] v, input string what);
    bit e;
    dbg.rd(addr, v, e);
    expect_ok(e, what);
    measure(k, what);
  endtask

  task wr_k(input kind_e k, input bit [15:0] addr, input bit [31:0] v, input string what);
    bit e;
    dbg.wr(addr, v, e);
    expect_ok(e, what);
    measure(k, what);
  endtask

  task single_latencies(input bit halted);
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] v;
    bit e;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int i = 0; i < 8; i++) begin
      rd_k(K_LOCAL, api::STATUS, v, "STATUS read");
      rd_k(K_LOCAL, api::ID, v, "ID read");
      wr_k(K_LOCAL, api::MEM_ADDR, buf_base, "MEM_ADDR write");
      rd_k(K_LOCAL, api::MEM_CTRL, v, "MEM_CTRL read");
      wr_k(K_DBGREG, api::CTRL, 32'h0, "CTRL write");
      rd_k(K_DBGREG, api::CTRL, v, "CTRL read");
      rd_k(K_DBGREG, api::BP_BASE, v, "BP_ADDR read");
      wr_k(K_DBGREG, api::WP_BASE + 16'h4, 32'h0, "WP_MASK write");
      rd_k(K_MEM, api::MEM_DATA, v, "MEM_DATA read");
      if (halted) begin
        rd_k(K_GPR, api::GPR_BASE + 16'(4 * (5 + i)), v, "GPR read");
      end
      wait_dbg_cycles($urandom_range(7, 0));
    end
  endtask

  task back_to_back();
    bit [31:0] ctrl_v;
    bit [31:0] bp_v[4];
    bit [31:0] wpm_v;
    bit [31:0] maddr_v;
    bit [31:0] gpr_v[4];
    bit [31:0] mem_v[16];
    bit [31:0] v;
    longint unsigned prev_end;
    int unsigned n_gap0;
    bit e;
    // known start values
    ctrl_v = 0;
    dbg.wr(api::CTRL, ctrl_v, e);
    for (int n = 0; n < 4; n++) begin
      bp_v[n] = 0;
      if (n < num_bp()) dbg.wr(api::BP_BASE + 16'(4 * n), 32'h0, e);
    end
    wpm_v = 0;
    dbg.wr(api::WP_BASE + 16'h4, 0, e);
    for (int n = 0; n < 4; n++) begin
      gpr_v[n] = $urandom;
      dbg.write_gpr(18 + n, gpr_v[n], e);
    end
    dbg.mem_setup(buf_base, 2, 1'b0, e);
    for (int n = 0; n < 16; n++) begin
      mem_v[n] = $urandom;
      dbg.wr(api::MEM_ADDR, buf_base + 32'(4 * n), e);
      dbg.wr(api::MEM_DATA, mem_v[n], e);
    end
    maddr_v = buf_base;
    dbg.wr(api::MEM_ADDR, maddr_v, e);
    env.apb.idle_cycles = 0;
    env.apb.idle_rand = 0;
    prev_end = 0;
    n_gap0 = 0;
    for (int i = 0; i < NumB2B && !env.st.done; i++) begin
      int unsigned op;
      op = $urandom_range(11);
      case (op)
        0: begin
          rd_k(K_LOCAL, api::ID, v, "ID read");
          check(v[31:24] == api::ID_MAGIC, $sformatf("ID %08h", v));
        end
        1: begin
          rd_k(K_LOCAL, api::STATUS, v, "STATUS read");
          check(v[1:0] == 2'b11, $sformatf("STATUS %08h of a halted core", v));
        end
        2: begin
          ctrl_v = {30'h0, 2'($urandom)};
          wr_k(K_DBGREG, api::CTRL, ctrl_v, "CTRL write");
        end
        3: begin
          rd_k(K_DBGREG, api::CTRL, v, "CTRL read");
          check(v == ctrl_v, $sformatf("CTRL %08h, written %08h", v, ctrl_v));
        end
        4: begin
          int unsigned n;
          n = $urandom_range(num_bp() - 1);
          bp_v[n] = {$urandom} & 32'hFFFF_FFFE;
          wr_k(K_DBGREG, api::BP_BASE + 16'(4 * n), bp_v[n], "BP_ADDR write");
        end
        5: begin
          int unsigned n;
          n = $urandom_range(num_bp() - 1);
          rd_k(K_DBGREG, api::BP_BASE + 16'(4 * n), v, "BP_ADDR read");
          check(v == bp_v[n], $sformatf("BP_ADDR[%0d] %08h, written %08h", n, v, bp_v[n]));
        end
        6: begin
          wpm_v = $urandom;
          wr_k(K_DBGREG, api::WP_BASE + 16'h4, wpm_v, "WP_MASK write");
        end
        7: begin
          rd_k(K_DBGREG, api::WP_BASE + 16'h4, v, "WP_MASK read");
          check(v == wpm_v, $sformatf("WP_MASK %08h, written %08h", v, wpm_v));
        end
        8: begin
          int unsigned n;
          n = $urandom_range(3);
          if ($urandom_range(1) == 1) begin
            gpr_v[n] = $urandom;
            wr_k(K_GPR, api::GPR_BASE + 16'(4 * (18 + n)), gpr_v[n], "GPR write");
          end else begin
            rd_k(K_GPR, api::GPR_BASE + 16'(4 * (18 + n)), v, "GPR read");
            check(v == gpr_v[n], $sformatf("x%0d %08h, written %08h", 18 + n, v, gpr_v[n]));
          end
        end
        9: begin
          maddr_v = buf_base + 32'(4 * $urandom_range(15));
          wr_k(K_LOCAL, api::MEM_ADDR, maddr_v, "MEM_ADDR write");
        end
        10: begin
          // an output of the call that this test does not need (or read for the predictor)
          /* verilator lint_off UNUSEDSIGNAL */
          int unsigned n;
          /* verilator lint_on UNUSEDSIGNAL */
          n = (maddr_v - buf_base) / 4;
          rd_k(K_MEM, api::MEM_DATA, v, "MEM_DATA read");
          check(v == mem_v[n], $sformatf("X DTCM %08h = %08h, written %08h", maddr_v, v,
                                         mem_v[n]));
        end
        default: begin
          // an output of the call that this test does not need (or read for the predictor)
          /* verilator lint_off UNUSEDSIGNAL */
          int unsigned n;
          /* verilator lint_on UNUSEDSIGNAL */
          n = (maddr_v - buf_base) / 4;
          mem_v[n] = $urandom;
          dbg.wr(api::MEM_DATA, mem_v[n], e);
          expect_ok(e, "MEM_DATA write");
        end
      endcase
      if (i > 0 && env.apb.last.t_start == prev_end + 1) n_gap0++;
      prev_end = env.apb.last.t_end;
    end
    check(n_gap0 + 1 >= NumB2B,
          $sformatf("only %0d of %0d transfers followed the previous one at once",
                                          n_gap0, NumB2B - 1));
    env.apb.idle_rand = 3;
    for (int n = 0; n < num_bp(); n++) dbg.set_bp(n, 32'h0, 1'b0);
    dbg.set_ctrl(1'b0, 1'b0);
  endtask

  virtual task body();
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] dpc;
    /* verilator lint_on UNUSEDSIGNAL */
    bit e;
    wait_at(1);
    // running (the program spins in WAIT 1): a6 is not readable yet; the memory reads go to the
    // start of X DTCM (the tohost word: never written before the end)
    buf_base = cfg.dut_cfg.xdtcm_base;
    single_latencies(1'b0);
    halt_and_wait(dpc);
    dbg.read_gpr(16, buf_base, e);
    expect_ok(e, "a6 read");
    single_latencies(1'b1);
    back_to_back();
    release_wait();
    resume_checked();
    halt_at(2);
    resume_checked();
    $display({"CDC %s %s period %0d ps: local %0d..%0d (%0d), debug register %0d..%0d (%0d), ",
              "GPR %0d..%0d (%0d), memory %0d..%0d (%0d)"},
             cfg.test_name, cfg.cfg_name, dbg_period_ps, min_kind[0], max_kind[0], n_kind[0],
             min_kind[1], max_kind[1], n_kind[1], min_kind[2], max_kind[2], n_kind[2],
             min_kind[3], max_kind[3], n_kind[3]);
  endtask

endclass
