// od_dbg_apb: APB4 slave of the debug unit, in the debug clock domain (doc/debug.rst).
// Function: decodes every APB access against the register map of od_dbg_pkg. ID, STATUS (the
// synchronized core status), ERR, MEM_ADDR and MEM_CTRL live here and answer without leaving
// the domain; every other register touches core-domain state: its access is sent as one
// od_dbg_req_t through the request crossing and completes when the od_dbg_rsp_t returns. An
// undefined address or direction, partial strobes, a misaligned memory address and an illegal
// MEM_CTRL size end the transfer with PSLVERR at once; a response with an error code does too.
// MEM_DATA accesses advance MEM_ADDR by the access size when auto-increment is set.
// Latency: a local register completes in the second cycle of the access phase (one wait
// state); a core access waits with PREADY low for the two crossings and the core-side
// execution: 6 to 8 cycles at 100 MHz and 400 MHz (doc/debug.rst, Accesses and latency).
// Handshakes: APB4 (PREADY, PRDATA and PSLVERR from registers, PREADY high for one cycle per
// transfer); the request crossing is valid/ready with the word held until taken; responses are
// always taken. One transfer is handled at a time.
module od_dbg_apb
  import od_dbg_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg       = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             apb_req_t = od_apb_pkg::apb_req_t,
    parameter type             apb_rsp_t = od_apb_pkg::apb_rsp_t,
    parameter type             dbg_req_t = od_dbg_pkg::od_dbg_req_t,
    parameter type             dbg_rsp_t = od_dbg_pkg::od_dbg_rsp_t
) (
    // Debug clock domain
    input  logic           clk_i,        // debug clock
    input  logic           rst_ni,       // debug-domain reset, asynchronous, active low
    // APB slave
    input  apb_req_t       apb_req_i,    // PADDR, PSEL, PENABLE, PWRITE, PWDATA, PSTRB
    output apb_rsp_t       apb_rsp_o,    // PREADY, PRDATA, PSLVERR
    // Request crossing (source side)
    output logic           req_valid_o,  // req_o is valid
    input  logic           req_ready_i,  // the crossing takes req_o
    output dbg_req_t       req_o,        // access of core-domain state
    // Response crossing (destination side)
    input  logic           rsp_valid_i,  // rsp_i is valid
    output logic           rsp_ready_o,  // rsp_i is taken
    input  dbg_rsp_t       rsp_i,        // result of the access
    // Core status, synchronized into this domain
    input  od_dbg_status_t status_i      // halted, halt requested, reset flags
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_pkg::od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_dbg_apb: illegal configuration");
  end
  if ((od_apb_pkg::APB_ADDR_W != 16) || (od_apb_pkg::APB_DATA_W != 32)) begin : g_check_apb
    $error("od_dbg_apb: the register map needs a 16-bit address and 32-bit data");
  end
  localparam int unsigned ReqW = $bits(dbg_req_t);
  localparam int unsigned ReqRef = $bits(od_dbg_req_t);
  localparam int unsigned RspW = $bits(dbg_rsp_t);
  localparam int unsigned RspRef = $bits(od_dbg_rsp_t);

  if ((ReqW != ReqRef) || (RspW != RspRef)) begin : g_check_types
    $error("od_dbg_apb: crossing words must have the layout of the od_dbg_pkg structs");
  end
  if (Cfg.lb_lines > LB_MAX_LINES) begin : g_check_lb
    $error("od_dbg_apb: the loop-buffer window holds at most 64 lines");
  end

  localparam int unsigned NumBp = Cfg.num_breakpoints;
  localparam int unsigned NumWp = Cfg.num_watchpoints;
  localparam int unsigned LbLines = Cfg.lb_lines;
  localparam logic [31:0] IdValue = {
    ID_MAGIC, ID_VERSION, 4'($clog2(Cfg.lb_ways)), 8'(LbLines), 4'(NumWp), 4'(NumBp)
  };

  // -----------------------------------------------------------------------------------------------
  // Transfer state
  // -----------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    A_IDLE = 2'd0,  // waiting for an access phase
    A_SEND = 2'd1,  // presenting the request to the crossing
    A_WAIT = 2'd2,  // waiting for the response
    A_DONE = 2'd3   // PREADY high: the transfer completes in this cycle
  } apb_state_e;

  apb_state_e         state_q;
  apb_state_e         state_d;

  // Local registers
  logic        [31:0] mem_addr_q;
  logic        [ 1:0] mem_size_q;
  logic               mem_autoinc_q;
  od_dbg_err_e        err_q;

  // Registered APB response and the request in flight
  logic        [31:0] prdata_q;
  logic               pslverr_q;
  od_dbg_req_t        req_q;
  logic               req_mem_q;  // the request in flight is a MEM_DATA access

  // -----------------------------------------------------------------------------------------------
  // Address decode of the access phase
  // -----------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    DEC_LOCAL = 2'd0,  // answered here
    DEC_CORE  = 2'd1,  // sent to od_dbg_core
    DEC_ERROR = 2'd2   // PSLVERR at once
  } dec_kind_e;

  logic                 access;  // an access phase waits for this slave
  dbg_off_t             off;
  logic                 wr;
  logic          [31:0] wdata;
  dec_kind_e            dec_kind;
  od_dbg_err_e          dec_err;
  od_dbg_space_e        dec_space;
  logic          [31:0] dec_addr;
  logic          [31:0] local_rdata;
  logic                 dec_mem;

  // PPROT carries no meaning for the debug registers
  logic                 unused_pprot;
  assign unused_pprot = ^apb_req_i.pprot;

  assign access       = apb_req_i.psel && apb_req_i.penable && (state_q == A_IDLE);
  assign off          = apb_req_i.paddr;
  assign wr           = apb_req_i.pwrite;
  assign wdata        = apb_req_i.pwdata;

  // Windows of the map
  logic win_bp;
  logic win_wp;
  logic win_gpr;
  logic win_fpr;
  logic win_lb;
  logic win_ic;
  logic win_csr;

  assign win_bp = (off[15:8] == WIN_BP[15:8]) && (32'(off[7:2]) < NumBp);
  assign win_wp  = (off[15:8] == WIN_WP[15:8]) && (32'(off[7:4]) < NumWp) &&
                   (32'(off[3:2]) <= WP_REG_CTRL);
  assign win_gpr = (off[15:7] == WIN_GPR[15:7]);
  assign win_fpr = (off[15:7] == WIN_FPR[15:7]);
  assign win_lb  = (off[15:10] == WIN_LB[15:10]) && (32'(off[9:4]) < LbLines) &&
                   (32'(off[3:2]) <= LB_WORD_HI);
  assign win_ic = (off[15:5] == WIN_IC[15:5]) && (32'(off[4:2]) <= IC_WORD_INFO);
  assign win_csr = (off[15:14] == WIN_CSR[15:14]);

  // Kind, crossing space and direction legality. A register that is read-only or write-only
  // gives ERR_DECODE for the other direction.
  always_comb begin : p_decode
    dec_kind  = DEC_ERROR;
    dec_err   = ERR_DECODE;
    dec_space = SPACE_DBG;
    dec_addr  = 32'(off);
    dec_mem   = 1'b0;
    if (off == REG_ID || off == REG_STATUS) begin
      dec_kind = wr ? DEC_ERROR : DEC_LOCAL;
    end else if (off == REG_ERR || off == REG_MEM_ADDR) begin
      dec_kind = DEC_LOCAL;
    end else if (off == REG_MEM_CTRL) begin
      dec_kind = DEC_LOCAL;
      if (wr && (wdata[1:0] == 2'd3)) begin
        dec_kind = DEC_ERROR;
        dec_err  = ERR_ILLEGAL;
      end
    end else if (off == REG_CMD) begin
      dec_kind = wr ? DEC_CORE : DEC_ERROR;
    end else if (off == REG_CAUSE) begin
      dec_kind = wr ? DEC_ERROR : DEC_CORE;
    end else if (off == REG_CTRL || win_bp || win_wp) begin
      dec_kind = DEC_CORE;
    end else if (off == REG_MEM_DATA) begin
      dec_kind  = DEC_CORE;
      dec_space = SPACE_MEM;
      dec_addr  = mem_addr_q;
      dec_mem   = 1'b1;
      if (!dbg_aligned(mem_size_q, mem_addr_q[1:0])) begin
        dec_kind = DEC_ERROR;
        dec_err  = ERR_ALIGN;
      end
    end else if (win_gpr || win_fpr) begin
      dec_kind  = DEC_CORE;
      dec_space = win_gpr ? SPACE_GPR : SPACE_FPR;
      dec_addr  = 32'(off[6:2]);
    end else if (off == REG_DPC) begin
      dec_kind  = DEC_CORE;
      dec_space = SPACE_PC;
      dec_addr  = '0;
    end else if (win_lb) begin
      dec_kind  = wr ? DEC_ERROR : DEC_CORE;
      dec_space = SPACE_LB;
      dec_addr  = 32'(off[9:0]);
    end else if (win_ic) begin
      // IC_SEL is read and written, the other words are read only
      dec_kind  = (wr && (32'(off[4:2]) != IC_WORD_SEL)) ? DEC_ERROR : DEC_CORE;
      dec_space = SPACE_IC;
      dec_addr  = 32'(off[4:0]);
    end else if (win_csr) begin
      dec_kind  = DEC_CORE;
      dec_space = SPACE_CSR;
      dec_addr  = 32'(off[13:2]);
    end
    // Word-aligned addresses and whole-word writes only
    if ((off[1:0] != 2'b00) || (wr && (apb_req_i.pstrb != 4'hF))) begin
      dec_kind = DEC_ERROR;
      dec_err  = ERR_DECODE;
    end
  end

  // Read value of the local registers
  always_comb begin : p_local_rdata
    local_rdata = '0;
    case (off)
      REG_ID:       local_rdata = IdValue;
      REG_STATUS: begin
        local_rdata[STATUS_HALTED]     = status_i.halted;
        local_rdata[STATUS_HALT_REQ]   = status_i.halt_req;
        local_rdata[STATUS_CORE_RESET] = status_i.reset_seen;
        local_rdata[STATUS_IN_RESET]   = status_i.in_reset;
      end
      REG_ERR:      local_rdata = 32'(err_q);
      REG_MEM_ADDR: local_rdata = mem_addr_q;
      REG_MEM_CTRL: begin
        local_rdata[1:0]          = mem_size_q;
        local_rdata[MEMC_AUTOINC] = mem_autoinc_q;
      end
      default:      local_rdata = '0;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Transfer state machine
  // -----------------------------------------------------------------------------------------------
  always_comb begin : p_state_d
    state_d = state_q;
    unique case (state_q)
      A_IDLE: begin
        if (access) begin
          state_d = (dec_kind == DEC_CORE) ? A_SEND : A_DONE;
        end
      end
      A_SEND: begin
        if (req_ready_i) begin
          state_d = A_WAIT;
        end
      end
      A_WAIT: begin
        if (rsp_valid_i) begin
          state_d = A_DONE;
        end
      end
      A_DONE:  state_d = A_IDLE;
      default: state_d = A_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_state
    if (!rst_ni) begin
      state_q <= A_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Request word of a core access, held from A_SEND until the response
  always_ff @(posedge clk_i) begin : p_req
    if (access && (dec_kind == DEC_CORE)) begin
      req_q.space <= dec_space;
      req_q.we    <= wr;
      req_q.size  <= mem_size_q;
      req_q.addr  <= dec_addr;
      req_q.wdata <= wdata;
      req_mem_q   <= dec_mem;
    end
  end

  assign req_valid_o = (state_q == A_SEND);
  assign req_o       = dbg_req_t'(req_q);
  assign rsp_ready_o = 1'b1;

  // -----------------------------------------------------------------------------------------------
  // Response of the transfer
  // -----------------------------------------------------------------------------------------------
  od_dbg_rsp_t rsp_w;
  logic        rsp_take;  // the response of the request in flight arrives
  logic        local_done;  // a local or refused access completes its decode
  od_dbg_err_e done_err;  // error code of the completing transfer

  assign rsp_w      = od_dbg_rsp_t'(rsp_i);
  assign rsp_take   = (state_q == A_WAIT) && rsp_valid_i;
  assign local_done = access && (dec_kind != DEC_CORE);

  always_comb begin : p_done_err
    done_err = ERR_NONE;
    if (local_done && (dec_kind == DEC_ERROR)) begin
      done_err = dec_err;
    end else if (rsp_take) begin
      done_err = rsp_w.err;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_pslverr
    if (!rst_ni) begin
      pslverr_q <= 1'b0;
    end else if (local_done || rsp_take) begin
      pslverr_q <= (done_err != ERR_NONE);
    end
  end

  always_ff @(posedge clk_i) begin : p_prdata
    if (local_done) begin
      prdata_q <= (dec_kind == DEC_LOCAL && !wr) ? local_rdata : '0;
    end else if (rsp_take) begin
      prdata_q <= req_q.we ? '0 : rsp_w.rdata;
    end
  end

  always_comb begin : p_apb_rsp
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = (state_q == A_DONE);
    apb_rsp_o.prdata  = prdata_q;
    // driven low outside the completing cycle, as the APB protocol recommends
    apb_rsp_o.pslverr = pslverr_q && (state_q == A_DONE);
  end

  // -----------------------------------------------------------------------------------------------
  // Local registers: ERR, MEM_ADDR (with auto-increment), MEM_CTRL
  // -----------------------------------------------------------------------------------------------
  logic local_wr;  // a write of a local register completes its decode
  logic mem_step;  // a MEM_DATA access succeeded with auto-increment

  assign local_wr = local_done && (dec_kind == DEC_LOCAL) && wr;
  assign mem_step = rsp_take && req_mem_q && (rsp_w.err == ERR_NONE) && mem_autoinc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_err
    if (!rst_ni) begin
      err_q <= ERR_NONE;
    end else if (local_wr && (off == REG_ERR)) begin
      err_q <= ERR_NONE;
    end else if ((local_done || rsp_take) && (done_err != ERR_NONE)) begin
      err_q <= done_err;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_mem_addr
    if (!rst_ni) begin
      mem_addr_q <= '0;
    end else if (local_wr && (off == REG_MEM_ADDR)) begin
      mem_addr_q <= wdata;
    end else if (mem_step) begin
      mem_addr_q <= mem_addr_q + (32'd1 << req_q.size);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_mem_ctrl
    if (!rst_ni) begin
      mem_size_q    <= 2'd2;
      mem_autoinc_q <= 1'b0;
    end else if (local_wr && (off == REG_MEM_CTRL)) begin
      mem_size_q    <= wdata[1:0];
      mem_autoinc_q <= wdata[MEMC_AUTOINC];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // APB master rule: an access phase keeps its address, direction and data until PREADY.
  a_apb_hold :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=>
    apb_req_i.psel && apb_req_i.penable && $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ))
  else $error("od_dbg_apb: APB access phase changed before PREADY");

  // PREADY only ends an access phase, for one cycle
  a_apb_ready_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable)
  else $error("od_dbg_apb: PREADY outside an access phase");

  a_apb_ready_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready |=> !apb_rsp_o.pready)
  else $error("od_dbg_apb: PREADY high in two consecutive cycles");

  // Crossing: the request stays presented, unchanged, until taken; a response arrives only for
  // the request in flight.
  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("od_dbg_apb: crossing request withdrawn or changed before it was taken");

  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> (state_q == A_WAIT))
  else $error("od_dbg_apb: response without a request in flight");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
