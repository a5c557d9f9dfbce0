// od_trace_apb: APB slave of the trace registers (debug window 0x3800 to 0x3FFF) in the debug
// clock domain, with the crossing to the core side (doc/trace.rst, Registers).
// Function: an APB access phase with PADDR[1:0] = 0 (and PSTRB = 4'hF for a write) crosses as
// one request word through od_cdc_handshake; the core side starts it on the requester side of
// the reset-domain handshake to od_trace_regs (od_rdc_handshake in od_trace: the register block
// is reset with the core), waits for its end and sends the answer back through a second
// od_cdc_handshake; the APB transfer ends with PREADY (PSLVERR on a refused access). An access
// while the core is in reset, or one a core reset interrupts, is answered with PSLVERR. A
// misaligned access or a partial write ends with PSLVERR on the debug side without a crossing.
// Latency: two crossings, the handshake and the register access (about 70 to 90 ns at 100/400
// MHz).
// Handshakes: APB4 (PREADY low until the answer); toward the handshake a start with the word,
// taken when it is idle, and its end with or without the answer. Resets: dbg_rst_ni (debug
// domain) and dbg_core_rst_ni (the same reset released in the core clock), so both ends of each
// crossing reset together; a core reset alone does not touch this module.
module od_trace_apb
  import od_pkg::*;
  import od_trace_pkg::*;
#(
    parameter type apb_req_t = od_apb_pkg::apb_req_t,
    parameter type apb_rsp_t = od_apb_pkg::apb_rsp_t
) (
    // Debug clock domain
    input  logic              dbg_clk_i,        // debug clock
    input  logic              dbg_rst_ni,       // debug reset
    // PPROT is ignored (doc/debug.rst)
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t          apb_req_i,        // APB request (PSEL of this window)
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t          apb_rsp_o,        // APB response
    // Core clock domain
    input  logic              clk_i,            // core clock
    input  logic              dbg_core_rst_ni,  // debug reset released in the core clock
    // Register block (od_trace_regs, reset with the core), through the handshake's requester side
    input  logic              hs_idle_i,        // an access may be started
    output logic              hs_start_o,       // start the access hs_req_o
    output od_trace_apb_req_t hs_req_o,         // the access
    input  logic              hs_end_i,         // the access ends
    input  logic              hs_ok_i,          // ... with the block's answer
    input  od_trace_apb_rsp_t hs_rsp_i,         // its data and error
    input  logic              hs_live_i         // the register block is out of reset
);

  // ---------------------------------------------------------------------------------------------
  // Debug side: transfer state
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    A_IDLE = 2'd0,
    A_SEND = 2'd1,
    A_WAIT = 2'd2,
    A_DONE = 2'd3
  } state_e;

  state_e            state_q;
  state_e            state_d;
  logic              access;
  logic              bad;
  logic              s_ready;
  logic              r_valid;
  od_trace_apb_rsp_t r_data;
  od_trace_apb_req_t s_data;
  logic              err_q;
  word_t             prdata_q;

  assign access = apb_req_i.psel && apb_req_i.penable && (state_q == A_IDLE);
  assign bad = (apb_req_i.paddr[1:0] != 2'b00) || (apb_req_i.pwrite && (apb_req_i.pstrb != 4'hF));

  always_comb begin : p_next
    state_d = state_q;
    unique case (state_q)
      A_IDLE: begin
        if (access) begin
          state_d = bad ? A_DONE : A_SEND;
        end
      end
      A_SEND: begin
        if (s_ready) begin
          state_d = A_WAIT;
        end
      end
      A_WAIT: begin
        if (r_valid) begin
          state_d = A_DONE;
        end
      end
      default: begin
        state_d = A_IDLE;
      end
    endcase
  end

  always_ff @(posedge dbg_clk_i or negedge dbg_rst_ni) begin : p_state_q
    if (!dbg_rst_ni) begin
      state_q <= A_IDLE;
      err_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      if (access) begin
        err_q <= bad;
      end else if ((state_q == A_WAIT) && r_valid) begin
        err_q <= r_data.err;
      end
    end
  end

  always_ff @(posedge dbg_clk_i) begin : p_data_q
    if (access) begin
      prdata_q <= '0;
    end else if ((state_q == A_WAIT) && r_valid) begin
      prdata_q <= r_data.err ? '0 : r_data.rdata;
    end
  end

  assign s_data.we    = apb_req_i.pwrite;
  assign s_data.off   = apb_req_i.paddr[10:0];
  assign s_data.wdata = apb_req_i.pwdata;

  always_comb begin : p_rsp
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = (state_q == A_DONE);
    apb_rsp_o.prdata  = (state_q == A_DONE) ? prdata_q : '0;
    apb_rsp_o.pslverr = (state_q == A_DONE) && err_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------------------------
  logic              c_req_valid;
  logic              c_req_ready;
  logic              c_rsp_valid;
  logic              c_rsp_ready;
  od_trace_apb_rsp_t c_rsp_q;
  od_trace_apb_req_t c_req;

  od_cdc_handshake #(
      .T(od_trace_apb_req_t)
  ) u_cdc_req (
      .clk_src_i  (dbg_clk_i),
      .rst_src_ni (dbg_rst_ni),
      .src_valid_i(state_q == A_SEND),
      .src_ready_o(s_ready),
      .src_data_i (s_data),
      .clk_dst_i  (clk_i),
      .rst_dst_ni (dbg_core_rst_ni),
      .dst_valid_o(c_req_valid),
      .dst_ready_i(c_req_ready),
      .dst_data_o (c_req)
  );

  od_cdc_handshake #(
      .T(od_trace_apb_rsp_t)
  ) u_cdc_rsp (
      .clk_src_i  (clk_i),
      .rst_src_ni (dbg_core_rst_ni),
      .src_valid_i(c_rsp_valid),
      .src_ready_o(c_rsp_ready),
      .src_data_i (c_rsp_q),
      .clk_dst_i  (dbg_clk_i),
      .rst_dst_ni (dbg_rst_ni),
      .dst_valid_o(r_valid),
      .dst_ready_i(state_q == A_WAIT),
      .dst_data_o (r_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Core side: one access at a time. An access is started when the response crossing is free
  // and the handshake idle, presented to the register block through the handshake until it ends,
  // and answered with PSLVERR when the block is in reset at the start or goes into reset before
  // its answer. The request word is taken from its crossing in the cycle the response enters
  // the other crossing.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    C_IDLE = 2'd0,  // waiting for a request
    C_OP   = 2'd1,  // the access is presented to the register block
    C_RESP = 2'd2   // the response enters its crossing
  } core_state_e;

  core_state_e c_state_q;
  core_state_e c_state_d;
  logic        c_start;  // a request is started in this cycle

  assign c_start = (c_state_q == C_IDLE) && c_req_valid && c_rsp_ready && hs_idle_i;

  always_comb begin : p_core_next
    c_state_d = c_state_q;
    unique case (c_state_q)
      C_IDLE: begin
        if (c_start) begin
          c_state_d = hs_live_i ? C_OP : C_RESP;
        end
      end
      C_OP: begin
        if (hs_end_i) begin
          c_state_d = C_RESP;
        end
      end
      default: begin
        c_state_d = C_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge dbg_core_rst_ni) begin : p_core_q
    if (!dbg_core_rst_ni) begin
      c_state_q <= C_IDLE;
    end else begin
      c_state_q <= c_state_d;
    end
  end

  // Response word: PSLVERR for an access refused or abandoned by a core reset, else the block's
  // answer
  always_ff @(posedge clk_i) begin : p_core_data_q
    if (c_start && !hs_live_i) begin
      c_rsp_q.err   <= 1'b1;
      c_rsp_q.rdata <= '0;
    end else if ((c_state_q == C_OP) && hs_end_i && hs_ok_i) begin
      c_rsp_q <= hs_rsp_i;
    end else if ((c_state_q == C_OP) && hs_end_i) begin
      c_rsp_q.err   <= 1'b1;
      c_rsp_q.rdata <= '0;
    end
  end

  // The handshake holds the word from the start and presents it until the access ends
  assign hs_start_o  = c_start && hs_live_i;
  assign hs_req_o    = c_req;
  assign c_rsp_valid = (c_state_q == C_RESP);
  assign c_req_ready = (c_state_q == C_RESP);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_apb_rsp_free :
  assert property (@(posedge clk_i) disable iff (!dbg_core_rst_ni) c_rsp_valid |-> c_rsp_ready)
  else $error("od_trace_apb: response presented to a busy crossing");
  a_apb_req_present :
  assert property (@(posedge clk_i) disable iff (!dbg_core_rst_ni)
    (c_state_q != C_IDLE) |-> c_req_valid)
  else $error("od_trace_apb: request withdrawn while it was executed");
  a_apb_start_idle :
  assert property (@(posedge clk_i) disable iff (!dbg_core_rst_ni) hs_start_o |-> hs_idle_i)
  else $error("od_trace_apb: access started while the handshake was busy");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
