// od_trace_apb: APB slave of the trace registers (debug window 0x3800 to 0x3FFF) in the debug
// clock domain, with the crossing to the core side (doc/trace.rst, Registers).
// Function: an APB access phase with PADDR[1:0] = 0 (and PSTRB = 4'hF for a write) crosses as
// one request word through od_cdc_handshake; the core side presents it to od_trace_regs with a
// tag, waits for the register block's done flag with that tag (through a reset-domain
// synchronizer: the block is reset with the core) and sends the answer back through a second
// od_cdc_handshake; the APB transfer ends with PREADY (PSLVERR on a refused access). An access
// while the core is in reset, or one a core reset interrupts, is answered with PSLVERR. A
// misaligned access or a partial write ends with PSLVERR on the debug side without a crossing.
// Latency: two crossings, the register access and the synchronizer (about 70 to 90 ns at
// 100/400 MHz).
// Handshakes: APB4 (PREADY low until the answer); toward od_trace_regs a level request with a
// tag and a held answer with a done flag and tag. Resets: dbg_rst_ni (debug domain) and
// dbg_core_rst_ni (the same reset released in the core clock), so both ends of each crossing
// reset together; a core reset alone does not touch this module, and the tag is reset only while
// both resets are asserted (tag_rst_ni), so a debug reset changes no tag.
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
    input  logic              tag_rst_ni,       // core and debug reset together
    // Register block (od_trace_regs, reset with the core)
    output logic              req_valid_o,      // an access is presented
    output logic              req_tag_o,        // its tag
    output od_trace_apb_req_t req_o,            // the access
    input  logic              live_i,           // the register block is out of reset
    input  logic              done_i,           // an answer is held
    input  logic              done_tag_i,       // its tag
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
  logic              c_rsp_valid;
  logic              c_rsp_ready;
  od_trace_apb_rsp_t c_rsp_q;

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
  // Reset-domain crossing in the core clock: the register block is reset with the core, this side
  // by the debug reset only, so the block's live flag and its done flag and tag (which a core
  // reset changes at any time) pass two flops reset by the debug reset. The result word is only
  // read when the synchronized done flag shows the access's tag. The live flag resets to 1: right
  // after a debug reset no access is pending, and the core is not taken for one in reset.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned RdcW = 3;
  localparam logic [RdcW-1:0] RdcReset = 3'b100;  // live 1, done 0, tag 0

  logic live_s;
  logic done_s;
  logic done_tag_s;

  od_sync #(
      .Stages    (2),
      .Width     (RdcW),
      .ResetValue(RdcReset)
  ) u_sync_rdc (
      .clk_i (clk_i),
      .rst_ni(dbg_core_rst_ni),
      .d_i   ({live_i, done_i, done_tag_i}),
      .q_o   ({live_s, done_s, done_tag_s})
  );

  // ---------------------------------------------------------------------------------------------
  // Core side: one access at a time. An access is started when the response crossing is free,
  // presented to the register block with a tag that alternates per access until the done flag
  // shows that tag, and answered with PSLVERR when the block is in reset at the start or goes
  // into reset before its answer. The request word is taken from its crossing in the cycle the
  // response enters the other crossing.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    C_IDLE = 2'd0,  // waiting for a request
    C_OP   = 2'd1,  // the access is presented to the register block
    C_RESP = 2'd2   // the response enters its crossing
  } core_state_e;

  core_state_e c_state_q;
  core_state_e c_state_d;
  logic        c_tag_q;
  logic        c_start;  // a request is started in this cycle
  logic        c_result;  // the register block holds the answer of the access presented

  assign c_start  = (c_state_q == C_IDLE) && c_req_valid && c_rsp_ready;
  assign c_result = done_s && (done_tag_s == c_tag_q);

  always_comb begin : p_core_next
    c_state_d = c_state_q;
    unique case (c_state_q)
      C_IDLE: begin
        if (c_start) begin
          c_state_d = live_s ? C_OP : C_RESP;
        end
      end
      C_OP: begin
        if (c_result || !live_s) begin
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

  // The register block (core reset) takes the request and its tag through one od_sync
  // (u_regs.u_sync_apb), whose two bits may be taken one cycle apart. So that the block never
  // sees a request with a tag other than its access's, the pair changes one bit at a time, a
  // cycle apart (Gray order): the tag of the next access is set one cycle after the request of
  // the last one has fallen (c_end_q), so at least one cycle before the next request rises
  // (C_RESP, then C_IDLE), and it is held while the request is up. Each bit then reaches the
  // block two or three cycles after its change, and the synchronized request rises no earlier
  // than the synchronized tag settles; the block also waits until the tag has been the same for
  // a cycle (od_trace_regs). A debug reset alone drops the request at any time and leaves the
  // tag: a debug reset in the cycle of c_end_q may leave the tag either way, with the request
  // low. Its value after a debug reset does not matter, since the block clears its done flag
  // then.
  logic c_end_q;  // the access's request fell at the last edge (C_RESP after C_OP)

  always_ff @(posedge clk_i or negedge dbg_core_rst_ni) begin : p_core_end_q
    if (!dbg_core_rst_ni) begin
      c_end_q <= 1'b0;
    end else begin
      c_end_q <= (c_state_q == C_OP) && (c_state_d != C_OP);
    end
  end

  always_ff @(posedge clk_i or negedge tag_rst_ni) begin : p_core_tag_q
    if (!tag_rst_ni) begin
      c_tag_q <= 1'b0;
    end else if (c_end_q) begin
      c_tag_q <= !c_tag_q;
    end
  end

  // Response word: PSLVERR for an access refused or abandoned by a core reset, else the block's
  // answer
  always_ff @(posedge clk_i) begin : p_core_data_q
    if (c_start && !live_s) begin
      c_rsp_q.err   <= 1'b1;
      c_rsp_q.rdata <= '0;
    end else if ((c_state_q == C_OP) && c_result) begin
      c_rsp_q <= rsp_i;
    end else if ((c_state_q == C_OP) && !live_s) begin
      c_rsp_q.err   <= 1'b1;
      c_rsp_q.rdata <= '0;
    end
  end

  // The access is withdrawn as soon as the block is seen in reset
  assign req_valid_o = (c_state_q == C_OP) && live_s;
  assign req_tag_o   = c_tag_q;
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
  a_apb_req_stable :
  assert property (@(posedge clk_i) disable iff (!dbg_core_rst_ni) req_valid_o && $past(
      req_valid_o
  ) |-> $stable(
      {req_o, req_tag_o}
  ))
  else $error("od_trace_apb: access changed while presented");
  // The tag changes only at an edge with the request low before and after it: the request and
  // the tag never change at one edge (u_regs.u_sync_apb).
  a_apb_tag_fall_apart :
  assert property (@(posedge clk_i) disable iff (!dbg_core_rst_ni) req_valid_o |=> $stable(
      req_tag_o
  ))
  else $error("od_trace_apb: access tag changed while or as the request fell");
  a_apb_tag_rise_apart :
  assert property (@(posedge clk_i) disable iff (!dbg_core_rst_ni) $rose(
      req_valid_o
  ) |-> $stable(
      req_tag_o
  ))
  else $error("od_trace_apb: access tag changed as the request rose");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
