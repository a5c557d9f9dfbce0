// od_test_dbg_reset_cfg (+dbg_seq=reset_cfg, program dbg_reset_sweep): a debug reset alone
// (dbg_rst_ni, three debug cycles, the core running and never reset) swept over configuration
// writes (doc/debug.rst, Resets: a configuration write is decided in the cycle in which
// od_dbg_exec decides the request and performed at the end of the next cycle; a debug reset
// cancels a decided write or lets it complete, never writes a word that no request wrote, and
// the configuration returns to its reset values two to three core cycles after the debug reset
// asserts; the configuration drives signals that the running core samples, which a debug reset
// alone must not change between clock edges). The registers: CTRL with EBREAK_HALT, without and
// with HALT_ON_RESET; BP_ADDR[n]; WP_ADDR[n], WP_MASK[n] and WP_CTRL[n] (n in turn over the
// configuration's breakpoints and watchpoints). Each phase:
//   * every configuration register is written with a value A (breakpoints and watchpoints on
//     addresses that the program never fetches or accesses), the swept register last, after four
//     idle debug cycles: that write is the reference. Its write enable (od_dbg_exec's flop, the
//     od_tb_if probe) rises at the edge E after which it performs the write, and the register as
//     od_dbg_run and od_core take it must change to A at the next edge, E + 1 cycle
//   * after four more idle debug cycles the swept register is written with a value B, and the
//     debug reset asserts j core cycles after its expected edge E (the same delay from the setup
//     phase as the reference write), plus 0.3 + 0.55 k ns (k = 0 .. 3, never at an edge), for
//     j = -3 .. 2: before the decision, in the decision cycle (j = -1), in the cycle in which
//     the write is performed (j = 0, the write enable high at the reset) and after it; and, in
//     four more phases per register, one core cycle plus 0.3 + 0.55 k ns after the transfer has
//     completed (PREADY)
// Checked in every phase: od_dbg_rdc_checker (every test) fails when the write enable or any
// configuration output as the core takes it changes between core clock edges; the configuration
// as the core takes it holds A (the swept register A or B: cancelled or completed, whole) until
// one clock edge, the second or third after the reset asserts, at which all of it is 0; after
// that no register other than the swept one changes, and the swept one is 0 or B; the transfer
// completes without PSLVERR; a read of every configuration register gives its reset value 0,
// except the swept register when its transfer had not completed at the reset: the port handles
// an access phase that continues across the reset as a new access after it (Resets), so the
// write is performed again and it reads B; the core runs on (STATUS neither HALTED nor HALT_REQ,
// instructions retire after the reset; the scoreboard compares every one with the model); a new
// write of the swept register (value C) reads back. The sweep must, for every register, put the
// reset in the decision cycle and inside the cycle in which the write is performed at least
// once. The program ends normally afterwards.
class od_test_dbg_reset_cfg extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  typedef enum int unsigned {
    K_CTRL_EBH,
    K_CTRL_HOR,
    K_BP,
    K_WP_ADDR,
    K_WP_MASK,
    K_WP_CTRL
  } kind_e;
  localparam int unsigned NumKinds = 6;

  localparam int JFirst = -3;                    // core cycles from the write-enable edge
  localparam int JLast = 2;
  localparam int unsigned NumOffsets = 4;
  localparam int unsigned NumDonePhases = 4;     // phases after the transfer's completion
  localparam int unsigned IdleDbgCycles = 4;     // before the reference and the swept write
  localparam int unsigned ResetDbgCycles = 3;
  localparam int unsigned AnswerLimit = 2000;    // core cycles after the release
  localparam int unsigned ClearWatch = 8;        // edges after the assertion to find the clear
  localparam realtime SettlePs = 20ps;           // sampling point after a rising core clock edge
  localparam int unsigned MaxBp = 4;             // od_tb_if probe layout
  localparam int unsigned MaxWp = 2;

  // The configuration as the core takes it (od_tb_if probes)
  typedef struct packed {
    logic [1:0]             ctrl;   // {EBREAK_HALT, HALT_ON_RESET}
    logic [MaxBp-1:0][31:0] bp;
    logic [MaxWp-1:0][31:0] wpa;
    logic [MaxWp-1:0][31:0] wpm;
    logic [MaxWp-1:0][1:0]  wpc;
  } cfg_img_t;

  realtime         tc;              // core clock period
  realtime         t_setup;         // last APB setup phase (rising debug clock edge)
  longint unsigned n_setup;
  realtime         t_wr;            // last rise of the configuration write enable
  longint unsigned n_wr;
  realtime         t_img;           // last change of the configuration as the core takes it
  realtime         t_smp;           // last sampling strobe of the APB agent
  realtime         lat;             // setup phase to write-enable edge, of the reference write
  realtime         lat_min;
  realtime         lat_max;
  int unsigned     n_phases;
  int unsigned     n_redone;        // transfers not complete at the reset (performed again)
  int unsigned     n_dec[NumKinds];     // resets in the decision cycle
  int unsigned     n_perf[NumKinds];    // resets in the cycle in which the write is performed
  int unsigned     n_cancel[NumKinds];  // ... the write cancelled
  int unsigned     n_compl[NumKinds];   // ... the write completed
  int unsigned     n_calib_bad;     // phases whose write enable did not rise at the expected edge
  int unsigned     n_bad;
  string           first_bad;

  function new();
    super.new("reset_cfg");
    tc = 0;
    t_setup = 0;
    n_setup = 0;
    t_wr = 0;
    n_wr = 0;
    t_img = 0;
    t_smp = 0;
    lat = 0;
    lat_min = 0;
    lat_max = 0;
    n_phases = 0;
    n_redone = 0;
    n_calib_bad = 0;
    n_bad = 0;
    first_bad = "";
    foreach (n_dec[i]) begin
      n_dec[i] = 0;
      n_perf[i] = 0;
      n_cancel[i] = 0;
      n_compl[i] = 0;
    end
  endfunction

  static function string kind_name(kind_e k);
    case (k)
      K_CTRL_EBH: return "CTRL (EBREAK_HALT)";
      K_CTRL_HOR: return "CTRL (EBREAK_HALT, HALT_ON_RESET)";
      K_BP: return "BP_ADDR";
      K_WP_ADDR: return "WP_ADDR";
      K_WP_MASK: return "WP_MASK";
      default: return "WP_CTRL";
    endcase
  endfunction

  static function bit is_ctrl(kind_e k);
    return k == K_CTRL_EBH || k == K_CTRL_HOR;
  endfunction

  static function int unsigned offset_ps(int unsigned k);
    return 300 + 550 * (k % NumOffsets);
  endfunction

  // register offset of the page (Register map)
  static function bit [15:0] reg_addr(kind_e k, int unsigned n);
    case (k)
      K_CTRL_EBH, K_CTRL_HOR: return api::CTRL;
      K_BP: return api::BP_BASE + 16'(4 * n);
      K_WP_ADDR: return api::WP_BASE + 16'(16 * n);
      K_WP_MASK: return api::WP_BASE + 16'(16 * n + 4);
      default: return api::WP_BASE + 16'(16 * n + 8);
    endcase
  endfunction

  // The values: A before the swept write (w = 0), B the swept write (1), C the write after the
  // reset (2); p the phase's number, n the index. Breakpoints on addresses that no instruction
  // has (Y DTCM, AXI space), watchpoints on AXI-space addresses that the program never accesses
  // (address 0 with mask 0 while the other registers are at their reset values).
  static function bit [31:0] value(kind_e k, kind_e swept, int unsigned n, int unsigned p,
                                   int unsigned w);
    bit [31:0] b_ctrl;
    b_ctrl = (swept == K_CTRL_HOR) ? (api::CTRL_EBREAK_HALT | api::CTRL_HALT_ON_RESET) :
        api::CTRL_EBREAK_HALT;
    case (k)
      K_CTRL_EBH, K_CTRL_HOR: begin
        if (!is_ctrl(swept)) return api::CTRL_EBREAK_HALT | api::CTRL_HALT_ON_RESET;
        case (w)
          0: return b_ctrl ^ api::CTRL_HALT_ON_RESET;
          1: return b_ctrl;
          default: return api::CTRL_HALT_ON_RESET;
        endcase
      end
      K_BP: begin
        case (w)
          0: return 32'h0003_0801 + 32'(16 * n);
          1: return {8'h5A, 8'(p), 8'h0C, 4'(n), 4'h1};
          default: return {8'h3C, 8'(p), 8'h0E, 4'(n), 4'h1};
        endcase
      end
      K_WP_ADDR: begin
        case (w)
          0: return {8'h7F, 16'h0, 4'(n), 4'h0};
          1: return {8'h6E, 8'(p), 8'h12, 4'(n), 4'h0};
          default: return {8'h5D, 8'(p), 8'h45, 4'(n), 4'h0};
        endcase
      end
      K_WP_MASK: begin
        case (w)
          0: return 32'h0000_000F;
          1: return {12'h0, 8'(p), 12'h0F0};
          default: return {12'h0, 8'(p), 12'hF00};
        endcase
      end
      default: begin
        case (w)
          0: return 32'h3;
          1: return 32'h1;
          default: return 32'h2;
        endcase
      end
    endcase
  endfunction

  function cfg_img_t probe_img();
    cfg_img_t im;
    im.ctrl = {vif.dbg_core_ebreak_halt, vif.dbg_run_hor};
    im.bp = vif.dbg_run_bp[32*MaxBp-1:0];
    im.wpa = vif.dbg_run_wp_addr[32*MaxWp-1:0];
    im.wpm = vif.dbg_run_wp_mask[32*MaxWp-1:0];
    im.wpc = vif.dbg_run_wp_ctrl[2*MaxWp-1:0];
    return im;
  endfunction

  static function bit [31:0] img_get(cfg_img_t im, kind_e k, int unsigned n);
    case (k)
      K_CTRL_EBH, K_CTRL_HOR: return 32'(im.ctrl);
      K_BP: return im.bp[n];
      K_WP_ADDR: return im.wpa[n];
      K_WP_MASK: return im.wpm[n];
      default: return 32'(im.wpc[n]);
    endcase
  endfunction

  static function cfg_img_t img_set(cfg_img_t im, kind_e k, int unsigned n, bit [31:0] v);
    cfg_img_t r;
    r = im;
    case (k)
      K_CTRL_EBH, K_CTRL_HOR: r.ctrl = v[1:0];
      K_BP: r.bp[n] = v;
      K_WP_ADDR: r.wpa[n] = v;
      K_WP_MASK: r.wpm[n] = v;
      default: r.wpc[n] = v[1:0];
    endcase
    return r;
  endfunction

  // the image of every register at its A value (the swept register's own A included)
  function cfg_img_t img_a(kind_e swept, int unsigned p);
    cfg_img_t im;
    im = '0;
    im = img_set(im, K_CTRL_EBH, 0, value(K_CTRL_EBH, swept, 0, p, 0));
    for (int unsigned i = 0; i < num_bp(); i++) im = img_set(im, K_BP, i, value(K_BP, swept, i, p,
                                                                              0));
    for (int unsigned i = 0; i < num_wp(); i++) begin
      im = img_set(im, K_WP_ADDR, i, value(K_WP_ADDR, swept, i, p, 0));
      im = img_set(im, K_WP_MASK, i, value(K_WP_MASK, swept, i, p, 0));
      im = img_set(im, K_WP_CTRL, i, value(K_WP_CTRL, swept, i, p, 0));
    end
    return im;
  endfunction

  function void outcome(bit good, string msg);
    n_checks++;
    if (!good) begin
      if (n_bad == 0) first_bad = msg;
      n_bad++;
      $display("[%0t] %s: WRONG %s", $time, name, msg);
    end
  endfunction

  // equal within half a picosecond (times summed from measured differences)
  static function bit near(realtime a, realtime b);
    return (a - b < 0.5ps) && (b - a < 0.5ps);
  endfunction

  static function int floor_div(realtime a, realtime b);
    real q;
    int f;
    q = a / b;
    f = $rtoi(q);
    if (q < 0.0 && real'(f) != q) f--;
    return f;
  endfunction

  task wr_reg(input kind_e k, input int unsigned n, input bit [31:0] v, input string what);
    bit e;
    dbg.wr(reg_addr(k, n), v, e);
    outcome(!e, $sformatf("%s: write of %s[%0d] (%04h) ended with PSLVERR", what, kind_name(k), n,
                          reg_addr(k, n)));
  endtask

  task rd_reg(input kind_e k, input int unsigned n, output bit [31:0] v, output bit e);
    dbg.rd(reg_addr(k, n), v, e);
  endtask

  task setup();
    realtime t0;
    fork
      forever begin
        @(posedge env.apb.vif.smp);
        t_smp = $realtime;
      end
      forever begin
        @(posedge env.apb.vif.clk);
        if (env.apb.vif.psel && !env.apb.vif.penable) begin
          t_setup = $realtime;
          n_setup++;
        end
      end
      forever begin
        @(posedge vif.dbg_cfg_wr);
        t_wr = $realtime;
        n_wr++;
      end
      forever begin
        @(vif.dbg_core_ebreak_halt or vif.dbg_run_hor or vif.dbg_run_bp or vif.dbg_run_wp_addr or
          vif.dbg_run_wp_mask or vif.dbg_run_wp_ctrl);
        t_img = $realtime;
      end
    join_none
    @(posedge vif.clk);
    t0 = $realtime;
    @(posedge vif.clk);
    tc = $realtime - t0;
  endtask

  // Writes every configuration register with its A value, the swept register last (the
  // reference write, after IdleDbgCycles idle debug cycles): its setup-to-write-enable latency
  // and the register's change at the edge after the write enable rose
  task preset(input kind_e swept, input int unsigned n, input int unsigned p, input string what);
    cfg_img_t want;
    cfg_img_t im;
    longint unsigned s0;
    longint unsigned w0;
    realtime l;
    want = img_a(swept, p);
    if (!is_ctrl(swept)) wr_reg(K_CTRL_EBH, 0, value(K_CTRL_EBH, swept, 0, p, 0), what);
    for (int unsigned i = 0; i < num_bp(); i++) begin
      if (!(swept == K_BP && i == n)) wr_reg(K_BP, i, value(K_BP, swept, i, p, 0), what);
    end
    for (int unsigned i = 0; i < num_wp(); i++) begin
      for (int unsigned r = 0; r < 3; r++) begin
        kind_e k;
        k = kind_e'(int'(K_WP_ADDR) + r);
        if (!(swept == k && i == n)) wr_reg(k, i, value(k, swept, i, p, 0), what);
      end
    end
    wait_dbg_cycles(IdleDbgCycles);
    s0 = n_setup;
    w0 = n_wr;
    wr_reg(swept, n, value(swept, swept, n, p, 0), {what, ", reference write"});
    @(posedge vif.clk);
    #(SettlePs);
    im = probe_img();
    outcome(im == want, $sformatf({"%s: after the writes of the A values the configuration ",
                                   "as the core takes it is %h, expected %h"}, what, im, want));
    if (n_setup != s0 + 1 || n_wr != w0 + 1) begin
      outcome(1'b0, $sformatf("%s, reference write: %0d setup phases and %0d write-enable %s",
                              what, n_setup - s0, n_wr - w0, "rises (1 each expected)"));
      return;
    end
    l = t_wr - t_setup;
    outcome(near(t_img, t_wr + tc),
            $sformatf({"%s, reference write: the write enable rose at %0t, the register as the ",
                       "core takes it changed at %0t, expected at the next edge %0t"}, what, t_wr,
                      t_img, t_wr + tc));
    if (lat_max == 0 || l > lat_max) lat_max = l;
    if (lat_min == 0 || l < lat_min) lat_min = l;
    lat = l;
  endtask

  // From the reset assertion: the configuration as the core takes it keeps the A values (the
  // swept register A or B) until the edge at which all of it is 0, the second or third after
  // the assertion; after it only the swept register changes (0 or B) until the transfer ends
  task watch_config(input kind_e swept, input int unsigned n, input cfg_img_t a_img,
                    input bit [31:0] b, input od_env_pkg::od_apb_txn t, input string what,
                    output bit took);
    cfg_img_t im;
    cfg_img_t a_with_b;
    cfg_img_t zero_with_b;
    int unsigned n_clr;
    int unsigned e;
    bit [31:0] v;
    took = 1'b0;
    n_clr = 0;
    a_with_b = img_set(a_img, swept, n, b);
    zero_with_b = img_set('0, swept, n, b);
    im = probe_img();
    outcome(im == a_img || im == a_with_b,
            $sformatf("%s: at the reset assertion the configuration as the core takes it is %h, %s",
                      what, im, "expected the A values (the swept register A or B)"));
    for (e = 1; e <= ClearWatch; e++) begin
      @(posedge vif.clk);
      #(SettlePs);
      im = probe_img();
      if (im == '0) begin
        n_clr = e;
        break;
      end
      v = img_get(im, swept, n);
      if (v == b) took = 1'b1;
      outcome(im == a_img || im == a_with_b,
              $sformatf({"%s: %0d core clock edges after the reset assertion the configuration ",
                         "as the core takes it is %h, expected the A values %h (the swept ",
                         "register A or %08h) until it is cleared"}, what, e, im, a_img, b));
    end
    outcome(n_clr == 2 || n_clr == 3,
            $sformatf("%s: the configuration was cleared at core clock edge %0d after the %s",
                      what, n_clr, "reset assertion (0: not within 8), the page gives 2 to 3"));
    e = 0;
    while (!t.done && e < AnswerLimit + 32) begin
      @(posedge vif.clk);
      #(SettlePs);
      im = probe_img();
      outcome(im == '0 || im == zero_with_b,
              $sformatf({"%s: after the clear the configuration as the core takes it is %h, ",
                         "expected 0 with the swept register 0 or %08h"}, what, im, b));
      if (im != '0 && im != zero_with_b) break;
      e++;
    end
  endtask

  // One phase: the swept register k[n], the reset j core cycles after the expected write-enable
  // edge plus off_ps (after_done 0), or one core cycle plus off_ps after the transfer completed
  task phase(input kind_e k, input int unsigned n, input int unsigned p, input bit after_done,
             input int j, input int unsigned off_ps);
    od_env_pkg::od_apb_txn t;
    cfg_img_t a_img;
    bit [31:0] b;
    bit [31:0] c;
    bit [31:0] v;
    bit [31:0] s;
    bit e;
    bit done_before;
    bit unsure;
    bit in_perf;
    bit wr_seen;
    bit took;
    bit timeout;
    int j_obs;
    int unsigned cnt;
    longint unsigned s0;
    longint unsigned w0;
    longint unsigned r0;
    realtime ts;
    realtime t_rst;
    string what;
    if (after_done) begin
      what = $sformatf("%s[%0d] write, debug reset 1 core cycle + %0d ps after its completion",
                       kind_name(k), n, off_ps);
    end else begin
      what = $sformatf("%s[%0d] write, debug reset %0d core cycles after its write-enable edge %s",
                       kind_name(k), n, j, $sformatf("+ %0d ps", off_ps));
    end
    preset(k, n, p, what);
    if (env.st.done) return;
    a_img = img_a(k, p);
    b = value(k, k, n, p, 1);
    c = value(k, k, n, p, 2);
    wait_dbg_cycles(IdleDbgCycles);
    t = new();
    t.addr = reg_addr(k, n);
    t.write = 1'b1;
    t.wdata = b;
    s0 = n_setup;
    w0 = n_wr;
    fork
      env.apb.xfer(t);
    join_none
    while (n_setup == s0) @(posedge env.apb.vif.clk);
    ts = t_setup;
    if (after_done) begin
      cnt = 0;
      while (!t.done && cnt < AnswerLimit) begin
        @(posedge vif.clk);
        cnt++;
      end
      @(posedge vif.clk);
      #(real'(off_ps) * 1ps);
    end else begin
      t_rst = ts + lat + real'(j) * tc + real'(off_ps) * 1ps;
      if (t_rst > $realtime) #(t_rst - $realtime);
    end
    // at the reset
    t_rst = $realtime;
    done_before = t.done;
    unsure = t_smp == $realtime;
    in_perf = vif.dbg_cfg_wr;
    wr_seen = n_wr != w0;
    r0 = mb.retired;
    if (wr_seen) begin
      j_obs = floor_div(t_rst - t_wr, tc);
      if (!near(t_wr, ts + lat)) n_calib_bad++;
    end else begin
      j_obs = floor_div(t_rst - (ts + lat), tc);
      if (j_obs >= 0) n_calib_bad++;
    end
    if (!after_done) begin
      outcome(j_obs == j, $sformatf("%s: the reset fell %0d core cycles after the write-enable %s",
                                    what, j_obs, "edge (setup-to-write latency not as measured)"));
    end
    outcome(in_perf == (wr_seen && j_obs == 0),
            $sformatf("%s: write enable %0b at the reset, %0d cycles after its rise (seen %0b)",
                      what, in_perf, j_obs, wr_seen));
    if (!after_done && j == -1 && !wr_seen) n_dec[k]++;
    if (in_perf) n_perf[k]++;
    n_phases++;
    if (!done_before) n_redone++;
    fork
      begin
        vif.dbg_rst_n = 1'b0;
        repeat (ResetDbgCycles) @(negedge vif.dbg_clk);
        #(1.3ns);
        vif.dbg_rst_n = 1'b1;
      end
      watch_config(k, n, a_img, b, t, what, took);
    join
    // a failure ends the test (the retire monitor stops): no follow-on checks
    if (env.st.done) return;
    if (in_perf) begin
      if (took) n_compl[k]++;
      else n_cancel[k]++;
    end
    cnt = 0;
    while (!t.done && cnt < AnswerLimit) begin
      @(posedge vif.clk);
      cnt++;
    end
    timeout = !t.done;
    check(!timeout, $sformatf("%s: no answer (PREADY) %0d core cycles after the reset release",
                              what, AnswerLimit));
    if (timeout) return;
    outcome(!t.slverr, {what, ": PSLVERR; the write (or its repetition after the reset) must ",
                        "succeed"});
    // every configuration register after the reset
    for (int unsigned kk = 0; kk < NumKinds; kk++) begin
      kind_e rk;
      int unsigned cnt_n;
      rk = kind_e'(kk);
      if (rk == K_CTRL_HOR) continue;
      cnt_n = is_ctrl(rk) ? 1 : ((rk == K_BP) ? num_bp() : num_wp());
      for (int unsigned i = 0; i < cnt_n; i++) begin
        bit [31:0] want;
        bit swept_reg;
        swept_reg = (is_ctrl(rk) && is_ctrl(k)) || (rk == k && i == n);
        want = (swept_reg && !done_before) ? b : 32'h0;
        rd_reg(rk, i, v, e);
        outcome(!e && (v == want || (swept_reg && unsure && (v == 32'h0 || v == b))),
                $sformatf("%s: after the reset %s[%0d] reads %08h (PSLVERR %0b), expected %08h%s",
                          what, kind_name(rk), i, v, e, want, swept_reg ? (done_before ?
                          " (the transfer had completed: the reset value)" :
                          " (the transfer was not complete: performed again after the reset)") :
                          " (the reset value)"));
      end
    end
    // the core runs on
    dbg.read_status(s, e);
    outcome(!e && !s[api::ST_HALTED] && !s[api::ST_HALT_REQ],
            $sformatf("%s: STATUS %08h (PSLVERR %0b) after the reset; the core must run on", what,
                      s, e));
    outcome(mb.retired > r0, {what, ": no instruction retired after the reset"});
    // a new write and its read-back
    wr_reg(k, n, c, {what, ", write after the reset"});
    rd_reg(k, n, v, e);
    outcome(!e && v == c, $sformatf("%s: after the reset a write of %08h reads back %08h %s %0b)",
                                    what, c, v, "(PSLVERR", e));
  endtask

  task clear_config();
    for (int unsigned kk = 0; kk < NumKinds; kk++) begin
      kind_e rk;
      int unsigned cnt_n;
      rk = kind_e'(kk);
      if (rk == K_CTRL_HOR) continue;
      cnt_n = is_ctrl(rk) ? 1 : ((rk == K_BP) ? num_bp() : num_wp());
      for (int unsigned i = 0; i < cnt_n; i++) wr_reg(rk, i, 32'h0, "end of the sweep");
    end
  endtask

  task end_program();
    // an output of the call that this test does not need
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] dpc;
    /* verilator lint_on UNUSEDSIGNAL */
    halt_and_wait(dpc);
    release_wait();
    resume_checked();
  endtask

  virtual task body();
    int unsigned p;
    int unsigned n;
    int unsigned cnt_n;
    setup();
    wait_at(1);
    for (int unsigned kk = 0; kk < NumKinds; kk++) begin
      kind_e k;
      k = kind_e'(kk);
      cnt_n = is_ctrl(k) ? 1 : ((k == K_BP) ? num_bp() : num_wp());
      p = 0;
      for (int j = JFirst; j <= JLast; j++) begin
        for (int unsigned o = 0; o < NumOffsets; o++) begin
          n = p % cnt_n;
          phase(k, n, p, 1'b0, j, offset_ps(o));
          p++;
          if (env.st.done) return;
        end
      end
      for (int unsigned o = 0; o < NumDonePhases; o++) begin
        n = p % cnt_n;
        phase(k, n, p, 1'b1, 0, offset_ps(o));
        p++;
        if (env.st.done) return;
      end
    end
    for (int unsigned kk = 0; kk < NumKinds; kk++) begin
      kind_e k;
      k = kind_e'(kk);
      $display("%s", $sformatf({"[%0t] %s: %s: %0d resets in the decision cycle, %0d in the ",
                                "cycle of the write (%0d cancelled, %0d completed)"}, $time, name,
                               kind_name(k), n_dec[kk], n_perf[kk], n_cancel[kk], n_compl[kk]));
      check(n_dec[kk] != 0, {kind_name(k), ": no reset fell in the decision cycle"});
      check(n_perf[kk] != 0, {kind_name(k), ": no reset fell in the cycle of the write"});
    end
    $display("[%0t] %s: %0d phases, %0d transfers performed again after the reset; %s %0t %s",
             $time, name, n_phases, n_redone, "setup-to-write-enable latency", lat_min,
             $sformatf("to %0t ps", lat_max));
    check(n_calib_bad == 0, $sformatf({"%0d phases in which the write enable did not rise at the ",
                                       "edge of the reference write's latency"}, n_calib_bad));
    check(n_bad == 0, $sformatf("%0d wrong outcomes in %0d phases; the first: %s", n_bad, n_phases,
                                first_bad));
    if (env.st.done) return;
    clear_config();
    end_program();
  endtask

endclass
