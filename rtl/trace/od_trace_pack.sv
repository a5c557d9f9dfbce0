// od_trace_pack: packet packer of the instruction trace encoder (doc/trace.rst, Pipeline).
// Function: appends each packet (1 to 16 bytes) at the fill position of a 24-byte buffer and
// moves the oldest complete 64-bit word to the word FIFO, one per cycle. Bytes above the fill
// are kept zero, so the append is an OR of the packet shifted by the fill; the shift has eight
// byte positions (three levels of 2:1 multiplexers) because a packet is taken only when at most
// seven bytes stay after this cycle's word. pad_i completes a partial word with PAD bytes (0x00)
// in a cycle without a packet.
// Latency: a packet that completes a word is in word_o in the next cycle.
// Handshakes: pkt_valid_i/pkt_ready_o, word_valid_o/word_ready_i; pkt_ready_o depends on the
// fill and word_ready_i only.
module od_trace_pack
  import od_trace_pkg::*;
(
    input  logic                 clk_i,         // core clock
    input  logic                 rst_ni,        // asynchronous reset, active low
    // From od_trace_ser
    input  logic                 pkt_valid_i,   // a packet is offered
    output logic                 pkt_ready_o,   // the packer takes it
    input  od_trace_pkt_t        pkt_i,         // bytes (zero above the length) and length
    // Pad request
    input  logic                 pad_i,         // complete a partial word with PAD bytes
    // To the word FIFO
    output logic                 word_valid_o,  // a complete word is held
    input  logic                 word_ready_i,  // the FIFO takes it
    output logic          [63:0] word_o,        // stream bytes 0 .. 7 in lanes 0 .. 7
    // Status
    output logic                 empty_o        // no byte is held
);

  localparam int unsigned BufBytes = 24;
  localparam int unsigned FillW = 5;  // 0 .. 23

  typedef logic [BufBytes-1:0][7:0] buf_t;

  buf_t             buf_q;
  logic [FillW-1:0] fill_q;

  // ---------------------------------------------------------------------------------------------
  // Word out, packet in
  // ---------------------------------------------------------------------------------------------
  logic             out;  // a word leaves this cycle
  logic [FillW-1:0] fill_after;  // fill after the word left
  logic             take;
  buf_t             shifted;
  buf_t             appended;
  logic [FillW-1:0] fill_d;
  logic             partial;

  assign word_valid_o = fill_q >= FillW'(8);
  assign word_o       = buf_q[7:0];
  assign out          = word_valid_o && word_ready_i;
  assign fill_after   = out ? (fill_q - FillW'(8)) : fill_q;
  assign pkt_ready_o  = fill_after <= FillW'(7);
  assign take         = pkt_valid_i && pkt_ready_o;
  assign shifted      = out ? (buf_q >> 64) : buf_q;
  assign partial      = fill_after[2:0] != '0;

  // Byte shifter: the packet moved up by fill_after[2:0] bytes, one 2:1 level per bit
  always_comb begin : p_append
    buf_t s;
    s = {64'd0, pkt_i.bytes};
    for (int b = 0; b < 3; b++) begin
      if (fill_after[b]) begin
        s = s << (8 << b);
      end
    end
    appended = take ? (shifted | s) : shifted;
  end

  always_comb begin : p_fill
    fill_d = fill_after;
    if (take) begin
      fill_d = fill_after + pkt_i.len;
    end else if (pad_i && partial && (fill_after < FillW'(8))) begin
      fill_d = FillW'(8);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers: the fill is control state; the buffer bytes above the fill are kept zero, so the
  // buffer is reset as well
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_q
    if (!rst_ni) begin
      fill_q <= '0;
      buf_q  <= '0;
    end else if (take || out || (fill_d != fill_q)) begin
      fill_q <= fill_d;
      buf_q  <= appended;
    end
  end

  assign empty_o = fill_q == '0;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_pack_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q < FillW'(BufBytes))
  else $error("od_trace_pack: fill beyond the buffer");
  a_pack_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pkt_valid_i |-> (pkt_i.len != '0) && (32'(pkt_i.len) <= PKT_BYTES))
  else $error("od_trace_pack: packet length out of range");
  a_pack_zero_above_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pkt_valid_i |-> ((pkt_i.bytes >> (8 * pkt_i.len)) == '0))
  else $error("od_trace_pack: packet bytes beyond its length are not zero");
  a_pack_zero_above_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (buf_q >> (8 * fill_q)) == '0)
  else $error("od_trace_pack: buffer bytes beyond the fill are not zero");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
