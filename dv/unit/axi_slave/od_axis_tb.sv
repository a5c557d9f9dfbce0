// od_axis_tb: unit testbench top of the AXI slave: od_axi_slave with the three real od_tcm_arb
// and six od_tcm_bank, wired as doc/tcm.rst wires them in od_dsp_top (force_i of every arbiter is
// the OR of all three starve_o). The core-class ports carry the testbench's X and Y DTCM loads
// and ITCM fetches; drain and debug ports are idle. +test=NAME selects a test of od_axis_cfg
// (+list prints them). The RAMs are preloaded through the wrapper's simulation backdoor with the
// reference memory's initial contents and compared word by word at the end.
// Prints "RESULT: PASS" or "RESULT: FAIL".
module od_axis_tb;
  import od_axis_tb_types_pkg::*;
  import od_axis_tb_pkg::*;

  localparam int unsigned IW = od_tcm_pkg::ITCM_W;
  localparam int unsigned DW = od_tcm_pkg::DTCM_W;
  localparam int unsigned ICW = od_tcm_pkg::ITCM_CHECK_W;
  localparam int unsigned DCW = od_tcm_pkg::DTCM_CHECK_W;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  od_axis_if u_if (.clk_i(clk));

  // -----------------------------------------------------------------------------------------------
  // Device under test and the TCM subsystem around it
  // -----------------------------------------------------------------------------------------------
  itcm_req_t [NB-1:0] i_slv_req;
  logic      [NB-1:0] i_slv_gnt;
  itcm_rsp_t [NB-1:0] i_slv_rsp;
  dtcm_req_t [NB-1:0] x_slv_req;
  logic      [NB-1:0] x_slv_gnt;
  dtcm_rsp_t [NB-1:0] x_slv_rsp;
  dtcm_req_t [NB-1:0] y_slv_req;
  logic      [NB-1:0] y_slv_gnt;
  dtcm_rsp_t [NB-1:0] y_slv_rsp;
  itcm_req_t [NB-1:0] i_bank_req;
  logic      [NB-1:0] i_bank_busy;
  logic      [NB-1:0] i_scrub_hold;
  logic      [NB-1:0] i_bank_lb_hit;
  itcm_rsp_t [NB-1:0] i_bank_rsp;
  dtcm_req_t [NB-1:0] x_bank_req;
  logic      [NB-1:0] x_bank_busy;
  logic      [NB-1:0] x_scrub_hold;
  logic      [NB-1:0] x_bank_lb_hit;
  dtcm_rsp_t [NB-1:0] x_bank_rsp;
  dtcm_req_t [NB-1:0] y_bank_req;
  logic      [NB-1:0] y_bank_busy;
  logic      [NB-1:0] y_scrub_hold;
  logic      [NB-1:0] y_bank_lb_hit;
  dtcm_rsp_t [NB-1:0] y_bank_rsp;
  logic               i_starve;
  logic               x_starve;
  logic               y_starve;
  logic               force_any;

  assign force_any = i_starve | x_starve | y_starve;

  od_axi_slave #(
    .Cfg       (Cfg),
    .axi_req_t (axi_req_t),
    .axi_rsp_t (axi_rsp_t),
    .itcm_req_t(itcm_req_t),
    .itcm_rsp_t(itcm_rsp_t),
    .dtcm_req_t(dtcm_req_t),
    .dtcm_rsp_t(dtcm_rsp_t)
  ) u_dut (
    .clk_i      (clk),
    .rst_ni     (u_if.rst_ni),
    .axi_req_i  (u_if.axi_req),
    .axi_rsp_o  (u_if.axi_rsp),
    .itcm_req_o (i_slv_req),
    .itcm_gnt_i (i_slv_gnt),
    .itcm_rsp_i (i_slv_rsp),
    .xdtcm_req_o(x_slv_req),
    .xdtcm_gnt_i(x_slv_gnt),
    .xdtcm_rsp_i(x_slv_rsp),
    .ydtcm_req_o(y_slv_req),
    .ydtcm_gnt_i(y_slv_gnt),
    .ydtcm_rsp_i(y_slv_rsp)
  );

  od_tcm_arb #(
    .Cfg  (Cfg),
    .Tcm  (od_tcm_pkg::TCM_ITCM),
    .req_t(itcm_req_t),
    .rsp_t(itcm_rsp_t)
  ) u_itcm_arb (
    .clk_i         (clk),
    .rst_ni        (u_if.rst_ni),
    .core_req_i    ('0),
    .core_gnt_o    (),
    .core_rsp_o    (),
    .fetch_req_i   (u_if.fetch_req),
    .fetch_rsp_o   (u_if.fetch_rsp),
    .drain_req_i   ('0),
    .drain_first_i (1'b0),
    .drain_gnt_o   (),
    .slv_req_i     (i_slv_req),
    .slv_gnt_o     (i_slv_gnt),
    .slv_rsp_o     (i_slv_rsp),
    .dbg_req_i     ('0),
    .dbg_gnt_o     (),
    .dbg_rsp_o     (),
    .bank_req_o    (i_bank_req),
    .bank_src_o    (bank_src[0]),
    .bank_lb_hit_o (i_bank_lb_hit),
    .bank_busy_i   (i_bank_busy),
    .scrub_hold_o  (i_scrub_hold),
    .bank_rsp_i    (i_bank_rsp),
    .hold_i        (1'b0),
    .starve_o      (i_starve),
    .force_i       (force_any),
    .force_o       (),
    .limit_wr_i    ('0),
    .limit_o       (),
    .evt_conflict_o(),
    .evt_stolen_o  ()
  );

  od_tcm_arb #(
    .Cfg  (Cfg),
    .Tcm  (od_tcm_pkg::TCM_XDTCM),
    .req_t(dtcm_req_t),
    .rsp_t(dtcm_rsp_t)
  ) u_xdtcm_arb (
    .clk_i         (clk),
    .rst_ni        (u_if.rst_ni),
    .core_req_i    (u_if.x_core_req),
    .core_gnt_o    (u_if.x_core_gnt),
    .core_rsp_o    (u_if.x_core_rsp),
    .fetch_req_i   ('0),
    .fetch_rsp_o   (),
    .drain_req_i   ('0),
    .drain_first_i (1'b0),
    .drain_gnt_o   (),
    .slv_req_i     (x_slv_req),
    .slv_gnt_o     (x_slv_gnt),
    .slv_rsp_o     (x_slv_rsp),
    .dbg_req_i     ('0),
    .dbg_gnt_o     (),
    .dbg_rsp_o     (),
    .bank_req_o    (x_bank_req),
    .bank_src_o    (bank_src[1]),
    .bank_lb_hit_o (x_bank_lb_hit),
    .bank_busy_i   (x_bank_busy),
    .scrub_hold_o  (x_scrub_hold),
    .bank_rsp_i    (x_bank_rsp),
    .hold_i        (1'b0),
    .starve_o      (x_starve),
    .force_i       (force_any),
    .force_o       (u_if.force_slot),
    .limit_wr_i    ('0),
    .limit_o       (),
    .evt_conflict_o(),
    .evt_stolen_o  ()
  );

  od_tcm_arb #(
    .Cfg  (Cfg),
    .Tcm  (od_tcm_pkg::TCM_YDTCM),
    .req_t(dtcm_req_t),
    .rsp_t(dtcm_rsp_t)
  ) u_ydtcm_arb (
    .clk_i         (clk),
    .rst_ni        (u_if.rst_ni),
    .core_req_i    (u_if.y_core_req),
    .core_gnt_o    (u_if.y_core_gnt),
    .core_rsp_o    (u_if.y_core_rsp),
    .fetch_req_i   ('0),
    .fetch_rsp_o   (),
    .drain_req_i   ('0),
    .drain_first_i (1'b0),
    .drain_gnt_o   (),
    .slv_req_i     (y_slv_req),
    .slv_gnt_o     (y_slv_gnt),
    .slv_rsp_o     (y_slv_rsp),
    .dbg_req_i     ('0),
    .dbg_gnt_o     (),
    .dbg_rsp_o     (),
    .bank_req_o    (y_bank_req),
    .bank_src_o    (bank_src[2]),
    .bank_lb_hit_o (y_bank_lb_hit),
    .bank_busy_i   (y_bank_busy),
    .scrub_hold_o  (y_scrub_hold),
    .bank_rsp_i    (y_bank_rsp),
    .hold_i        (1'b0),
    .starve_o      (y_starve),
    .force_i       (force_any),
    .force_o       (),
    .limit_wr_i    ('0),
    .limit_o       (),
    .evt_conflict_o(),
    .evt_stolen_o  ()
  );

  // ECC side band of the banks: requester codes; checks on, no injection, no initialization
  od_tcm_pkg::od_tcm_src_e [2:0][NB-1:0] bank_src;

  for (genvar b = 0; b < NB; b++) begin : g_itcm
    od_tcm_bank #(
      .Cfg  (Cfg),
      .Tcm  (od_tcm_pkg::TCM_ITCM),
      .req_t(itcm_req_t),
      .rsp_t(itcm_rsp_t)
    ) u_bank (
      .clk_i       (clk),
      .rst_ni      (u_if.rst_ni),
      .req_i       (i_bank_req[b]),
      .src_i       (bank_src[0][b]),
      .lb_hit_i    (i_bank_lb_hit[b]),
      .busy_o      (i_bank_busy[b]),
      .scrub_hold_i(i_scrub_hold[b]),
      .rsp_o       (i_bank_rsp[b]),
      .chk_en_i    (1'b1),
      .inj_i       ('0),
      .inj_used_o  (),
      .init_start_i(1'b0),
      .boot_init_i (1'b0),
      .init_busy_o (),
      .evt_o       ()
    );
  end

  for (genvar b = 0; b < NB; b++) begin : g_xdtcm
    od_tcm_bank #(
      .Cfg  (Cfg),
      .Tcm  (od_tcm_pkg::TCM_XDTCM),
      .req_t(dtcm_req_t),
      .rsp_t(dtcm_rsp_t)
    ) u_bank (
      .clk_i       (clk),
      .rst_ni      (u_if.rst_ni),
      .req_i       (x_bank_req[b]),
      .src_i       (bank_src[1][b]),
      .lb_hit_i    (x_bank_lb_hit[b]),
      .busy_o      (x_bank_busy[b]),
      .scrub_hold_i(x_scrub_hold[b]),
      .rsp_o       (x_bank_rsp[b]),
      .chk_en_i    (1'b1),
      .inj_i       ('0),
      .inj_used_o  (),
      .init_start_i(1'b0),
      .boot_init_i (1'b0),
      .init_busy_o (),
      .evt_o       ()
    );
  end

  for (genvar b = 0; b < NB; b++) begin : g_ydtcm
    od_tcm_bank #(
      .Cfg  (Cfg),
      .Tcm  (od_tcm_pkg::TCM_YDTCM),
      .req_t(dtcm_req_t),
      .rsp_t(dtcm_rsp_t)
    ) u_bank (
      .clk_i       (clk),
      .rst_ni      (u_if.rst_ni),
      .req_i       (y_bank_req[b]),
      .src_i       (bank_src[2][b]),
      .lb_hit_i    (y_bank_lb_hit[b]),
      .busy_o      (y_bank_busy[b]),
      .scrub_hold_i(y_scrub_hold[b]),
      .rsp_o       (y_bank_rsp[b]),
      .chk_en_i    (1'b1),
      .inj_i       ('0),
      .inj_used_o  (),
      .init_start_i(1'b0),
      .boot_init_i (1'b0),
      .init_busy_o (),
      .evt_o       ()
    );
  end

  assign u_if.slv_gnt[0] = i_slv_gnt;
  assign u_if.slv_gnt[1] = x_slv_gnt;
  assign u_if.slv_gnt[2] = y_slv_gnt;
  for (genvar b = 0; b < NB; b++) begin : g_we
    assign u_if.slv_we[0][b] = i_slv_req[b].we;
    assign u_if.slv_we[1][b] = x_slv_req[b].we;
    assign u_if.slv_we[2][b] = y_slv_req[b].we;
  end

  // -----------------------------------------------------------------------------------------------
  // RAM backdoor of the wrapper inside each bank (simulation only). Word i of bank b of TCM t
  // holds the bytes at offset i * 2 * word_bytes(t) + b * word_bytes(t), with the bench's check
  // bits (od_tb_ecc_pkg; doc/tcm.rst, ECC: RAM word layout).
  // -----------------------------------------------------------------------------------------------
  function automatic void ram_write(int unsigned t, int unsigned b, int unsigned i,
                                    logic [IW+ICW-1:0] w);
    case ({t[1:0], b[0]})
      3'b000:  g_itcm[0].u_bank.u_ram.sim_write(i, w);
      3'b001:  g_itcm[1].u_bank.u_ram.sim_write(i, w);
      3'b010:  g_xdtcm[0].u_bank.u_ram.sim_write(i, w[DW+DCW-1:0]);
      3'b011:  g_xdtcm[1].u_bank.u_ram.sim_write(i, w[DW+DCW-1:0]);
      3'b100:  g_ydtcm[0].u_bank.u_ram.sim_write(i, w[DW+DCW-1:0]);
      default: g_ydtcm[1].u_bank.u_ram.sim_write(i, w[DW+DCW-1:0]);
    endcase
  endfunction

  function automatic logic [IW+ICW-1:0] ram_read(int unsigned t, int unsigned b, int unsigned i);
    case ({t[1:0], b[0]})
      3'b000:  return g_itcm[0].u_bank.u_ram.sim_read(i);
      3'b001:  return g_itcm[1].u_bank.u_ram.sim_read(i);
      3'b010:  return (IW + ICW)'(g_xdtcm[0].u_bank.u_ram.sim_read(i));
      3'b011:  return (IW + ICW)'(g_xdtcm[1].u_bank.u_ram.sim_read(i));
      3'b100:  return (IW + ICW)'(g_ydtcm[0].u_bank.u_ram.sim_read(i));
      default: return (IW + ICW)'(g_ydtcm[1].u_bank.u_ram.sim_read(i));
    endcase
  endfunction

  function automatic int unsigned word_off(int unsigned t, int unsigned b, int unsigned i);
    return i * NB * word_bytes(t) + b * word_bytes(t);
  endfunction

  // RAM word of a bank word of TCM t with its check bits, and the data bits of a RAM word
  function automatic logic [IW+ICW-1:0] ram_encode(int unsigned t, logic [63:0] d);
    if (t == 0) return od_tb_ecc_pkg::tb_ecc_itcm_word(d);
    return (IW + ICW)'(od_tb_ecc_pkg::tb_ecc_dtcm_word(d[31:0]));
  endfunction

  function automatic logic [63:0] ram_data(int unsigned t, logic [IW+ICW-1:0] w);
    if (t == 0) return od_tb_ecc_pkg::tb_ecc_itcm_data(w);
    return 64'(w[DW-1:0]);
  endfunction

  function automatic logic [IW+ICW-1:0] model_word(od_axis_test test, int unsigned t,
                                                   int unsigned b, int unsigned i);
    logic [IW+ICW-1:0] w;
    int unsigned       off;
    w   = '0;
    off = word_off(t, b, i);
    for (int j = 0; j < word_bytes(t); j++) w[8*j+:8] = test.model.mem[t][off+j];
    return ram_encode(t, 64'(w));
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Test sequence
  // -----------------------------------------------------------------------------------------------
  initial begin
    string             name;
    string             names[$];
    od_axis_cfg        cfg;
    od_axis_test       test;
    bit                ok;
    logic [IW+ICW-1:0] w;
    string             m;
    ok = 1'b0;
    if ($test$plusargs("list")) begin
      od_axis_cfg::names(names);
      foreach (names[i]) $display("TEST %s", names[i]);
      $finish;
    end
    if (!$value$plusargs("test=%s", name)) name = "";
    cfg = od_axis_cfg::by_name(name);
    if (cfg == null) begin
      $display("FAIL unknown test '%s'", name);
    end else begin
      test = new(u_if, cfg);
      // A reset edge before the preload: bank state is random until reset acts
      u_if.rst_ni     = 1'b1;
      u_if.axi_req    = '0;
      u_if.x_core_req = '0;
      u_if.y_core_req = '0;
      u_if.fetch_req  = '0;
      #1;
      u_if.rst_ni = 1'b0;
      #1;
      for (int t = 0; t < NumTcm; t++) begin
        for (int b = 0; b < NB; b++) begin
          for (int i = 0; i < bank_words(t); i++) ram_write(t, b, i, model_word(test, t, b, i));
        end
      end
      test.run();
      // Every RAM word against the reference memory, with valid check bits
      for (int t = 0; t < NumTcm && !test.st.failed(); t++) begin
        for (int b = 0; b < NB && !test.st.failed(); b++) begin
          for (int i = 0; i < bank_words(t) && !test.st.failed(); i++) begin
            w = ram_read(t, b, i);
            m = test.model.check_word(t, word_off(t, b, i), ram_data(t, w), word_bytes(t));
            if (m != "") test.st.error({"RAM at the end: ", m});
            if (w != ram_encode(t, ram_data(t, w))) begin
              test.st.error($sformatf("RAM check bits not valid at TCM %0d", t));
            end
          end
        end
      end
      ok = test.report();
    end
    $display("RESULT: %s %s/%s", ok ? "PASS" : "FAIL", Variant, name);
    $finish;
  end
endmodule
