// od_dbg_exec: request executor of the debug unit in the core clock domain, reset by the debug
// reset only (doc/debug.rst, Request executor). It takes each request word from the request
// crossing, answers it through the response crossing and holds the debug configuration
// (CTRL: halt on reset and EBREAK halt, breakpoint and watchpoint registers), which survives a
// core reset and is cleared at a clock edge by the synchronized debug reset (dbg_live_i).
// Function: CTRL, BP and WP registers and the CLR_RESET bit of CMD are served here; a
// configuration write is performed in the cycle after the decision by a write flop that only the
// configuration's resets clear, from the held request word, so a debug reset never writes a word.
// Every other access (run commands, CAUSE, registers, memory, loop buffer) becomes an operation
// of od_dbg_access, started through the requester side of the reset-domain handshake
// (od_rdc_handshake in od_dbg_core: op_go_o, op_idle_i, op_end_i). While the core is in reset,
// and when it is reset during an operation, the request is answered with ERR_RESET (a run command
// or CLR_RESET included), so the APB side never waits for a core that does not run. A request is
// taken from its crossing in the cycle its response enters the other.
// Latency: a local register answers 2 cycles after the request arrives; an operation adds the
// handshake (2 cycles each way) and the operation itself.
// Handshakes: valid/ready on both crossings; a new request is started only when the response
// crossing is free and the handshake is idle, so the response is taken in the cycle it is
// presented.
module od_dbg_exec
  import od_dbg_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg       = od_pkg::OD_CFG_NPU_CONTROL,
    parameter  type             dbg_req_t = od_dbg_pkg::od_dbg_req_t,
    parameter  type             dbg_rsp_t = od_dbg_pkg::od_dbg_rsp_t,
    localparam int unsigned     NumBp     = (Cfg.num_breakpoints > 0) ? Cfg.num_breakpoints : 1,
    localparam int unsigned     NumWp     = (Cfg.num_watchpoints > 0) ? Cfg.num_watchpoints : 1
) (
    // Clock and reset
    input  logic                             clk_i,            // core clock
    input  logic                             rst_ni,           // debug reset, in clk_i
    input  logic                             cfg_rst_ni,       // combined reset (od_rst_both)
    input  logic                             dbg_live_i,       // 0: debug reset (synchronized)
    // Request crossing (destination side)
    input  logic                             req_valid_i,      // a request is presented
    output logic                             req_ready_o,      // the request is taken
    input  dbg_req_t                         req_i,            // the request
    // Response crossing (source side)
    output logic                             rsp_valid_o,      // the response is presented
    input  logic                             rsp_ready_i,      // the crossing is free
    output dbg_rsp_t                         rsp_o,            // the response
    // Core state, through the reset-domain synchronizers
    input  logic                             core_live_i,      // the core is out of reset
    input  logic                             halted_i,         // the core is halted
    input  logic                             halt_req_i,       // a halt is requested
    // Operations (od_dbg_access, through the requester side of the reset-domain handshake)
    input  logic                             op_idle_i,        // an operation may be started
    output logic                             op_go_o,          // start the operation op_o
    output od_dbg_op_t                       op_o,             // the operation
    input  logic                             op_end_i,         // the operation ends
    input  logic                             op_ok_i,          // ... with its result
    input  od_dbg_err_e                      op_err_i,         // its error code
    input  logic           [     31:0]       op_rdata_i,       // its read data
    // Configuration
    output logic                             halt_on_reset_o,  // CTRL.HALT_ON_RESET
    output logic                             ebreak_halt_o,    // CTRL.EBREAK_HALT
    output logic           [NumBp-1:0][31:0] bp_o,             // BP_ADDR registers
    output logic           [NumWp-1:0][31:0] wp_addr_o,        // WP ADDR registers
    output logic           [NumWp-1:0][31:0] wp_mask_o,        // WP MASK registers
    output logic           [NumWp-1:0][ 1:0] wp_ctrl_o,        // WP CTRL registers
    // Status toward the debug clock domain (registered, one synchronizer bit each)
    output od_dbg_status_t                   status_o
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_pkg::od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_dbg_exec: illegal configuration");
  end
  localparam int unsigned ReqW = $bits(dbg_req_t);
  localparam int unsigned ReqRef = $bits(od_dbg_req_t);
  localparam int unsigned RspW = $bits(dbg_rsp_t);
  localparam int unsigned RspRef = $bits(od_dbg_rsp_t);

  if ((ReqW != ReqRef) || (RspW != RspRef)) begin : g_check_types
    $error("od_dbg_exec: crossing words must have the layout of the od_dbg_pkg structs");
  end

  // -----------------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    X_IDLE = 2'd0,  // waiting for a request
    X_OP   = 2'd1,  // an operation runs in od_dbg_access
    X_RESP = 2'd2   // the response is presented and the request taken
  } exec_state_e;

  exec_state_e                      state_q;
  exec_state_e                      state_d;
  od_dbg_op_t                       op;
  od_dbg_rsp_t                      rsp_q;
  logic                             reset_seen_q;
  od_dbg_status_t                   status_q;

  logic                             hor_q;
  logic                             ebh_q;  // CTRL.EBREAK_HALT
  logic           [NumBp-1:0][31:0] bp_q;
  logic           [NumWp-1:0][31:0] wp_addr_q;
  logic           [NumWp-1:0][31:0] wp_mask_q;
  logic           [NumWp-1:0][ 1:0] wp_ctrl_q;

  od_dbg_req_t                      req;
  logic                             start;  // a request is decided in this cycle

  assign req   = od_dbg_req_t'(req_i);
  assign start = (state_q == X_IDLE) && req_valid_i && rsp_ready_i && op_idle_i;

  // -----------------------------------------------------------------------------------------------
  // Decode of the request
  // -----------------------------------------------------------------------------------------------
  dbg_off_t       off;
  logic     [5:0] bp_n;
  logic     [3:0] wp_n;
  logic     [1:0] wp_k;
  logic           is_bp;
  logic           is_wp;
  logic     [2:0] run_bits;

  assign off = req.addr[15:0];
  assign bp_n = off[7:2];
  assign wp_n = off[7:4];
  assign wp_k = off[3:2];
  assign is_bp = (off[15:8] == WIN_BP[15:8]) && (32'(bp_n) < Cfg.num_breakpoints);
  assign is_wp    = (off[15:8] == WIN_WP[15:8]) && (32'(wp_n) < Cfg.num_watchpoints) &&
                    (32'(wp_k) <= WP_REG_CTRL);
  assign run_bits = req.wdata[CMD_STEP:CMD_HALT];

  logic [31:0] bp_rdata;  // the addressed BP register
  logic [31:0] wp_rdata;  // the addressed WP register

  always_comb begin : p_cfg_rdata
    bp_rdata = '0;
    wp_rdata = '0;
    for (int unsigned n = 0; n < NumBp; n++) begin
      if (32'(bp_n) == n) begin
        bp_rdata = bp_q[n];
      end
    end
    for (int unsigned n = 0; n < NumWp; n++) begin
      if (32'(wp_n) == n) begin
        unique case (32'(wp_k))
          WP_REG_ADDR: wp_rdata = wp_addr_q[n];
          WP_REG_MASK: wp_rdata = wp_mask_q[n];
          default:     wp_rdata = 32'(wp_ctrl_q[n]);
        endcase
      end
    end
  end

  logic               dec_op;  // the request becomes an operation
  od_dbg_op_e         dec_kind;
  od_dbg_err_e        dec_err;  // result of a request answered here
  logic        [31:0] dec_rdata;
  logic               cfg_we;  // the request writes CTRL, a BP or a WP register
  logic               clr_reset;  // the request clears the reset flag

  always_comb begin : p_decode
    dec_op    = 1'b0;
    dec_kind  = OP_CAUSE;
    dec_err   = ERR_NONE;
    dec_rdata = '0;
    cfg_we    = 1'b0;
    clr_reset = 1'b0;
    unique case (req.space)
      SPACE_DBG: begin
        if (off == REG_CMD && req.we) begin
          if ((run_bits & (run_bits - 3'd1)) != '0) begin  // more than one run command
            dec_err = ERR_ILLEGAL;
          end else if ((run_bits == '0) && !core_live_i && req.wdata[CMD_CLR_RESET]) begin
            dec_err = ERR_RESET;  // the flag cannot be cleared while the reset lasts
          end else begin
            clr_reset = req.wdata[CMD_CLR_RESET];
            dec_op    = (run_bits != '0);
            dec_kind  = OP_RUN;
          end
        end else if (off == REG_CAUSE && !req.we) begin
          dec_op   = 1'b1;
          dec_kind = OP_CAUSE;
        end else if (off == REG_CTRL) begin
          cfg_we                        = req.we;
          dec_rdata[CTRL_HALT_ON_RESET] = hor_q;
          dec_rdata[CTRL_EBREAK_HALT]   = ebh_q;
        end else if (is_bp) begin
          cfg_we    = req.we;
          dec_rdata = bp_rdata;
        end else if (is_wp) begin
          cfg_we    = req.we;
          dec_rdata = wp_rdata;
        end else begin
          dec_err = ERR_DECODE;
        end
        if (req.we) begin
          dec_rdata = '0;
        end
      end
      SPACE_GPR: begin
        dec_op   = 1'b1;
        dec_kind = OP_GPR;
      end
      SPACE_FPR: begin
        dec_op   = 1'b1;
        dec_kind = OP_FPR;
      end
      SPACE_CSR: begin
        dec_op   = 1'b1;
        dec_kind = OP_CSR;
      end
      SPACE_PC: begin
        dec_op   = 1'b1;
        dec_kind = OP_PC;
      end
      SPACE_MEM: begin
        dec_op   = 1'b1;
        dec_kind = OP_MEM;
      end
      SPACE_LB: begin
        dec_op   = 1'b1;
        dec_kind = OP_LB;
      end
      SPACE_IC: begin
        dec_op   = 1'b1;
        dec_kind = OP_IC;
      end
      default: dec_err = ERR_DECODE;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Request state machine
  // -----------------------------------------------------------------------------------------------
  always_comb begin : p_state_d
    state_d = state_q;
    unique case (state_q)
      X_IDLE: begin
        if (start) begin
          state_d = (dec_op && core_live_i) ? X_OP : X_RESP;
        end
      end
      X_OP: begin
        if (op_end_i) begin
          state_d = X_RESP;
        end
      end
      X_RESP:  state_d = X_IDLE;
      default: state_d = X_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_state
    if (!rst_ni) begin
      state_q <= X_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // The operation word enters the handshake's request register at the start; the handshake
  // presents it with its start and tag (Gray order) and ends it with the result or, when the core
  // is or went into reset, without it.
  always_comb begin : p_op
    op       = '0;
    op.kind  = dec_kind;
    op.we    = req.we;
    op.size  = req.size;
    op.addr  = req.addr;
    op.wdata = req.wdata;
  end

  // Response word: decided at the start for a request answered here, else when the operation
  // ends (ERR_RESET when the core is or went into reset)
  always_ff @(posedge clk_i) begin : p_rsp
    if (start) begin
      rsp_q.err   <= dec_op ? ERR_RESET : dec_err;
      rsp_q.rdata <= dec_rdata;
    end else if ((state_q == X_OP) && op_end_i && op_ok_i) begin
      rsp_q.err   <= op_err_i;
      rsp_q.rdata <= op_rdata_i;
    end else if ((state_q == X_OP) && op_end_i) begin
      rsp_q.err   <= ERR_RESET;
      rsp_q.rdata <= '0;
    end
  end

  assign op_go_o     = start && dec_op && core_live_i;
  assign op_o        = op;
  assign rsp_valid_o = (state_q == X_RESP);
  assign rsp_o       = dbg_rsp_t'(rsp_q);
  assign req_ready_o = (state_q == X_RESP);

  // -----------------------------------------------------------------------------------------------
  // Configuration registers. They keep their values across a core reset, and the running core
  // uses them (EBREAK halt, halt on reset, breakpoints, watchpoints), so a debug reset alone must
  // not change them between clock edges: it clears them at a clock edge through the
  // synchronized dbg_live_i. Only the combined reset (od_rst_both: at clock edges, while both
  // resets are asserted and the core is in reset too) resets them.
  // -----------------------------------------------------------------------------------------------
  // The write is decided at the start and performed at the end of the next cycle (the response
  // cycle) by cfg_wr_q from the request word itself: the word is the source register of the
  // request crossing, held until the response has crossed back, which a debug reset does not
  // change (the source side cannot take a new request while it is in reset). cfg_wr_q is a flop
  // of the configuration's own reset: the combined reset resets it and the synchronized debug
  // reset clears it at a clock edge, so no input of a configuration flop changes between clock
  // edges on a debug reset alone. A debug reset that asserts in the decision cycle can change
  // the D input of cfg_wr_q (the start falls with the request state); the flop then takes 0 or
  // 1 at the edge and has a cycle to settle before the configuration samples it, and with 1 it
  // writes the whole word of the request presented, which is the request whose write that start
  // decided (or, with the response already presented, the same word once more). The write
  // reads the decode of that word (off, is_bp, is_wp), as the decision did.
  logic cfg_wr_q;  // a configuration register is written at the end of this cycle

  always_ff @(posedge clk_i or negedge cfg_rst_ni) begin : p_cfg_wr
    if (!cfg_rst_ni) begin
      cfg_wr_q <= 1'b0;
    end else if (!dbg_live_i) begin
      cfg_wr_q <= 1'b0;
    end else begin
      cfg_wr_q <= start && cfg_we && (dec_err == ERR_NONE);
    end
  end

  always_ff @(posedge clk_i or negedge cfg_rst_ni) begin : p_cfg
    if (!cfg_rst_ni) begin
      hor_q     <= 1'b0;
      ebh_q     <= 1'b0;
      bp_q      <= '0;
      wp_addr_q <= '0;
      wp_mask_q <= '0;
      wp_ctrl_q <= '0;
    end else if (!dbg_live_i) begin
      hor_q     <= 1'b0;
      ebh_q     <= 1'b0;
      bp_q      <= '0;
      wp_addr_q <= '0;
      wp_mask_q <= '0;
      wp_ctrl_q <= '0;
    end else if (cfg_wr_q) begin
      if (off == REG_CTRL) begin
        hor_q <= req.wdata[CTRL_HALT_ON_RESET];
        ebh_q <= req.wdata[CTRL_EBREAK_HALT];
      end
      for (int unsigned n = 0; n < NumBp; n++) begin
        if (is_bp && (32'(bp_n) == n)) begin
          bp_q[n] <= req.wdata;
        end
      end
      for (int unsigned n = 0; n < NumWp; n++) begin
        if (is_wp && (32'(wp_n) == n)) begin
          if (32'(wp_k) == WP_REG_ADDR) begin
            wp_addr_q[n] <= req.wdata;
          end
          if (32'(wp_k) == WP_REG_MASK) begin
            wp_mask_q[n] <= req.wdata;
          end
          if (32'(wp_k) == WP_REG_CTRL) begin
            wp_ctrl_q[n] <= req.wdata[1:0];
          end
        end
      end
    end
  end

  assign halt_on_reset_o = hor_q;
  assign ebreak_halt_o   = ebh_q;
  assign bp_o            = bp_q;
  assign wp_addr_o       = wp_addr_q;
  assign wp_mask_o       = wp_mask_q;
  assign wp_ctrl_o       = wp_ctrl_q;

  // -----------------------------------------------------------------------------------------------
  // Status: the reset flag is set while the core is in reset and cleared by CMD.CLR_RESET
  // -----------------------------------------------------------------------------------------------
  // CLR_RESET alone clears the flag when it is decided; together with a run command, when that
  // command's operation succeeds (a refused command changes nothing)
  logic clr_pending_q;  // the operation in progress carries CLR_RESET
  logic clr_now;  // the reset flag is cleared in this cycle

  assign clr_now = (start && clr_reset && !dec_op) ||
                   ((state_q == X_OP) && op_end_i && op_ok_i && clr_pending_q &&
                    (op_err_i == ERR_NONE));

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_clr_pending
    if (!rst_ni) begin
      clr_pending_q <= 1'b0;
    end else if (start) begin
      clr_pending_q <= clr_reset && dec_op;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_reset_seen
    if (!rst_ni) begin
      reset_seen_q <= 1'b0;
    end else if (!core_live_i) begin
      reset_seen_q <= 1'b1;
    end else if (clr_now) begin
      reset_seen_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_status
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q.in_reset   <= !core_live_i;
      status_q.reset_seen <= reset_seen_q || !core_live_i;
      status_q.halt_req   <= halt_req_i && core_live_i;
      status_q.halted     <= halted_i && core_live_i;
    end
  end

  assign status_o = status_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // The response crossing is free whenever a response is presented (checked at the start).
  a_rsp_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> rsp_ready_i)
  else $error("od_dbg_exec: response presented to a busy crossing");

  // The request stays presented while it is executed.
  a_req_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q != X_IDLE) |-> req_valid_i)
  else $error("od_dbg_exec: request withdrawn while it was executed");

  // An operation is started only when the handshake is idle.
  a_op_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_go_o |-> op_idle_i)
  else $error("od_dbg_exec: operation started while the handshake was busy");

  // No configuration write while the configuration is held at its reset values: the debug
  // reset reaches dbg_live_i two cycles after rst_ni, long before a new request can arrive.
  a_cfg_wr_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_wr_q |-> dbg_live_i)
  else $error("od_dbg_exec: configuration write during the synchronized debug reset");

  // A configuration write takes the word of the request in its response cycle: the request is
  // still presented then.
  a_cfg_wr_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cfg_wr_q |-> (state_q == X_RESP) && req_valid_i)
  else $error("od_dbg_exec: configuration write without its request presented");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
