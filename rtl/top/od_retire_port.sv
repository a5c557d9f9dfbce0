// od_retire_port: registered retire trace port and status delay of od_dsp_top.
// Function: registers the two retire records of od_core once more, so the SoC (and a trace sink)
// sees flop outputs and the whole cycle (the W-stage age select that orders the two records fans
// out to every field), and delays the core's halted state by the same two registers that a
// record passes (od_core's record register and this one): the record of the last instruction
// before a halt is on retire_o before halted_o rises, and none appears while it is set.
// Latency: one cycle from core_retire_i to retire_o; two cycles from halted_i to halted_o.
// Handshakes: none; the valid bits are reset, the record payloads load only with their valid.
module od_retire_port
  import od_pkg::*;
(
    input  logic              clk_i,          // core clock
    input  logic              rst_ni,         // asynchronous reset, active low
    // From od_core
    input  od_retire_bundle_t core_retire_i,  // records leaving the core's retire register
    input  logic              halted_i,       // core halted by debug
    // To the ports of od_dsp_top
    output od_retire_bundle_t retire_o,       // registered records
    output logic              halted_o        // halted, aligned with the records
);

  localparam int unsigned HaltDelay = 2;

  // ---------------------------------------------------------------------------------------------
  // Retire records
  // ---------------------------------------------------------------------------------------------
  logic              [NUM_SLOT-1:0] retire_valid_q;
  od_retire_bundle_t                retire_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_valid_q
    if (!rst_ni) begin
      retire_valid_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        retire_valid_q[s] <= core_retire_i[s].valid;
      end
    end
  end

  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_retire_q
    always_ff @(posedge clk_i) begin : p_data_q
      if (core_retire_i[s].valid) begin
        retire_data_q[s] <= core_retire_i[s];
      end
    end
  end

  always_comb begin : p_retire
    retire_o = retire_data_q;
    for (int s = 0; s < NUM_SLOT; s++) begin
      retire_o[s].valid = retire_valid_q[s];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Halted status
  // ---------------------------------------------------------------------------------------------
  logic [HaltDelay-1:0] halted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_halted_q
    if (!rst_ni) begin
      halted_q <= '0;
    end else begin
      halted_q <= {halted_q[HaltDelay-2:0], halted_i};
    end
  end

  assign halted_o = halted_q[HaltDelay-1];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_slot1_needs_slot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_valid_q[1] |-> retire_valid_q[0])
  else $error("od_retire_port: record in slot 1 without one in slot 0");
  a_no_record_while_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halted_o |-> (retire_valid_q == '0))
  else $error("od_retire_port: record on the port while halted_o is set");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
