// od_test_dbg_mem_force (+dbg_seq=mem_force, program dbg_mem_force): debug memory accesses of Y
// DTCM bank 0 while the core reads that bank in every cycle (a hardware loop of dual loads, no
// AXI traffic), so that no bank cycle is left free and every debug access is granted only
// through the forced slot (doc/tcm.rst, Starvation counters and forced slot: debug has a wait
// counter like the AXI slave; doc/debug.rst, Memory accesses). NumOps random accesses of bank-0
// words: word reads of yham (the program's congruential sequence, computed here), word,
// halfword and byte writes into yscr (partial writes: a read-modify-write in the bank) and word
// reads of yscr (compared with the bytes written, kept here). Checked per access:
//   * completion within the bound of od_test_dbg_mem_starve, from the specification's figures:
//     granted within L + 1 core cycles (L = 10 at reset), plus the round trip of a memory access
//     granted at once (6 debug cycles plus one, and 20 core cycles): 7 + ceil(31 * Tc / Td)
//     debug cycles, 15 at 10 ns;
//   * at least one forced cycle (the arbiter's force_o) while the transfer was in progress: with
//     debug the only candidate, a forced cycle is only taken for an urgent debug request, so the
//     request could not be granted in a free cycle and needed the forced slot;
//   * the value read.
// The hammer must still run after the last access (else the test is void and fails). The
// cycles in which neither the core requested bank 0 nor a forced cycle was taken are reported.
class od_test_dbg_mem_force extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam int unsigned TcorePs = 2500;
  localparam int unsigned Limit = 10;
  localparam int unsigned NumOps = 64;
  localparam int unsigned NY = 256;
  localparam int unsigned NScr = 64;

  longint unsigned dbg_period_ps;
  int unsigned     bound;
  bit [31:0]       yham_val[NY];
  bit [7:0]        scr[4 * NScr];
  bit              scr_written[NScr];
  longint unsigned n_core_cyc;
  longint unsigned n_core_bank0;
  longint unsigned n_force;
  longint unsigned n_free;
  bit              sampling;

  function new();
    super.new("mem_force");
    sampling = 1'b0;
  endfunction

  virtual function void configure();
    bit [31:0] x;
    int unsigned core_cyc;
    dbg_period_ps = 10000;
    void'($value$plusargs("dbg_period_ps=%d", dbg_period_ps));
    core_cyc = 20 + (Limit + 1);
    bound = 7 + int'((longint'(core_cyc) * longint'(TcorePs) + dbg_period_ps - 1) /
                     dbg_period_ps);
    x = 32'h0bad_cafe;
    for (int i = 0; i < NY; i++) begin
      x = x * 32'd1103515245 + 32'd12345;
      yham_val[i] = x;
    end
    foreach (scr[i]) scr[i] = 8'h00;
    foreach (scr_written[i]) scr_written[i] = 1'b0;
    $display("mem_force: debug period %0d ps, bound %0d debug cycles", dbg_period_ps, bound);
  endfunction

  task sample_bank();
    while (sampling) begin
      bit on0;
      @(posedge vif.smp);
      n_core_cyc++;
      on0 = vif.y_core_valid && !vif.y_core_addr[2];
      if (on0) n_core_bank0++;
      if (vif.y_force) n_force++;
      if (!on0 && !vif.y_force) n_free++;
    end
  endtask

  function bit [31:0] scr_word(int unsigned w);
    return {scr[4 * w + 3], scr[4 * w + 2], scr[4 * w + 1], scr[4 * w]};
  endfunction

  virtual task body();
    /* verilator lint_off UNUSEDSIGNAL */
    // the command codes and cycles are not needed
    bit [7:0] code;
    longint unsigned cyc;
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned p;
    bit [31:0] yham;
    bit [31:0] yscr;
    bit [31:0] v;
    bit e;
    int unsigned worst;
    int unsigned n_kind[4];
    mb.next_cmd(code, p, cyc);
    yham = p;
    mb.next_cmd(code, p, cyc);
    yscr = p;
    check(yham[2:0] == 3'd0 && yscr[2:0] == 3'd0, $sformatf("yham %08h, yscr %08h not 8-aligned",
                                                            yham, yscr));
    wait_at(1);
    mb.wait_core_cycles(200);
    n_core_cyc = 0;
    n_core_bank0 = 0;
    n_force = 0;
    n_free = 0;
    sampling = 1'b1;
    fork
      sample_bank();
    join_none
    worst = 0;
    foreach (n_kind[k]) n_kind[k] = 0;
    for (int unsigned i = 0; i < NumOps; i++) begin
      int unsigned k;
      int unsigned w;
      int unsigned l;
      longint unsigned f0;
      string what;
      k = $urandom_range(3);
      f0 = n_force;
      case (k)
        0: begin
          w = 2 * $urandom_range(NY / 2 - 1);
          dbg.mem_read(yham + 32'(4 * w), 2, v, e);
          what = $sformatf("yham[%0d] read", w);
          check(!e && v == yham_val[w], $sformatf("%s: %08h (err %0b), expected %08h", what, v, e,
                                                  yham_val[w]));
        end
        1, 2: begin
          int unsigned size;
          int unsigned off;
          bit [31:0] d;
          w = 2 * $urandom_range(NScr / 2 - 1);
          size = (k == 1) ? 2 : $urandom_range(1);
          off = (size == 0) ? $urandom_range(3) : ((size == 1) ? 2 * $urandom_range(1) : 0);
          d = $urandom();
          dbg.mem_write(yscr + 32'(4 * w + off), size, d, e);
          what = $sformatf("yscr[%0d] + %0d write, size %0d", w, off, size);
          expect_ok(e, what);
          if (!e) begin
            for (int unsigned b = 0; b < (1 << size); b++) scr[4 * w + off + b] = d[8*b+:8];
            scr_written[w] = 1'b1;
          end
        end
        default: begin
          w = 2 * $urandom_range(NScr / 2 - 1);
          dbg.mem_read(yscr + 32'(4 * w), 2, v, e);
          what = $sformatf("yscr[%0d] read", w);
          check(!e && v == scr_word(w), $sformatf("%s: %08h (err %0b), expected %08h", what, v,
                                                  e, scr_word(w)));
        end
      endcase
      l = int'(env.apb.last.latency());
      if (l > worst) worst = l;
      n_kind[k]++;
      check(l <= bound, $sformatf("%s: MEM_DATA took %0d debug cycles, bound %0d", what, l,
                                  bound));
      check(n_force > f0, $sformatf({"%s: no forced cycle during the access (the core left ",
                                     "the bank a free cycle: the test does not test the forced ",
                                     "slot)"}, what));
    end
    sampling = 1'b0;
    check(mb.cmds.size() == 0, "the program left its hammer before the last debug access");
    begin
      string m;
      m = $sformatf("MEMFORCE %s %s period %0d ps: worst %0d debug cycles of %0d accesses ",
                    cfg.test_name, cfg.cfg_name, dbg_period_ps, worst, NumOps);
      m = {m, $sformatf("(bound %0d; %0d yham reads, %0d word writes, %0d partial writes, ",
                        bound, n_kind[0], n_kind[1], n_kind[2])};
      m = {m, $sformatf("%0d yscr reads); %0d core cycles: core on bank 0 in %0d, ", n_kind[3],
                        n_core_cyc, n_core_bank0)};
      m = {m, $sformatf("forced %0d, neither %0d", n_force, n_free)};
      $display("%s", m);
    end
    halt_at(2);
    resume_checked();
  endtask

endclass
