// od_axi_slave_ax: address-request queue of one direction of the AXI4 slave (AR or AW).
// Function: requests enter an AX_DEPTH FIFO while fewer than Cfg.axis_outstanding bursts of
// this direction are between the request and its last response (the last R beat, or B); the
// FIFO head goes to the burst generator. The count rises with every accepted request and falls
// with every burst_done_i.
// Handshakes: AXI4 valid/ready on the request side; ax_ready_o is the AND of two registers
// (FIFO not full, count below the limit). head_valid_o/head_ready_i on the FIFO head, which is
// held unchanged until taken. burst_done_i is a one-cycle event per burst.
// Latency: a request accepted in cycle t is at the head from t+1.
module od_axi_slave_ax
  import od_axi_slave_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg  = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             id_t = logic                      [3:0]
) (
    // Clock and reset
    input  logic clk_i,         // clock
    input  logic rst_ni,        // asynchronous reset, active low
    // AXI4 request channel (AR or AW)
    input  logic ax_valid_i,    // request valid
    output logic ax_ready_o,    // request taken
    input  id_t  ax_id_i,       // request ID
    input  ax_t  ax_i,          // address, length, size and burst type
    // FIFO head, to the burst generator
    output logic head_valid_o,  // a request is at the head
    input  logic head_ready_i,  // the head is taken
    output id_t  head_id_o,     // its ID
    output ax_t  head_o,        // its address fields
    // Response side
    input  logic burst_done_i   // the last response of a burst is taken
);

  // -----------------------------------------------------------------------------------------------
  // Geometry and parameter checks
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned NOut = Cfg.axis_outstanding;
  localparam int unsigned OutW = $clog2(NOut + 1);

  if (!od_pkg::od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_axi_slave_ax: illegal configuration");
  end
  if (NOut < 1) begin : g_check_out
    $error("od_axi_slave_ax: at least one burst outstanding");
  end

  typedef logic [OutW-1:0] out_cnt_t;

  typedef struct packed {
    id_t id;
    ax_t ax;
  } ax_entry_t;

  // -----------------------------------------------------------------------------------------------
  // Outstanding bursts: accepted and not yet answered
  // -----------------------------------------------------------------------------------------------
  out_cnt_t  out_q;
  out_cnt_t  out_d;
  logic      room;  // fewer than NOut bursts outstanding
  logic      fifo_ready;
  logic      take;
  ax_entry_t in_entry;
  ax_entry_t head;

  assign room       = (out_q != out_cnt_t'(NOut));
  assign take       = ax_valid_i & room & fifo_ready;
  assign ax_ready_o = room & fifo_ready;

  always_comb begin
    out_d = out_q;
    if (take && !burst_done_i) begin
      out_d = out_q + out_cnt_t'(1);
    end else if (burst_done_i && !take) begin
      out_d = out_q - out_cnt_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      out_q <= out_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Request FIFO
  // -----------------------------------------------------------------------------------------------
  assign in_entry.id = ax_id_i;
  assign in_entry.ax = ax_i;

  /* verilator lint_off PINCONNECTEMPTY */
  // The fill level is not needed: the room check uses in_ready
  od_fifo #(
      .Depth      (AX_DEPTH),
      .T          (ax_entry_t),
      .FallThrough(1'b0)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ax_valid_i & room),
      .in_ready_o (fifo_ready),
      .in_data_i  (in_entry),
      .out_valid_o(head_valid_o),
      .out_ready_i(head_ready_i),
      .out_data_o (head),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign head_id_o = head.id;
  assign head_o    = head.ax;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only
  /* verilator lint_off SYNCASYNCNET */
  // The range check exists only where the counter can hold values above the limit
  if ((1 << OutW) - 1 > NOut) begin : g_out_range
    a_out_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_q <= out_cnt_t'(NOut))
    else $error("od_axi_slave_ax: more bursts outstanding than configured");
  end

  // A burst is answered only after it was accepted
  a_done_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_done_i |-> (out_q != '0))
  else $error("od_axi_slave_ax: burst response without an outstanding burst");

  // AXI4: a presented request stays presented, unchanged, until taken
  a_ax_hold :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ax_valid_i && !ax_ready_o |=> ax_valid_i && $stable(
      {ax_id_i, ax_i}
  ))
  else $error("od_axi_slave_ax: request withdrawn or changed before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
