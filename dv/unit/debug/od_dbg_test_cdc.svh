// od_dbg_test_cdc: the crossing round trip. Local registers complete with one wait state;
// every core-side access waits for the request and the response crossing, within the bounds
// that doc/debug.rst (Latency) derives from two synchronizer passes per direction; with the
// clocks' phase drifting, hundreds of back-to-back accesses of random kinds and idle gaps all
// return the value written last. The measured access-phase lengths are printed.
class od_dbg_test_cdc extends od_dbg_test;
  function new(od_dbg_env env);
    super.new(env);
  endfunction

  task automatic measure(logic [15:0] a, string what, int unsigned lo, int unsigned hi,
                         int unsigned n);
    logic        [31:0] d;
    int unsigned        mn;
    int unsigned        mx;
    int unsigned        sum;
    mn  = '1;
    mx  = 0;
    sum = 0;
    for (int i = 0; i < n; i++) begin
      env.apb.idle($urandom_range(3));
      env.rd(a, d, what);
      mn = (env.apb.last_cycles < mn) ? env.apb.last_cycles : mn;
      mx = (env.apb.last_cycles > mx) ? env.apb.last_cycles : mx;
      sum += env.apb.last_cycles;
    end
    od_dbg_log::note($sformatf(
                     "latency %s: access phase %0d..%0d cycles, mean %0d.%02d",
                     what,
                     mn,
                     mx,
                     sum / n,
                     (100 * sum / n) % 100
                     ));
    od_dbg_log::check((mn >= lo) && (mx <= hi), $sformatf(
                      "%s: access phase %0d..%0d outside %0d..%0d", what, mn, mx, lo, hi));
  endtask

  task automatic run();
    logic [31:0] shadow_ctrl;
    logic [31:0] shadow_bp;
    logic [31:0] shadow_gpr  [32];
    logic [31:0] d;
    env.prog_spin();
    measure(od_dbg_pkg::REG_STATUS, "STATUS (local)", 2, 2, 50);
    measure(od_dbg_pkg::REG_CTRL, "CTRL (core side, no operation)", 5, 9, 200);
    env.mem_setup(CFG.xdtcm_base + 32'h80, 2, 1'b0);
    measure(od_dbg_pkg::REG_MEM_DATA, "MEM_DATA (X DTCM, granted at once)", 6, 12, 100);
    env.halt();
    measure(od_dbg_pkg::WIN_GPR + 16'h4, "GPR (core operation)", 6, 11, 200);
    // Back-to-back mixed traffic; every read returns the last value written
    shadow_ctrl = '0;
    shadow_bp   = '0;
    for (int r = 0; r < 32; r++) shadow_gpr[r] = env.cif.gpr[r];
    for (int i = 0; i < 600; i++) begin
      int unsigned k;
      int unsigned r;
      k = $urandom_range(5);
      r = $urandom_range(31);
      if ($urandom_range(1)) env.apb.idle($urandom_range(2));
      case (k)
        0: begin
          shadow_ctrl = $urandom_range(1);
          env.wr(od_dbg_pkg::REG_CTRL, shadow_ctrl, "CTRL");
        end
        1:       env.rd_exp(od_dbg_pkg::REG_CTRL, shadow_ctrl, "CTRL");
        2: begin
          shadow_bp    = $urandom();
          shadow_bp[0] = 1'b0;
          env.wr(od_dbg_pkg::WIN_BP, shadow_bp, "BP0");
        end
        3:       env.rd_exp(od_dbg_pkg::WIN_BP, shadow_bp, "BP0");
        4: begin
          d = $urandom();
          env.wr(od_dbg_pkg::WIN_GPR + 16'(4 * r), d, "GPR");
          shadow_gpr[r] = (r == 0) ? 32'h0 : d;
        end
        default: env.rd_exp(od_dbg_pkg::WIN_GPR + 16'(4 * r), shadow_gpr[r], "GPR");
      endcase
    end
    env.wr(od_dbg_pkg::REG_CTRL, 32'h0, "CTRL off");
    env.resume();
  endtask
endclass
