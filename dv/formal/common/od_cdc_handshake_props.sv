// od_cdc_handshake_props: properties of od_cdc_handshake observed at its ports, written from the
// od_cdc_handshake section of doc/common.rst and the module header. Instantiated by the formal
// top (FORMAL defined: immediate assertions, checked at every step of a proof with two free
// clocks) and bound into every od_cdc_handshake of the top-level bench by
// od_cdc_handshake_bind.sv (concurrent SVA for Verilator, each clocked in its own domain).
// Model: a toggle per source handshake (source clock) and per destination handshake
// (destination clock); a word is in flight while they differ; the value of the last word taken
// by the source. Edge counters of both domains measure the waits.
// Properties: a word is presented at the destination only while one is in flight (no loss, no
// duplicate), with the value the source handed over; the source is ready only when no word is
// in flight; the crossing word is held from the source handshake until the source is ready
// again (what the max-delay constraint of the data path relies on); dst_valid_o rises at most
// SyncStages destination edges after the source handshake, and src_ready_o at most SyncStages
// source edges after the destination handshake.
module od_cdc_handshake_props #(
    parameter int unsigned DataW      = 4,
    parameter int unsigned SyncStages = 2
) (
    // Source clock domain
    input logic             clk_src_i,
    input logic             rst_src_ni,
    input logic             src_valid_i,
    input logic             src_ready_o,
    input logic [DataW-1:0] src_data_i,
    // Destination clock domain
    input logic             clk_dst_i,
    input logic             rst_dst_ni,
    input logic             dst_valid_o,
    input logic             dst_ready_i,
    input logic [DataW-1:0] dst_data_o
);

  localparam int unsigned WaitW = $clog2(SyncStages + 2);

  // -----------------------------------------------------------------------------------------------
  // Model
  // -----------------------------------------------------------------------------------------------
  logic             sent_q;  // toggles per source handshake
  logic [DataW-1:0] word_q;  // last word taken by the source
  logic             recv_q;  // toggles per destination handshake
  logic             in_flight;
  logic [WaitW-1:0] dst_wait_q;  // destination edges with a word in flight and not presented
  logic [WaitW-1:0] src_wait_q;  // source edges with the word taken and the source not ready

  assign in_flight = (sent_q != recv_q);

  always_ff @(posedge clk_src_i or negedge rst_src_ni) begin
    if (!rst_src_ni) begin
      sent_q     <= 1'b0;
      src_wait_q <= '0;
    end else begin
      sent_q     <= sent_q ^ (src_valid_i & src_ready_o);
      src_wait_q <= (!src_ready_o && !in_flight) ? src_wait_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk_src_i) begin
    if (src_valid_i && src_ready_o) begin
      word_q <= src_data_i;
    end
  end

  always_ff @(posedge clk_dst_i or negedge rst_dst_ni) begin
    if (!rst_dst_ni) begin
      recv_q     <= 1'b0;
      dst_wait_q <= '0;
    end else begin
      recv_q     <= recv_q ^ (dst_valid_o & dst_ready_i);
      dst_wait_q <= (in_flight && !dst_valid_o) ? dst_wait_q + 1'b1 : '0;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Property expressions
  // -----------------------------------------------------------------------------------------------
  logic p_dst_in_flight;
  logic p_dst_data;
  logic p_src_ready;
  logic p_word_held;
  logic p_dst_latency;
  logic p_src_latency;

  assign p_dst_in_flight = !dst_valid_o || in_flight;
  assign p_dst_data      = !dst_valid_o || (dst_data_o == word_q);
  assign p_src_ready     = !src_ready_o || !in_flight;
  assign p_word_held     = src_ready_o || (dst_data_o == word_q);
  assign p_dst_latency   = (32'(dst_wait_q) <= SyncStages);
  assign p_src_latency   = (32'(src_wait_q) <= SyncStages);

`ifdef FORMAL
  // -----------------------------------------------------------------------------------------------
  // Formal: both domains are reset together (the module's reset rule); the first step is in reset
  // -----------------------------------------------------------------------------------------------
  logic init_q = 1'b0;
  (* gclk *)logic formal_clk;

  always_ff @(posedge formal_clk) begin
    init_q <= 1'b1;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_src_ni);
    end
    assume (rst_src_ni == rst_dst_ni);
    if (rst_src_ni) begin
      f_dst_in_flight : assert (p_dst_in_flight);
      f_dst_data : assert (p_dst_data);
      f_src_ready : assert (p_src_ready);
      f_word_held : assert (p_word_held);
      f_dst_latency : assert (p_dst_latency);
      f_src_latency : assert (p_src_latency);
    end
  end
`else
  // -----------------------------------------------------------------------------------------------
  // Simulation: the same expressions as concurrent assertions, each in its clock domain
  // -----------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  a_dst_in_flight :
  assert property (@(posedge clk_dst_i) disable iff (!rst_dst_ni) p_dst_in_flight)
  else $error("od_cdc_handshake_props: word presented with none in flight");
  a_dst_data :
  assert property (@(posedge clk_dst_i) disable iff (!rst_dst_ni) p_dst_data)
  else $error("od_cdc_handshake_props: word %h presented, %h sent", dst_data_o, word_q);
  a_src_ready :
  assert property (@(posedge clk_src_i) disable iff (!rst_src_ni) p_src_ready)
  else $error("od_cdc_handshake_props: source ready with a word in flight");
  a_word_held :
  assert property (@(posedge clk_src_i) disable iff (!rst_src_ni) p_word_held)
  else $error("od_cdc_handshake_props: crossing word changed during the transfer");
  a_dst_latency :
  assert property (@(posedge clk_dst_i) disable iff (!rst_dst_ni) p_dst_latency)
  else $error("od_cdc_handshake_props: word not presented after %0d edges", dst_wait_q);
  a_src_latency :
  assert property (@(posedge clk_src_i) disable iff (!rst_src_ni) p_src_latency)
  else $error("od_cdc_handshake_props: source not ready after %0d edges", src_wait_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
