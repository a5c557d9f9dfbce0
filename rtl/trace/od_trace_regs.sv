// od_trace_regs: registers of the instruction trace encoder (doc/trace.rst, Registers) with the
// core-local port and the core side of the APB port.
// Function: decodes the core-local request (offsets 0x3300 to 0x332C and the RAM window 0x8000
// up) and the APB access (window offsets 0x000 to 0x02C); both are served in one cycle
// (doc/trace.rst, Core-local and APB accesses): reads return the registers of the cycle's start,
// writes act at its end, the core-local store's enabled bytes over the APB word. The core-local
// access never waits; an APB TRRDATA read waits one cycle for a core-local RAM read (one port).
// Register data in the request cycle (reg_rdata_o, registered by od_irq_regs), RAM data (window,
// TRRDATA) in the next one (late_o, late_rdata_o). The APB access comes from the responder side
// of the reset-domain handshake (od_rdc_handshake in od_trace), which holds the access word and
// the answer for od_trace_apb (debug reset).
// Latency: register reads in the request cycle; RAM reads one cycle; an APB access is taken in
// the cycle the handshake presents it (TRRDATA at most one cycle later), answered the next.
// Handshakes: reg_req_i valid for one cycle, always accepted; apb_take_i only with apb_ready_o,
// the answer (apb_done_o, apb_rsp_o) in the next cycle.
// Resets: rst_ni (core); the debug reset reaches the APB accesses only through the handshake
// (the debug unit's synchronizer), at clock edges, so a debug reset never changes a register or
// a core-bound output between edges.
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

  // Register index: offset bits [5:2]; the map (0x00 to TR_LAST) fits 2^RegW words
  localparam int unsigned RegW = 4;
  localparam int unsigned NumRegs = 2 ** RegW;

  if (!od_irq_pkg::irq_trc_fits(Cfg)) begin : g_check_window
    $error("od_trace_regs: the trace RAM does not fit its core-local window");
  end
  if ((int'(TR_LAST) >> 2) >= NumRegs) begin : g_check_map
    $error("od_trace_regs: the register map does not fit the register index");
  end

  // The index of a register offset (the offset's other bits are 0 for a register: unused)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned rix(logic [7:0] o);
    return int'(o[RegW+1:2]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Register indexes
  localparam int unsigned RegCtrl = rix(TR_CTRL);
  localparam int unsigned RegStat = rix(TR_STAT);
  localparam int unsigned RegLost = rix(TR_LOST);
  localparam int unsigned RegSync = rix(TR_SYNC);
  localparam int unsigned RegTspre = rix(TR_TSPRE);
  localparam int unsigned RegTs = rix(TR_TS);
  localparam int unsigned RegStart = rix(TR_START);
  localparam int unsigned RegStop = rix(TR_STOP);
  localparam int unsigned RegWptr = rix(TR_WPTR);
  localparam int unsigned RegRamsz = rix(TR_RAMSZ);
  localparam int unsigned RegRaddr = rix(TR_RADDR);

  function automatic word_t merge(word_t old, word_t nw, logic [3:0] m);
    word_t r;
    for (int i = 0; i < 4; i++) begin
      r[8*i+:8] = m[i] ? nw[8*i+:8] : old[8*i+:8];
    end
    return r;
  endfunction

  // The value a register takes when both ports may write it in one cycle: the APB word over the
  // old value, then the core-local store's enabled bytes over that
  function automatic word_t wr_word(word_t old, logic a_on, word_t a_word, logic c_on,
                                    word_t c_word, logic [3:0] c_mask);
    return merge(a_on ? a_word : old, c_word, c_on ? c_mask : 4'h0);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Decode of the core-local request (never waits)
  // ---------------------------------------------------------------------------------------------
  logic  [15:0] c_off;
  logic         c_reg;  // core-local request to a register
  logic         c_win;  // core-local read of the RAM window
  logic  [ 7:0] c_roff;  // its register offset
  logic         c_wr;  // core-local register write
  logic         c_rdata;  // core-local TRRDATA read
  logic         c_ram;  // core-local read of the RAM (window or TRRDATA)
  word_t        c_wbytes;  // the store's enabled bytes, the others 0 (write-1 actions)

  assign c_off = 16'(reg_req_i.addr & (Cfg.periph_bytes - 1));
  assign c_reg = reg_req_i.valid && od_irq_pkg::irq_trc_mapped(Cfg, reg_req_i.addr);
  assign c_win = reg_req_i.valid && !reg_req_i.we && od_irq_pkg::irq_trcram_mapped(
      Cfg, reg_req_i.addr
  );
  assign c_roff = {c_off[7:2], 2'b00};
  assign c_wr = c_reg && reg_req_i.we;
  assign c_rdata = c_reg && !reg_req_i.we && (c_roff == TR_RDATA);
  assign c_ram = c_win || c_rdata;
  assign c_wbytes = merge('0, reg_req_i.wdata, reg_req_i.be);

  logic [7:0] a_roff;  // its register offset
  logic       a_map;  // ... is in the register map
  logic       a_ram;  // ... is a TRRDATA read
  logic       a_take;  // the APB access is taken
  logic       a_reg;  // ... and is a register access
  logic       a_wr;  // ... a register write
  logic       a_rdata;  // ... a TRRDATA read

  assign a_roff = apb_req_i.off[7:0];
  assign a_map = (apb_req_i.off[10:8] == 3'd0) && (a_roff <= TR_LAST) && (a_roff[1:0] == 2'b00);
  assign a_ram = a_map && !apb_req_i.we && (a_roff == TR_RDATA);
  // The handshake takes the access it presents when apb_ready_o; only a TRRDATA read waits, for
  // a cycle without a core-local trace-RAM read
  assign apb_ready_o = !(a_ram && c_ram);
  assign a_take = apb_take_i;
  assign a_reg = a_take && a_map;
  assign a_wr = a_reg && apb_req_i.we;
  assign a_rdata = a_take && a_ram;

  // Write strobes of each port, one bit per register index
  logic [NumRegs-1:0] c_we;  // core-local write
  logic [NumRegs-1:0] a_we;  // APB write
  logic [NumRegs-1:0] we;  // either

  assign c_we = c_wr ? (NumRegs'(1) << c_roff[RegW+1:2]) : '0;
  assign a_we = a_wr ? (NumRegs'(1) << a_roff[RegW+1:2]) : '0;
  assign we   = c_we | a_we;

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

  // Merged write words: each register takes its own bits
  /* verilator lint_off UNUSEDSIGNAL */
  word_t       ctrl_wr;
  word_t       sync_wr;
  word_t       tspre_wr;
  word_t       start_wr;
  word_t       stop_wr;
  word_t       wptr_wr;
  word_t       raddr_wr;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t       a_wdata;  // the APB write word
  word_t       c_wdata;  // the core-local store's lanes
  logic  [3:0] c_be;  // ... its byte enables

  assign a_wdata = apb_req_i.wdata;
  assign c_wdata = reg_req_i.wdata;
  assign c_be = reg_req_i.be;
  assign ctrl_wr = wr_word(ctrl_q, a_we[RegCtrl], a_wdata, c_we[RegCtrl], c_wdata, c_be);
  assign sync_wr = wr_word({16'd0, sync_q}, a_we[RegSync], a_wdata, c_we[RegSync], c_wdata, c_be);
  assign tspre_wr = wr_word(
      {16'd0, tspre_q}, a_we[RegTspre], a_wdata, c_we[RegTspre], c_wdata, c_be
  );
  assign start_wr = wr_word(
      {start_q, 1'b0}, a_we[RegStart], a_wdata, c_we[RegStart], c_wdata, c_be
  );
  assign stop_wr = wr_word({stop_q, 1'b0}, a_we[RegStop], a_wdata, c_we[RegStop], c_wdata, c_be);
  assign wptr_wr = wr_word(32'(wptr_i) << 3, a_we[RegWptr], a_wdata, c_we[RegWptr], c_wdata, c_be);
  assign raddr_wr = wr_word(
      32'(raddr_q) << 2, a_we[RegRaddr], a_wdata, c_we[RegRaddr], c_wdata, c_be
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_cfg_q
    if (!rst_ni) begin
      ctrl_q  <= CTRL_RESET;
      sync_q  <= SYNC_RESET;
      tspre_q <= '0;
      start_q <= '0;
      stop_q  <= '0;
    end else begin
      if (we[RegCtrl]) begin
        ctrl_q <= ctrl_wr & CtrlMask;
      end
      if (we[RegSync]) begin
        sync_q <= sync_wr[15:0];
      end
      if (we[RegTspre]) begin
        tspre_q <= tspre_wr[15:0];
      end
      if (we[RegStart]) begin
        start_q <= start_wr[31:1];
      end
      if (we[RegStop]) begin
        stop_q <= stop_wr[31:1];
      end
    end
  end

  // Write-1 actions: either port's 1 acts
  logic ovf_clr;  // TRSTAT.OVF written 1
  logic a_flush;  // TRCTRL.FLUSH written 1 by the APB
  logic c_flush;  // ... by the core-local store

  assign ovf_clr = (a_we[RegStat] && a_wdata[STAT_OVF]) || (c_we[RegStat] && c_wbytes[STAT_OVF]);
  assign a_flush = a_we[RegCtrl] && a_wdata[CTRL_FLUSH];
  assign c_flush = c_we[RegCtrl] && c_wbytes[CTRL_FLUSH];
  assign flush_o = a_flush || c_flush;

  // Status: overflow flag and lost count; the RAM read address (a write of TRRADDR takes
  // precedence over the advance of a TRRDATA read, and at most one port reads TRRDATA per cycle)
  logic [LOST_W:0] lost_sum;
  logic            rd_rdata;  // a TRRDATA read by either port

  assign lost_sum = {1'b0, lost_q} + (LOST_W + 1)'(lost_n_i);
  assign rd_rdata = c_rdata || a_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stat_q
    if (!rst_ni) begin
      ovf_q   <= 1'b0;
      lost_q  <= '0;
      raddr_q <= '0;
    end else begin
      if (lost_n_i != '0) begin
        ovf_q <= 1'b1;
      end else if (ovf_clr) begin
        ovf_q <= 1'b0;
      end
      if (we[RegLost]) begin
        lost_q <= '0;
      end else if (lost_n_i != '0) begin
        lost_q <= lost_sum[LOST_W] ? '1 : lost_sum[LOST_W-1:0];
      end
      if (we[RegRaddr]) begin
        raddr_q <= raddr_wr[RamBytesW-1:2];
      end else if (rd_rdata) begin
        raddr_q <= raddr_q + 1'b1;
      end
    end
  end

  assign wptr_we_o    = we[RegWptr];
  assign wptr_wdata_o = wptr_wr[RamBytesW-1:3];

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
  // Read data: the register values of the cycle's start, one read multiplexer per port
  // ---------------------------------------------------------------------------------------------
  word_t [NumRegs-1:0] rd_regs;  // register words by index (unlisted indexes 0)
  word_t               stat_rd;
  word_t               c_rd;  // the core-local port's register
  word_t               a_rd;  // the APB port's register

  always_comb begin : p_stat_rd
    stat_rd                        = '0;
    stat_rd[STAT_BUSY]             = busy_i;
    stat_rd[STAT_OVF]              = ovf_q;
    stat_rd[STAT_FULL]             = full_i;
    stat_rd[STAT_WRAP]             = wrap_i;
    stat_rd[STAT_HOLD]             = hold_i;
    stat_rd[STAT_LEVEL+:EVQ_CNT_W] = level_i;
  end

  always_comb begin : p_rd_regs
    rd_regs           = '0;
    rd_regs[RegCtrl]  = ctrl_q;
    rd_regs[RegStat]  = stat_rd;
    rd_regs[RegLost]  = lost_q;
    rd_regs[RegSync]  = {16'd0, sync_q};
    rd_regs[RegTspre] = {16'd0, tspre_q};
    rd_regs[RegTs]    = ts_i;
    rd_regs[RegStart] = {start_q, 1'b0};
    rd_regs[RegStop]  = {stop_q, 1'b0};
    rd_regs[RegWptr]  = 32'(wptr_i) << 3;
    rd_regs[RegRamsz] = Cfg.trace_ram_bytes;
    rd_regs[RegRaddr] = 32'(raddr_q) << 2;
  end

  assign c_rd        = rd_regs[c_roff[RegW+1:2]];
  assign a_rd        = rd_regs[a_roff[RegW+1:2]];
  assign reg_rdata_o = c_reg ? c_rd : '0;

  // ---------------------------------------------------------------------------------------------
  // RAM reads: the window (core-local) and TRRDATA (either port, never both in one cycle)
  // ---------------------------------------------------------------------------------------------
  // Window offset: bits [1:0] select a byte lane inside the word (the LSU's)
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RamBytesW-1:0] win_off;
  /* verilator lint_on UNUSEDSIGNAL */

  assign win_off   = RamBytesW'(c_off - od_irq_pkg::IRQ_OFF_TRCRAM);
  assign rd_req_o  = c_win || rd_rdata;
  assign rd_addr_o = c_win ? win_off[RamBytesW-1:3] : raddr_q[RamBytesW-1:3];

  logic late_q;  // the core-local request of last cycle read the RAM
  logic half_q;  // the upper half of the word read last

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_late_q
    if (!rst_ni) begin
      late_q <= 1'b0;
    end else begin
      late_q <= c_ram;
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
  // goes to the handshake's answer register in the cycle after the take (apb_busy_i). The take
  // cycle had no core-local RAM read (apb_ready_o), so half_q and rd_data_i of that next cycle
  // are this access's.
  // ---------------------------------------------------------------------------------------------
  logic              a_late_q;  // the access being answered reads the RAM
  od_trace_apb_rsp_t a_rsp_q;

  always_ff @(posedge clk_i) begin : p_apb_data_q
    if (a_take) begin
      a_late_q      <= a_rdata;
      a_rsp_q.err   <= !a_reg;
      a_rsp_q.rdata <= (a_reg && !apb_req_i.we) ? a_rd : '0;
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
  a_regs_one_ram_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(c_ram && a_rdata))
  else $error("od_trace_regs: both ports read the trace RAM in one cycle");
  a_regs_win_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(c_win && c_reg))
  else $error("od_trace_regs: window and register decode overlap");
  // An access is taken only when apb_ready_o allows it, and never while one is answered.
  a_regs_apb_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) a_take |-> apb_ready_o && !apb_busy_i)
  else $error("od_trace_regs: APB access taken beside a core-local RAM read or an answer");
  // The port rule the APB bound rests on: a core-local RAM read (a load) is never followed by
  // another in the next cycle.
  a_regs_core_ram_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) c_ram |=> !c_ram)
  else $error("od_trace_regs: core-local trace RAM reads in consecutive cycles");
  // Bound of the APB wait at this block: only a TRRDATA read is refused, and never in two
  // cycles running (the handshake presents the access until it is taken).
  a_regs_apb_wait_ram :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !apb_ready_o |=> apb_ready_o)
  else $error("od_trace_regs: APB TRRDATA read refused in two cycles running");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
