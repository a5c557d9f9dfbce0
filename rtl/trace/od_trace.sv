// od_trace: instruction trace encoder (doc/trace.rst).
// Function: structural top of the unit: od_trace_in (input register, classification, filter
// compares), od_trace_ev (event former, event queue, drops, stall hold, timestamps),
// od_trace_ser (one packet per cycle), od_trace_pack (64-bit words), od_trace_sink (word FIFO,
// trace RAM, trace port), od_trace_regs (registers, core-local port) and od_trace_apb (debug APB
// window with its crossings), connected by the reset-domain handshake u_apb_hs with its
// combined reset u_rst_both. The pad request completes the last partial word when the trace is
// disabled or TRCTRL.FLUSH was written, once nothing else is on its way.
// Latency: a record on retire_i reaches the event queue after two cycles, the serializer's output
// after three, the packer after four (doc/trace.rst, Throughput and figures).
// Handshakes: the register port as od_irq_pkg::od_reg_req_t (always accepted; read data in the
// request cycle, RAM data in the response cycle through late_o); APB4 in the debug domain;
// trace_o/trace_ready_i valid/ready with valid independent of ready; hold_o is a register.
module od_trace
  import od_pkg::*;
  import od_trace_pkg::*;
#(
    parameter od_cfg_t Cfg       = OD_CFG_NPU_CONTROL,
    parameter type     reg_req_t = od_irq_pkg::od_reg_req_t,
    parameter type     apb_req_t = od_apb_pkg::apb_req_t,
    parameter type     apb_rsp_t = od_apb_pkg::apb_rsp_t
) (
    // Core clock domain
    input  logic                               clk_i,            // core clock
    input  logic                               rst_ni,           // core reset
    // Retire port and core state
    input  od_retire_bundle_t                  retire_i,         // od_retire_port records
    input  logic                               halted_i,         // od_retire_port halted_o
    input  logic              [           1:0] priv_i,           // od_core trc_priv_o
    input  word_t             [NUM_HWLOOP-1:0] lp_start_i,       // od_core trc_lp_start_o
    input  word_t             [NUM_HWLOOP-1:0] lp_end_i,         // od_core trc_lp_end_o
    input  word_t             [NUM_HWLOOP-1:0] lp_count_i,       // od_core trc_lp_count_o
    // Core-local register port
    input  reg_req_t                           reg_req_i,        // LSU register request
    output word_t                              reg_rdata_o,      // register read data
    output logic                               late_o,           // response carries RAM data
    output word_t                              late_rdata_o,     // ... this word
    // Issue hold (stall mode)
    output logic                               hold_o,           // hold issue
    // Trace port
    output od_trace_port_t                     trace_o,          // trace words
    input  logic                               trace_ready_i,    // the funnel takes a word
    // Debug APB window (debug clock domain)
    input  logic                               dbg_clk_i,        // debug clock
    input  logic                               dbg_rst_ni,       // debug reset
    input  logic                               dbg_core_rst_ni,  // debug reset in the core clock
    input  logic                               test_mode_i,      // scan test: reset cells bypass
    input  logic                               dbg_live_i,       // 0: debug reset (synchronized)
    input  apb_req_t                           apb_req_i,        // APB request of the window
    output apb_rsp_t                           apb_rsp_o         // APB response
);

  localparam int unsigned Words = Cfg.trace_ram_bytes / 8;
  localparam int unsigned AddrW = $clog2(Words);

  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_trace: illegal configuration");
  end

  // ---------------------------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------------------------
  od_trace_ctrl_t                  ctrl;
  od_trace_lp_t   [NUM_HWLOOP-1:0] lp_in;
  od_trace_rec_t  [  NUM_SLOT-1:0] rec;
  logic                            halted;
  logic                            priv_m;
  logic                            priv_after_m;
  od_trace_lp_t   [NUM_HWLOOP-1:0] lp;

  for (genvar l = 0; l < NUM_HWLOOP; l++) begin : g_lp
    assign lp_in[l].start = lp_start_i[l];
    assign lp_in[l].lend  = lp_end_i[l];
    assign lp_in[l].count = lp_count_i[l];
  end

  od_trace_in u_in (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .retire_i      (retire_i),
      .halted_i      (halted_i),
      .priv_i        (priv_i),
      .lp_i          (lp_in),
      .start_i       (ctrl.start),
      .stop_i        (ctrl.stop),
      .rec_o         (rec),
      .halted_o      (halted),
      .priv_m_o      (priv_m),
      .priv_after_m_o(priv_after_m),
      .lp_o          (lp)
  );

  // ---------------------------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------------------------
  logic                          ev_valid;
  logic                          ev_ready;
  od_trace_ev_t                  ev;
  od_trace_lp_t [NUM_HWLOOP-1:0] ev_lp;
  logic         [ EVQ_CNT_W-1:0] level;
  logic                          ev_busy;
  logic         [           3:0] lost_n;
  logic         [      TS_W-1:0] ts;

  od_trace_ev u_ev (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctrl_i        (ctrl),
      .rec_i         (rec),
      .halted_i      (halted),
      .priv_m_i      (priv_m),
      .priv_after_m_i(priv_after_m),
      .lp_i          (lp),
      .ev_valid_o    (ev_valid),
      .ev_ready_i    (ev_ready),
      .ev_o          (ev),
      .ev_lp_o       (ev_lp),
      .level_o       (level),
      .busy_o        (ev_busy),
      .hold_o        (hold_o),
      .lost_n_o      (lost_n),
      .ts_o          (ts)
  );

  // ---------------------------------------------------------------------------------------------
  // Serializer and packer
  // ---------------------------------------------------------------------------------------------
  logic                 pkt_valid;
  logic                 pkt_ready;
  od_trace_pkt_t        pkt;
  logic                 ser_busy;
  logic                 word_valid;
  logic                 word_ready;
  logic          [63:0] word;
  logic                 pack_empty;
  logic                 flush;
  logic                 flush_q;
  logic                 pad;

  od_trace_ser u_ser (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ev_valid_i (ev_valid),
      .ev_ready_o (ev_ready),
      .ev_i       (ev),
      .ev_lp_i    (ev_lp),
      .pkt_valid_o(pkt_valid),
      .pkt_ready_i(pkt_ready),
      .pkt_o      (pkt),
      .busy_o     (ser_busy)
  );

  // Pad once nothing is queued before the packer: while disabled, or after TRCTRL.FLUSH
  assign pad = (!ctrl.en || flush_q) && !ev_valid && !ser_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_flush_q
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else if (flush) begin
      flush_q <= 1'b1;
    end else if (pad) begin
      flush_q <= 1'b0;
    end
  end

  od_trace_pack u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pkt_valid_i (pkt_valid),
      .pkt_ready_o (pkt_ready),
      .pkt_i       (pkt),
      .pad_i       (pad),
      .word_valid_o(word_valid),
      .word_ready_i(word_ready),
      .word_o      (word),
      .empty_o     (pack_empty)
  );

  // ---------------------------------------------------------------------------------------------
  // Sink
  // ---------------------------------------------------------------------------------------------
  logic             wptr_we;
  logic [AddrW-1:0] wptr_wdata;
  logic             rd_req;
  logic [AddrW-1:0] rd_addr;
  logic [     63:0] rd_data;
  logic [AddrW-1:0] wptr;
  logic             wrap;
  logic             full;
  logic             sink_busy;

  od_trace_sink #(
      .Cfg(Cfg)
  ) u_sink (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sink_port_i  (ctrl.sink_port),
      .ram_stop_i   (ctrl.ram_stop),
      .wptr_we_i    (wptr_we),
      .wptr_wdata_i (wptr_wdata),
      .word_valid_i (word_valid),
      .word_ready_o (word_ready),
      .word_i       (word),
      .rd_req_i     (rd_req),
      .rd_addr_i    (rd_addr),
      .rd_data_o    (rd_data),
      .trace_o      (trace_o),
      .trace_ready_i(trace_ready_i),
      .wptr_o       (wptr),
      .wrap_o       (wrap),
      .full_o       (full),
      .busy_o       (sink_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Registers and the APB window
  // ---------------------------------------------------------------------------------------------
  logic              hs_idle;  // the handshake can start an access
  logic              hs_start;  // od_trace_apb starts an access
  od_trace_apb_req_t hs_req;  // the access word, bridge side
  logic              hs_end;  // the access ends
  logic              hs_ok;  // ... with the block's answer
  od_trace_apb_rsp_t hs_rsp;  // the answer, bridge side
  logic              hs_live;  // the register block is out of reset (synchronized)
  logic              apb_ready;  // the register block can take an access
  logic              apb_take;  // it takes the access
  od_trace_apb_req_t apb_req;  // the access word, block side
  logic              apb_busy;  // the taken access is answered
  logic              apb_done;  // the answer is given
  od_trace_apb_rsp_t apb_rsp;  // the answer, block side
  logic              rst_both_n;  // core and debug reset together (od_rst_both)
  logic              busy;

  // The tag registers and synchronizers of the handshake are reset only while both resets are
  // asserted, through the combined reset, which asserts and releases at clock edges.
  od_rst_both #(
      .Stages(2)
  ) u_rst_both (
      .clk_i      (clk_i),
      .rst_a_ni   (rst_ni),
      .rst_b_ni   (dbg_core_rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_both_n)
  );

  assign busy = ev_busy || ser_busy || !pack_empty || sink_busy;

  od_trace_regs #(
      .Cfg      (Cfg),
      .reg_req_t(reg_req_t)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reg_req_i   (reg_req_i),
      .reg_rdata_o (reg_rdata_o),
      .late_o      (late_o),
      .late_rdata_o(late_rdata_o),
      .apb_ready_o (apb_ready),
      .apb_take_i  (apb_take),
      .apb_req_i   (apb_req),
      .apb_busy_i  (apb_busy),
      .apb_done_o  (apb_done),
      .apb_rsp_o   (apb_rsp),
      .ctrl_o      (ctrl),
      .flush_o     (flush),
      .wptr_we_o   (wptr_we),
      .wptr_wdata_o(wptr_wdata),
      .rd_req_o    (rd_req),
      .rd_addr_o   (rd_addr),
      .rd_data_i   (rd_data),
      .busy_i      (busy),
      .level_i     (level),
      .hold_i      (hold_o),
      .lost_n_i    (lost_n),
      .ts_i        (ts),
      .wptr_i      (wptr),
      .wrap_i      (wrap),
      .full_i      (full)
  );

  od_trace_apb #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_apb (
      .dbg_clk_i      (dbg_clk_i),
      .dbg_rst_ni     (dbg_rst_ni),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .clk_i          (clk_i),
      .dbg_core_rst_ni(dbg_core_rst_ni),
      .hs_idle_i      (hs_idle),
      .hs_start_o     (hs_start),
      .hs_req_o       (hs_req),
      .hs_end_i       (hs_end),
      .hs_ok_i        (hs_ok),
      .hs_rsp_i       (hs_rsp),
      .hs_live_i      (hs_live)
  );

  // Reset-domain handshake (doc/common.rst): the bridge's core side (debug reset) is the
  // requester, the register block (core reset) the responder, which sees the debug reset as the
  // debug unit's synchronizer gives it (dbg_live_i).
  /* verilator lint_off PINCONNECTEMPTY */
  od_rdc_handshake #(
      .ReqW  ($bits(od_trace_apb_req_t)),
      .RspW  ($bits(od_trace_apb_rsp_t)),
      .Stages(2)
  ) u_apb_hs (
      .clk_i         (clk_i),
      .rst_src_ni    (dbg_core_rst_ni),
      .rst_dst_ni    (rst_ni),
      .rst_both_ni   (rst_both_n),
      .src_idle_o    (hs_idle),
      .src_start_i   (hs_start),
      .src_req_i     (hs_req),
      .src_busy_o    (),
      .src_end_o     (hs_end),
      .src_ok_o      (hs_ok),
      .src_rsp_o     (hs_rsp),
      .src_dst_live_o(hs_live),
      .dst_src_live_i(dbg_live_i),
      .dst_ready_i   (apb_ready),
      .dst_take_o    (apb_take),
      .dst_req_o     (apb_req),
      .dst_busy_o    (apb_busy),
      .dst_done_i    (apb_done),
      .dst_rsp_i     (apb_rsp)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_trace_port_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ctrl.sink_port |-> !trace_o.valid)
  else $error("od_trace: trace port valid with the RAM sink selected");
  a_trace_hold_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_o |-> $past(ctrl.stall))
  else $error("od_trace: issue hold without stall mode");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
