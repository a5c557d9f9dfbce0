// od_tcm_tb: unit testbench top of the TCM bank arbitration: one od_tcm_arb and its two
// od_tcm_bank, connected as in od_dsp_top (bank_req_o[b] to the bank, busy_o and rsp_o back),
// with force_i = starve_o OR a stand-in for the other two arbiters' starve_o. The variant (X or
// Y DTCM, or the ITCM with its fetch port) and the configuration are chosen at build time (see
// od_tcm_tb_types_pkg). +test=NAME selects a named seed of od_tcm_cfg (+list prints them).
// The RAM is preloaded with random words through the wrapper's simulation backdoor and compared
// word by word with the reference memory at the end. Prints "RESULT: PASS" or "RESULT: FAIL".
module od_tcm_tb;
  import od_tcm_tb_types_pkg::*;
  import od_tcm_tb_pkg::*;

  logic clk;
  rsp_t [NB-1:0] bank_rsp;
  // ECC side band: requester codes; checks on, no injection, no initialization
  od_tcm_pkg::od_tcm_src_e [NB-1:0] bank_src;
  logic [NB-1:0] scrub_hold;  // arbiter to bank: no scrub while a candidate is near
  logic [NB-1:0] bank_lb_hit;  // arbiter to bank: a fetch loop-buffer hit, no RAM read

  initial clk = 1'b0;
  always #5 clk = ~clk;

  od_tcm_if u_if (.clk_i(clk));

  // Core port as od_dsp_top connects it: a DTCM takes one request per bank (the bench's core
  // request goes to the entry of its bank), the ITCM one request
  localparam int unsigned CoreN = IsItcm ? 1 : NB;
  typedef req_t [CoreN-1:0] core_req_t;
  typedef rsp_t [CoreN-1:0] core_rsp_t;

  core_req_t core_req;
  core_rsp_t core_rsp;

  always_comb begin
    for (int unsigned c = 0; c < CoreN; c++) begin
      core_req[c] = '0;
      if ((CoreN == 1) || (u_if.core_req_i.addr[BankBit] == 1'(c))) begin
        core_req[c] = u_if.core_req_i;
      end
    end
    u_if.core_rsp_o = '0;
    for (int unsigned c = 0; c < CoreN; c++) begin
      if (core_rsp[c].rvalid) begin
        u_if.core_rsp_o = core_rsp[c];
      end
    end
  end

  od_tcm_arb #(
    .Cfg       (Cfg),
    .Tcm       (Tcm),
    .req_t     (req_t),
    .rsp_t     (rsp_t),
    .core_req_t(core_req_t),
    .core_rsp_t(core_rsp_t)
  ) u_arb (
    .clk_i         (clk),
    .rst_ni        (u_if.rst_ni),
    .core_req_i    (core_req),
    .core_gnt_o    (u_if.core_gnt_o),
    .core_rsp_o    (core_rsp),
    .fetch_req_i   (u_if.fetch_req_i),
    .fetch_rsp_o   (u_if.fetch_rsp_o),
    .drain_req_i   (u_if.drain_req_i),
    .drain_first_i (u_if.drain_first_i),
    .drain_gnt_o   (u_if.drain_gnt_o),
    .slv_req_i     (u_if.slv_req_i),
    .slv_gnt_o     (u_if.slv_gnt_o),
    .slv_rsp_o     (u_if.slv_rsp_o),
    .dbg_req_i     (u_if.dbg_req_i),
    .dbg_gnt_o     (u_if.dbg_gnt_o),
    .dbg_rsp_o     (u_if.dbg_rsp_o),
    .bank_req_o    (u_if.bank_req_o),
    .bank_src_o    (bank_src),
    .bank_lb_hit_o (bank_lb_hit),
    .bank_busy_i   (u_if.bank_busy),
    .scrub_hold_o  (scrub_hold),
    .bank_rsp_i    (bank_rsp),
    .hold_i        (1'b0),
    .starve_o      (u_if.starve_o),
    .force_i       (u_if.starve_o | u_if.ext_force),
    .force_o       (u_if.force_o),
    .limit_wr_i    (u_if.limit_wr_i),
    .limit_o       (u_if.limit_o),
    .evt_conflict_o(u_if.evt_conflict_o),
    .evt_stolen_o  (u_if.evt_stolen_o)
  );

  for (genvar b = 0; b < NB; b++) begin : g_bank
    od_tcm_bank #(
      .Cfg  (Cfg),
      .Tcm  (Tcm),
      .req_t(req_t),
      .rsp_t(rsp_t)
    ) u_bank (
      .clk_i       (clk),
      .rst_ni      (u_if.rst_ni),
      .req_i       (u_if.bank_req_o[b]),
      .src_i       (bank_src[b]),
      .lb_hit_i    (bank_lb_hit[b]),
      .busy_o      (u_if.bank_busy[b]),
      .scrub_hold_i(scrub_hold[b]),
      .rsp_o       (bank_rsp[b]),
      .chk_en_i    (1'b1),
      .inj_i       ('0),
      .inj_used_o  (),
      .init_start_i(1'b0),
      .boot_init_i (1'b0),
      .init_busy_o (),
      .evt_o       ()
    );
  end

  // RAM backdoor of the wrapper inside each bank (simulation only)
  function automatic void ram_write(int unsigned b, int unsigned i, ram_word_t w);
    if (b == 0) g_bank[0].u_bank.u_ram.sim_write(i, w);
    else g_bank[1].u_bank.u_ram.sim_write(i, w);
  endfunction

  function automatic ram_word_t ram_read(int unsigned b, int unsigned i);
    if (b == 0) return g_bank[0].u_bank.u_ram.sim_read(i);
    return g_bank[1].u_bank.u_ram.sim_read(i);
  endfunction

  initial begin
    string      name;
    od_tcm_cfg  cfg;
    od_tcm_test test;
    bit         ok;
    string      names[$];
    ok = 1'b0;
    // +list: the seeds of this variant, one per line
    if ($test$plusargs("list")) begin
      od_tcm_cfg::names(names);
      foreach (names[i]) $display("TEST %s", names[i]);
      $finish;
    end
    if (!$value$plusargs("test=%s", name)) name = "";
    cfg = od_tcm_cfg::by_name(name);
    if (cfg == null) begin
      $display("FAIL unknown test '%s' for %s", name, Variant);
    end else begin
      test = new(u_if, cfg);
      // A reset edge before the preload: the bank state is random until reset is applied, and a
      // reset that is low from time zero without an edge takes effect only at the first clock
      // edge, which would act on that random state
      u_if.rst_ni = 1'b1;
      #1;
      u_if.rst_ni = 1'b0;
      #1;
      for (int b = 0; b < NB; b++) begin
        for (int i = 0; i < Words; i++) begin
          ram_write(b, i, ram_encode(test.ref_m.mem[b][i]));
        end
      end
      test.run();
      for (int b = 0; b < NB && !test.failed; b++) begin
        for (int i = 0; i < Words && !test.failed; i++) begin
          test.check_ram(b, i, ram_read(b, i));
        end
      end
      ok = test.report();
    end
    $display("RESULT: %s %s/%s", ok ? "PASS" : "FAIL", Variant, name);
    $finish;
  end

  // -----------------------------------------------------------------------------------------------
  // Port-level properties (TCM page: requesters and priority, starvation counter)
  // -----------------------------------------------------------------------------------------------
  // A granted read returns rvalid on its own port in the next cycle
  a_core_rvalid: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    u_if.core_req_i.valid && u_if.core_gnt_o |=> u_if.core_rsp_o.rvalid
  ) else $error("core read granted without rvalid in the next cycle");

  // DTCM: the core request is never refused
  if (!IsItcm) begin : g_dtcm_core
    a_core_never_refused: assert property (
      @(posedge clk) disable iff (!u_if.rst_ni)
      u_if.core_req_i.valid |-> u_if.core_gnt_o
    ) else $error("DTCM core request without core_gnt_o");
  end

  // Forced slots are announced by starve_o one cycle ahead; back-to-back forced cycles come only
  // from a request that still needs them (starve_o, or another arbiter's)
  a_force_announced: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    !(u_if.starve_o || u_if.ext_force) |=> !u_if.force_o
  ) else $error("forced cycle not announced");

  // A partial write reaches a busy bank (merged word not yet written) only in a forced cycle
  for (genvar b = 0; b < NB; b++) begin : g_busy
    a_busy_part_forced: assert property (
      @(posedge clk) disable iff (!u_if.rst_ni)
      u_if.bank_busy[b] && u_if.bank_req_o[b].valid && u_if.bank_req_o[b].we &&
          (u_if.bank_req_o[b].be != '1) |-> u_if.force_o
    ) else $error("partial write presented to a busy bank outside a forced cycle");
  end
endmodule
