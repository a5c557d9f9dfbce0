// od_trace_apb: APB slave of the trace registers (debug window 0x3800 to 0x3FFF) in the debug
// clock domain, with the crossing to the core side (doc/trace.rst, Registers).
// Function: an APB access phase with PADDR[1:0] = 0 (and PSTRB = 4'hF for a write) crosses as
// one request word through od_cdc_handshake; the core side hands it to od_trace_regs, holds the
// response and sends it back through a second od_cdc_handshake; the APB transfer ends with
// PREADY (PSLVERR on a refused access). A misaligned access or a partial write ends with
// PSLVERR on the debug side without a crossing.
// Latency: two crossings plus the register access (about 60 to 80 ns at 100/400 MHz).
// Handshakes: APB4 (PREADY low until the answer); the core side is od_trace_regs' valid/ready
// request and its one-cycle response. Resets: dbg_rst_ni (debug domain) and dbg_core_rst_ni
// (the same reset released in the core clock), so both ends of each crossing reset together.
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
    output logic              req_valid_o,      // a register access waits
    input  logic              req_ready_i,      // od_trace_regs takes it
    output od_trace_apb_req_t req_o,            // the access
    input  logic              rsp_valid_i,      // response of last cycle's access
    input  od_trace_apb_rsp_t rsp_i             // its data and error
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
  logic              c_rsp_ready;
  od_trace_apb_rsp_t c_rsp_q;
  logic              c_rsp_pend_q;
  logic              c_busy_q;  // a request was taken and its response is not sent yet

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
      .dst_data_o (req_o)
  );

  od_cdc_handshake #(
      .T(od_trace_apb_rsp_t)
  ) u_cdc_rsp (
      .clk_src_i  (clk_i),
      .rst_src_ni (dbg_core_rst_ni),
      .src_valid_i(c_rsp_pend_q),
      .src_ready_o(c_rsp_ready),
      .src_data_i (c_rsp_q),
      .clk_dst_i  (dbg_clk_i),
      .rst_dst_ni (dbg_rst_ni),
      .dst_valid_o(r_valid),
      .dst_ready_i(state_q == A_WAIT),
      .dst_data_o (r_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Core side: one access at a time; the response is held until the crossing takes it
  // ---------------------------------------------------------------------------------------------
  assign req_valid_o = c_req_valid && !c_busy_q;
  assign c_req_ready = req_ready_i && !c_busy_q;

  always_ff @(posedge clk_i or negedge dbg_core_rst_ni) begin : p_core_q
    if (!dbg_core_rst_ni) begin
      c_busy_q     <= 1'b0;
      c_rsp_pend_q <= 1'b0;
    end else begin
      if (c_req_valid && c_req_ready) begin
        c_busy_q <= 1'b1;
      end else if (c_rsp_pend_q && c_rsp_ready) begin
        c_busy_q <= 1'b0;
      end
      if (rsp_valid_i) begin
        c_rsp_pend_q <= 1'b1;
      end else if (c_rsp_ready) begin
        c_rsp_pend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : p_core_data_q
    if (rsp_valid_i) begin
      c_rsp_q <= rsp_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_apb_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!dbg_core_rst_ni) rsp_valid_i |-> c_busy_q)
  else $error("od_trace_apb: response without a request");
  a_apb_one_rsp :
  assert property (@(posedge clk_i) disable iff (!dbg_core_rst_ni) rsp_valid_i |-> !c_rsp_pend_q)
  else $error("od_trace_apb: second response while one is held");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
