// od_trace_regs: registers of the instruction trace encoder (doc/trace.rst, Registers) with the
// core-local port and the core side of the APB port.
// Function: decodes the core-local request (offsets 0x3300 to 0x332C and the RAM window 0x8000
// up) and the APB bridge's request (window offsets 0x000 to 0x02C), applies writes at the end of
// the request cycle (core-local byte enables; APB whole words), returns register read data in the
// request cycle (reg_rdata_o, registered by od_irq_regs) and RAM data (window and TRRDATA) in the
// next one (late_o, late_rdata_o). The core-local port always wins; the APB access waits in a
// cycle with a core-local request. The APB access comes from the responder side of the
// reset-domain handshake (od_rdc_handshake in od_trace), which holds the access word and the
// answer for od_trace_apb (debug reset).
// Latency: register reads in the request cycle; RAM reads one cycle; the APB answer in the cycle
// after the take.
// Handshakes: reg_req_i valid for one cycle, always accepted; apb_take_i in a cycle with
// apb_ready_o (no core-local request), the answer (apb_done_o, apb_rsp_o) in the next cycle.
// Resets: rst_ni (core); the debug reset reaches the APB accesses only through the handshake
// (dbg_live_i of od_trace, the debug unit's synchronizer), at clock edges, so a debug reset never
// changes a register or a core-bound output between edges.
module od_trace_regs
  import od_pkg::*;
  import od_trace_pkg::*;
#(
    parameter  od_cfg_t     Cfg       = OD_CFG_NPU_CONTROL,
    parameter  type         reg_req_t = od_irq_pkg::od_reg_req_t,
    localparam int unsigned Words     = Cfg.trace_ram_bytes / 8,
    localparam int unsigned AddrW     = $clog2(Words)
) (
    input  logic                              clk_i,         // core clock
    input  logic                              rst_ni,        // asynchronous reset, active low
    // Core-local port (the LSU's register request)
    input  reg_req_t                          reg_req_i,     // request
    output word_t                             reg_rdata_o,   // register read data, request cycle
    output logic                              late_o,        // this cycle's response is RAM data
    output word_t                             late_rdata_o,  // ... this word
    // APB accesses (responder side of the reset-domain handshake)
    output logic                              apb_ready_o,   // an access can be taken
    input  logic                              apb_take_i,    // the access is taken
    input  od_trace_apb_req_t                 apb_req_i,     // the access
    input  logic                              apb_busy_i,    // the taken access is answered
    output logic                              apb_done_o,    // the answer, this cycle
    output od_trace_apb_rsp_t                 apb_rsp_o,     // its data and error
    // Control
    output od_trace_ctrl_t                    ctrl_o,        // fields of the encoder
    output logic                              flush_o,       // TRCTRL.FLUSH written 1
    output logic                              wptr_we_o,     // TRWPTR write
    output logic              [    AddrW-1:0] wptr_wdata_o,  // its word index
    // RAM read port (od_trace_sink)
    output logic                              rd_req_o,      // read a word
    output logic              [    AddrW-1:0] rd_addr_o,     // its index
    input  logic              [         63:0] rd_data_i,     // the word, next cycle
    // Status
    input  logic                              busy_i,        // TRSTAT.BUSY
    input  logic              [EVQ_CNT_W-1:0] level_i,       // event queue level
    input  logic                              hold_i,        // stall mode holds issue
    input  logic              [          3:0] lost_n_i,      // packets dropped this cycle
    input  logic              [     TS_W-1:0] ts_i,          // timestamp counter
    input  logic              [    AddrW-1:0] wptr_i,        // RAM write pointer
    input  logic                              wrap_i,        // wrap flag
    input  logic                              full_i         // full flag
);

  localparam int unsigned RamBytesW = AddrW + 3;

  if (!od_irq_pkg::irq_trc_fits(Cfg)) begin : g_check_window
    $error("od_trace_regs: the trace RAM does not fit its core-local window");
  end

  // ---------------------------------------------------------------------------------------------
  // Decode of both ports into one access
  // ---------------------------------------------------------------------------------------------
  logic  [15:0] c_off;
  logic         c_reg;  // core-local request to a register
  logic         c_win;  // core-local read of the RAM window
  logic         a_take;  // the APB access is taken
  logic         a_reg;  // APB request to a register (taken)
  logic         acc;  // a register access this cycle
  logic         wr;
  logic  [ 7:0] off;
  logic  [ 3:0] be;
  word_t        wdata;

  assign c_off = 16'(reg_req_i.addr & (Cfg.periph_bytes - 1));
  assign c_reg = reg_req_i.valid && od_irq_pkg::irq_trc_mapped(Cfg, reg_req_i.addr);
  assign c_win = reg_req_i.valid && !reg_req_i.we && od_irq_pkg::irq_trcram_mapped(
      Cfg, reg_req_i.addr
  );
  // ---------------------------------------------------------------------------------------------
  // APB accesses: the handshake takes an access from its settled synchronized state when no
  // core-local request is in the cycle (apb_ready_o) and no access is being answered; the take
  // may pulse while the core reset asserts, and drives only flops that reset holds and the
  // answer staging below, which is read only in the cycle after a take.
  // ---------------------------------------------------------------------------------------------
  assign apb_ready_o = !reg_req_i.valid;
  assign a_take = apb_take_i;
  assign a_reg = a_take && (apb_req_i.off[10:8] == 3'd0) &&
      (apb_req_i.off[7:0] <= TR_LAST) && (apb_req_i.off[1:0] == 2'b00);
  assign acc = c_reg || a_reg;
  assign wr = c_reg ? reg_req_i.we : (a_reg && apb_req_i.we);
  assign off = c_reg ? {c_off[7:2], 2'b00} : apb_req_i.off[7:0];
  assign be = c_reg ? reg_req_i.be : 4'hF;
  assign wdata = c_reg ? reg_req_i.wdata : apb_req_i.wdata;

  function automatic word_t merge(word_t old, word_t nw, logic [3:0] m);
    word_t r;
    for (int i = 0; i < 4; i++) begin
      r[8*i+:8] = m[i] ? nw[8*i+:8] : old[8*i+:8];
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  word_t                 ctrl_q;  // TRCTRL bits as stored (FLUSH not stored)
  logic                  ovf_q;
  logic  [   LOST_W-1:0] lost_q;
  logic  [         15:0] sync_q;
  logic  [         15:0] tspre_q;
  logic  [         31:1] start_q;
  logic  [         31:1] stop_q;
  logic  [RamBytesW-1:2] raddr_q;

  localparam word_t CtrlMask = word_t'((1 << CTRL_EN) | (1 << CTRL_SINK) | (1 << CTRL_RAMMODE) |
                                       (1 << CTRL_STALL) | (1 << CTRL_TSEN) |
                                       (3 << CTRL_FILT) | (1 << CTRL_PRIVM) | (1 << CTRL_PRIVU));

  logic we_ctrl;
  logic we_stat;
  logic we_lost;
  logic we_sync;
  logic we_tspre;
  logic we_start;
  logic we_stop;
  logic we_raddr;
  logic rd_rdata;  // TRRDATA read

  assign we_ctrl  = acc && wr && (off == TR_CTRL);
  assign we_stat  = acc && wr && (off == TR_STAT);
  assign we_lost  = acc && wr && (off == TR_LOST);
  assign we_sync  = acc && wr && (off == TR_SYNC);
  assign we_tspre = acc && wr && (off == TR_TSPRE);
  assign we_start = acc && wr && (off == TR_START);
  assign we_stop  = acc && wr && (off == TR_STOP);
  assign we_raddr = acc && wr && (off == TR_RADDR);
  assign rd_rdata = acc && !wr && (off == TR_RDATA);
  // Merged write words: each register takes its own bits
  /* verilator lint_off UNUSEDSIGNAL */

  word_t ctrl_wr;
  word_t sync_wr;
  word_t tspre_wr;
  word_t start_wr;
  word_t stop_wr;
  word_t raddr_wr;
  word_t stat_wr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctrl_wr  = merge(ctrl_q, wdata, be);
  assign sync_wr  = merge({16'd0, sync_q}, wdata, be);
  assign tspre_wr = merge({16'd0, tspre_q}, wdata, be);
  assign start_wr = merge({start_q, 1'b0}, wdata, be);
  assign stop_wr  = merge({stop_q, 1'b0}, wdata, be);
  assign raddr_wr = merge(32'(raddr_q) << 2, wdata, be);
  assign stat_wr  = merge('0, wdata, be);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_cfg_q
    if (!rst_ni) begin
      ctrl_q  <= CTRL_RESET;
      sync_q  <= SYNC_RESET;
      tspre_q <= '0;
      start_q <= '0;
      stop_q  <= '0;
    end else begin
      if (we_ctrl) begin
        ctrl_q <= ctrl_wr & CtrlMask;
      end
      if (we_sync) begin
        sync_q <= sync_wr[15:0];
      end
      if (we_tspre) begin
        tspre_q <= tspre_wr[15:0];
      end
      if (we_start) begin
        start_q <= start_wr[31:1];
      end
      if (we_stop) begin
        stop_q <= stop_wr[31:1];
      end
    end
  end

  // Status: overflow flag and lost count; the RAM read address
  logic [LOST_W:0] lost_sum;

  assign lost_sum = {1'b0, lost_q} + (LOST_W + 1)'(lost_n_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stat_q
    if (!rst_ni) begin
      ovf_q   <= 1'b0;
      lost_q  <= '0;
      raddr_q <= '0;
    end else begin
      if (lost_n_i != '0) begin
        ovf_q <= 1'b1;
      end else if (we_stat && stat_wr[STAT_OVF]) begin
        ovf_q <= 1'b0;
      end
      if (we_lost) begin
        lost_q <= '0;
      end else if (lost_n_i != '0) begin
        lost_q <= lost_sum[LOST_W] ? '1 : lost_sum[LOST_W-1:0];
      end
      if (we_raddr) begin
        raddr_q <= raddr_wr[RamBytesW-1:2];
      end else if (rd_rdata) begin
        raddr_q <= raddr_q + 1'b1;
      end
    end
  end

  assign flush_o      = we_ctrl && ctrl_wr[CTRL_FLUSH];
  assign wptr_we_o    = acc && wr && (off == TR_WPTR);
  assign wptr_wdata_o = wdata[RamBytesW-1:3];

  always_comb begin : p_ctrl
    ctrl_o             = '0;
    ctrl_o.en          = ctrl_q[CTRL_EN];
    ctrl_o.sink_port   = ctrl_q[CTRL_SINK];
    ctrl_o.ram_stop    = ctrl_q[CTRL_RAMMODE];
    ctrl_o.stall       = ctrl_q[CTRL_STALL];
    ctrl_o.ts_en       = ctrl_q[CTRL_TSEN];
    ctrl_o.filt        = od_trace_filt_e'(ctrl_q[CTRL_FILT+:2]);
    ctrl_o.priv_m      = ctrl_q[CTRL_PRIVM];
    ctrl_o.priv_u      = ctrl_q[CTRL_PRIVU];
    ctrl_o.sync_period = sync_q;
    ctrl_o.ts_pre      = tspre_q;
    ctrl_o.start       = start_q;
    ctrl_o.stop        = stop_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------------
  word_t rdata;

  always_comb begin : p_rdata
    rdata = '0;
    unique case (off)
      TR_CTRL:  rdata = ctrl_q;
      TR_STAT: begin
        rdata[STAT_BUSY]             = busy_i;
        rdata[STAT_OVF]              = ovf_q;
        rdata[STAT_FULL]             = full_i;
        rdata[STAT_WRAP]             = wrap_i;
        rdata[STAT_HOLD]             = hold_i;
        rdata[STAT_LEVEL+:EVQ_CNT_W] = level_i;
      end
      TR_LOST:  rdata = lost_q;
      TR_SYNC:  rdata = {16'd0, sync_q};
      TR_TSPRE: rdata = {16'd0, tspre_q};
      TR_TS:    rdata = ts_i;
      TR_START: rdata = {start_q, 1'b0};
      TR_STOP:  rdata = {stop_q, 1'b0};
      TR_WPTR:  rdata = 32'(wptr_i) << 3;
      TR_RAMSZ: rdata = Cfg.trace_ram_bytes;
      TR_RADDR: rdata = 32'(raddr_q) << 2;
      default:  rdata = '0;
    endcase
  end

  assign reg_rdata_o = c_reg ? rdata : '0;

  // ---------------------------------------------------------------------------------------------
  // RAM reads: the window (core-local) and TRRDATA (either port)
  // ---------------------------------------------------------------------------------------------
  // Window offset: bits [1:0] select a byte lane inside the word (the LSU's)
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RamBytesW-1:0] win_off;
  /* verilator lint_on UNUSEDSIGNAL */

  assign win_off   = RamBytesW'(c_off - od_irq_pkg::IRQ_OFF_TRCRAM);
  assign rd_req_o  = c_win || rd_rdata;
  assign rd_addr_o = c_win ? win_off[RamBytesW-1:3] : raddr_q[RamBytesW-1:3];

  logic late_q;  // the core-local request of last cycle read the RAM
  logic half_q;  // its upper half

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_late_q
    if (!rst_ni) begin
      late_q <= 1'b0;
    end else begin
      late_q <= c_win || (c_reg && rd_rdata);
    end
  end

  always_ff @(posedge clk_i) begin : p_half_q
    if (rd_req_o) begin
      half_q <= c_win ? win_off[2] : raddr_q[2];
    end
  end

  assign late_o       = late_q;
  assign late_rdata_o = half_q ? rd_data_i[63:32] : rd_data_i[31:0];

  // ---------------------------------------------------------------------------------------------
  // APB answer: register data in the cycle of the access, RAM data one cycle later; the answer
  // goes to the handshake's answer register in the cycle after the take
  // ---------------------------------------------------------------------------------------------
  logic              a_late_q;  // the access being answered reads the RAM
  od_trace_apb_rsp_t a_rsp_q;

  always_ff @(posedge clk_i) begin : p_apb_data_q
    if (a_take) begin
      a_late_q      <= a_reg && rd_rdata;
      a_rsp_q.err   <= !a_reg;
      a_rsp_q.rdata <= (a_reg && !apb_req_i.we) ? rdata : '0;
    end
  end

  always_comb begin : p_apb_rsp
    apb_rsp_o = a_rsp_q;
    if (a_late_q) begin
      apb_rsp_o.rdata = late_rdata_o;
    end
  end

  assign apb_done_o = apb_busy_i;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_regs_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(c_reg && a_reg))
  else $error("od_trace_regs: both ports access a register in one cycle");
  a_regs_win_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(c_win && c_reg))
  else $error("od_trace_regs: window and register decode overlap");
  // An access is taken only in a cycle without a core-local request, and never while one is
  // being answered.
  a_regs_apb_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_take |-> !reg_req_i.valid && !apb_busy_i)
  else $error("od_trace_regs: APB access taken beside a core-local request or an answer");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
