// od_gls_ports: port adapter of the gate-level check (make gls). The synthesized netlist of
// od_dsp_top carries each struct port as one flat vector; this module, translated to plain
// Verilog by Yosys for Icarus (which cannot read the packages), picks out of those vectors the
// control outputs the check requires known after reset, and the retire-trace fields that end the
// test program.
// ctrl_o, one bit per control output (od_gls_tb.sv names them in the same order):
//   [4:0]   AXI master: aw_valid, w_valid, b_ready, ar_valid, r_ready
//   [9:5]   AXI slave: aw_ready, w_ready, b_valid, ar_ready, r_valid
//   [10]    APB: pready
//   [13:11] status: sleep_o, halted_o, bus_err_o
//   [15:14] retire trace: valid of slot 0 and slot 1
//   [16]    trace port: trace_o.valid
// store_o[s]: slot s retires a committed store (valid, not trapped, not predicated off) to
// store_addr_o[s] with store_wdata_o[s].
// Latency: combinational. Handshakes: none. Verification only, never synthesized into the block.
module od_gls_ports
  import od_pkg::*;
#(
    localparam int unsigned CtrlW = 17
) (
    // Outputs of the netlist
    input  od_axi_pkg::mst_req_t                axim_req_i,
    input  od_axi_pkg::slv_rsp_t                axis_rsp_i,
    input  od_apb_pkg::apb_rsp_t                apb_rsp_i,
    input  logic                                sleep_i,
    input  logic                                halted_i,
    input  logic                                bus_err_i,
    input  od_retire_bundle_t                   retire_i,
    input  od_trace_port_t                      trace_i,
    // Control outputs
    output logic                 [   CtrlW-1:0] ctrl_o,
    // Committed stores of the two slots
    output logic                 [NUM_SLOT-1:0] store_o,
    output word_t                [NUM_SLOT-1:0] store_addr_o,
    output word_t                [NUM_SLOT-1:0] store_wdata_o
);

  if (NUM_SLOT != 2) begin : g_check_slots
    $error("od_gls_ports: ctrl_o is laid out for two retire slots");
  end

  assign ctrl_o[0]  = axim_req_i.aw_valid;
  assign ctrl_o[1]  = axim_req_i.w_valid;
  assign ctrl_o[2]  = axim_req_i.b_ready;
  assign ctrl_o[3]  = axim_req_i.ar_valid;
  assign ctrl_o[4]  = axim_req_i.r_ready;
  assign ctrl_o[5]  = axis_rsp_i.aw_ready;
  assign ctrl_o[6]  = axis_rsp_i.w_ready;
  assign ctrl_o[7]  = axis_rsp_i.b_valid;
  assign ctrl_o[8]  = axis_rsp_i.ar_ready;
  assign ctrl_o[9]  = axis_rsp_i.r_valid;
  assign ctrl_o[10] = apb_rsp_i.pready;
  assign ctrl_o[11] = sleep_i;
  assign ctrl_o[12] = halted_i;
  assign ctrl_o[13] = bus_err_i;
  assign ctrl_o[14] = retire_i[0].valid;
  assign ctrl_o[15] = retire_i[1].valid;
  assign ctrl_o[16] = trace_i.valid;

  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_slot
    assign store_o[s] = retire_i[s].valid && !retire_i[s].trap && !retire_i[s].pred_off &&
        (retire_i[s].mem[0].kind == MEMK_STORE);
    assign store_addr_o[s] = retire_i[s].mem[0].addr;
    assign store_wdata_o[s] = retire_i[s].mem[0].wdata;
  end

endmodule
