// od_trace_pack_formal_top: formal harness of od_trace_pack. Every input is free (chosen by the
// solver in every cycle); the checker bound by od_trace_pack_bind.sv holds the model, the
// environment assumptions and the assertions.
module od_trace_pack_formal_top
  import od_trace_pkg::*;
(
    // Clock and reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Packet in, pad request
    input  logic                 pkt_valid_i,
    output logic                 pkt_ready_o,
    input  od_trace_pkt_t        pkt_i,
    input  logic                 pad_i,
    // Word out, status
    output logic                 word_valid_o,
    input  logic                 word_ready_i,
    output logic          [63:0] word_o,
    output logic                 empty_o
);

  od_trace_pack u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pkt_valid_i (pkt_valid_i),
      .pkt_ready_o (pkt_ready_o),
      .pkt_i       (pkt_i),
      .pad_i       (pad_i),
      .word_valid_o(word_valid_o),
      .word_ready_i(word_ready_i),
      .word_o      (word_o),
      .empty_o     (empty_o)
  );

endmodule
