// od_trace_sink: word FIFO, trace RAM and trace port of the instruction trace encoder
// (doc/trace.rst, Sinks).
// Function: the word FIFO (WFIFO_DEPTH entries of 64 bits) drains to the RAM (od_ram_1p,
// Cfg.trace_ram_bytes / 8 words) at the write pointer, one word per cycle, or to the port. A RAM
// read (registers, RAM window) takes the port for its cycle and the write waits. RAM modes:
// circular (the pointer wraps and sets the wrap flag) or stop when full (the full flag is set
// at the last word; later words are discarded). A pointer write sets it and clears both flags.
// Latency: a word in the FIFO is written in the next cycle without a read; rd_data_o shows the
// word read one cycle after rd_req_i and holds it until the next read.
// Handshakes: word_valid_i/word_ready_o (FIFO input); trace_o.valid/trace_ready_i (port; valid
// is the FIFO's not-empty flag and never depends on trace_ready_i).
module od_trace_sink
  import od_pkg::*;
  import od_trace_pkg::*;
#(
    parameter  od_cfg_t     Cfg   = OD_CFG_NPU_CONTROL,
    localparam int unsigned Words = Cfg.trace_ram_bytes / 8,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic                       clk_i,          // core clock
    input  logic                       rst_ni,         // asynchronous reset, active low
    // Control
    input  logic                       sink_port_i,    // TRCTRL.SINK: 1 port, 0 RAM
    input  logic                       ram_stop_i,     // TRCTRL.RAMMODE: stop when full
    input  logic                       wptr_we_i,      // TRWPTR write
    input  logic           [AddrW-1:0] wptr_wdata_i,   // its word index
    // From od_trace_pack
    input  logic                       word_valid_i,   // a word is offered
    output logic                       word_ready_o,   // the FIFO takes it
    input  logic           [     63:0] word_i,         // the word
    // RAM read (od_trace_regs)
    input  logic                       rd_req_i,       // read a word this cycle
    input  logic           [AddrW-1:0] rd_addr_i,      // its index
    output logic           [     63:0] rd_data_o,      // word read, from the next cycle
    // Trace port
    output od_trace_port_t             trace_o,        // word and valid
    input  logic                       trace_ready_i,  // the funnel takes the word
    // Status
    output logic           [AddrW-1:0] wptr_o,         // next RAM word
    output logic                       wrap_o,         // the pointer has wrapped (circular)
    output logic                       full_o,         // the RAM is full (stop when full)
    output logic                       busy_o          // the FIFO holds a word
);

  if (!is_pow2(Cfg.trace_ram_bytes) || (Cfg.trace_ram_bytes < 512)) begin : g_check_size
    $error("od_trace_sink: trace_ram_bytes must be a power of two of at least 512");
  end

  // ---------------------------------------------------------------------------------------------
  // Word FIFO
  // ---------------------------------------------------------------------------------------------
  logic                             f_valid;
  logic                             f_ready;
  logic [                     63:0] f_data;
  logic [$clog2(WFIFO_DEPTH+1)-1:0] f_count;

  od_fifo #(
      .Depth      (WFIFO_DEPTH),
      .T          (logic [63:0]),
      .FallThrough(1'b0)
  ) u_wfifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (word_valid_i),
      .in_ready_o (word_ready_o),
      .in_data_i  (word_i),
      .out_valid_o(f_valid),
      .out_ready_i(f_ready),
      .out_data_o (f_data),
      .count_o    (f_count)
  );

  // ---------------------------------------------------------------------------------------------
  // RAM port: a read wins; a word goes to the RAM (or is discarded when full) otherwise
  // ---------------------------------------------------------------------------------------------
  // A read request (rd_req_i) arrives late in the cycle: the core-local load behind it follows
  // from the W commit and the register decode. So the decision to write (ram_wr) reaches only
  // the one-bit registers of the last write (wr_q, wr_last_q, wr_stop_q); the pointer and the
  // flags take that write one cycle later, and the effective values (wptr_e, wrap_e, full_e),
  // functions of registers only, are the pointer and flags of every use and of the outputs.
  // Seen from outside, the pointer and flags change as if updated at the write's own edge.
  logic             ram_take;
  logic             ram_wr;
  logic [AddrW-1:0] wptr_q;  // pointer before the last write
  logic             wrap_q;  // flags before the last write
  logic             full_q;
  logic             wr_q;  // a word was written last cycle (and the pointer not written)
  logic             wr_last_q;  // that word was the RAM's last
  logic             wr_stop_q;  // stop-when-full mode at that write
  logic [AddrW-1:0] wptr_e;  // next RAM word
  logic             wrap_e;  // the pointer has wrapped
  logic             full_e;  // the RAM is full
  logic             wptr_last;  // the next word is the RAM's last

  assign wptr_e    = wr_q ? wptr_q + 1'b1 : wptr_q;
  assign wrap_e    = wr_last_q ? !wr_stop_q : wrap_q;
  assign full_e    = wr_last_q ? wr_stop_q : full_q;
  assign wptr_last = wptr_e == AddrW'(Words - 1);
  assign ram_take  = !sink_port_i && f_valid && !rd_req_i;
  assign ram_wr    = ram_take && !(ram_stop_i && full_e);
  assign f_ready   = sink_port_i ? trace_ready_i : ram_take;

  od_ram_1p #(
      .Depth(Words),
      .Width(64)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (rd_req_i || ram_wr),
      .we_i   (!rd_req_i),
      .addr_i (rd_req_i ? rd_addr_i : wptr_e),
      .wdata_i(f_data),
      .rdata_o(rd_data_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ptr_q
    if (!rst_ni) begin
      wptr_q <= '0;
      wrap_q <= 1'b0;
      full_q <= 1'b0;
    end else if (wptr_we_i) begin
      wptr_q <= wptr_wdata_i;
      wrap_q <= 1'b0;
      full_q <= 1'b0;
    end else begin
      wptr_q <= wptr_e;
      wrap_q <= wrap_e;
      full_q <= full_e;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_wr_q
    if (!rst_ni) begin
      wr_q      <= 1'b0;
      wr_last_q <= 1'b0;
      wr_stop_q <= 1'b0;
    end else begin
      wr_q      <= ram_wr && !wptr_we_i;
      wr_last_q <= ram_wr && !wptr_we_i && wptr_last;
      wr_stop_q <= ram_stop_i;
    end
  end

  assign trace_o.valid = sink_port_i && f_valid;
  assign trace_o.data  = f_data;
  assign wptr_o        = wptr_e;
  assign wrap_o        = wrap_e;
  assign full_o        = full_e;
  assign busy_o        = f_count != '0;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_sink_port_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trace_o.valid && !trace_ready_i && sink_port_i && $stable(
      sink_port_i
  ) |=> trace_o.valid && $stable(
      trace_o.data
  ))
  else $error("od_trace_sink: trace word withdrawn or changed before it was taken");
  a_sink_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wrap_e && full_e))
  else $error("od_trace_sink: wrap and full both set");
  a_sink_last_wr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_last_q |-> wr_q)
  else $error("od_trace_sink: a last-word write without its write");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
