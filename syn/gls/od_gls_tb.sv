// od_gls_tb: Icarus bench of the gate-level check (make gls) on the synthesized netlist of
// od_dsp_top in sensor-hub, with the platform's cell models and the macro models of this folder.
// Every flop starts unknown (X), as Icarus starts every register. Both resets are asserted from
// time 0; after eight core clock edges the TCM macros are loaded with the program images
// (od_gls_load.vh, written by gls_prep.py) and the resets are released on a falling clock edge.
// From the release on, every control output (od_gls_ports.sv) is checked at every falling edge:
// one unknown bit fails the check. The program ends the test as on the RTL bench: its retired
// store to tohost passes with the value 1 and fails with any other; no such store within
// +max_cycles core cycles fails. The AXI, APB and interrupt inputs stay idle.
// Plusargs: +tohost=HEX (address of the tohost word), +max_cycles=N, +hart_id=HEX.
// Prints "GLS PASS" or "GLS FAIL: <reason>" as its last line.
`timescale 1ns / 1ps
module od_gls_tb;

  // Port widths of the netlist and the task load_tcms (written by gls_prep.py)
  `include "od_gls_load.vh"

  localparam integer CtrlW = 17;
  localparam integer NumSlot = 2;
  localparam real ClkHalf = 1.25;  // core clock 400 MHz
  localparam real DbgHalf = 5.0;  // debug clock 100 MHz
  localparam integer ResetCycles = 8;
  localparam integer ReportCycles = 200;  // progress line interval

  reg                             clk;
  reg                             dbg_clk;
  reg                             rst_n;
  reg  [                    31:0] tohost;
  reg  [                    31:0] hart_id;
  reg  [                    31:0] max_cycles;
  reg                             released;
  reg                             done;
  reg  [                    31:0] cycles;
  reg  [                    31:0] retired;
  reg  [                    31:0] next_report;

  // Ports of the netlist (widths from the netlist, od_gls_load.vh)
  wire [`OD_GLS_W_axim_req_o-1:0] axim_req;
  wire [`OD_GLS_W_axis_rsp_o-1:0] axis_rsp;
  wire [ `OD_GLS_W_apb_rsp_o-1:0] apb_rsp;
  wire [  `OD_GLS_W_retire_o-1:0] retire;
  wire                            sleep;
  wire                            halted;
  wire                            bus_err;
  wire [    `OD_GLS_W_trace_o-1:0] trace;

  wire [               CtrlW-1:0] ctrl;
  wire [             NumSlot-1:0] store;
  wire [          NumSlot*32-1:0] store_addr;
  wire [          NumSlot*32-1:0] store_wdata;

  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = ~clk;
  end

  initial begin
    dbg_clk = 1'b0;
    #1.3;
    forever #(DbgHalf) dbg_clk = ~dbg_clk;
  end

  od_dsp_top u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .dbg_clk_i  (dbg_clk),
      .dbg_rst_ni (rst_n),
      .test_mode_i(1'b0),
      .boot_addr_i(32'h0000_0000),
      .hart_id_i  (hart_id),
      .ecc_init_i (1'b0),
      .axim_req_o (axim_req),
      .axim_rsp_i ({`OD_GLS_W_axim_rsp_i{1'b0}}),
      .axis_req_i ({`OD_GLS_W_axis_req_i{1'b0}}),
      .axis_rsp_o (axis_rsp),
      .apb_req_i  ({`OD_GLS_W_apb_req_i{1'b0}}),
      .apb_rsp_o  (apb_rsp),
      .irq_i      ({`OD_GLS_W_irq_i{1'b0}}),
      .sleep_o    (sleep),
      .halted_o   (halted),
      .bus_err_o  (bus_err),
      .retire_o   (retire),
      .trace_o    (trace),
      .trace_ready_i(1'b1)
  );

  od_gls_ports u_ports (
      .axim_req_i   (axim_req),
      .axis_rsp_i   (axis_rsp),
      .apb_rsp_i    (apb_rsp),
      .sleep_i      (sleep),
      .halted_i     (halted),
      .bus_err_i    (bus_err),
      .retire_i     (retire),
      .trace_i      (trace),
      .ctrl_o       (ctrl),
      .store_o      (store),
      .store_addr_o (store_addr),
      .store_wdata_o(store_wdata)
  );

  // Names of the control outputs, in the order of od_gls_ports' ctrl_o
  function [8*20-1:0] ctrl_name(input integer i);
    case (i)
      0:       ctrl_name = "axim aw_valid";
      1:       ctrl_name = "axim w_valid";
      2:       ctrl_name = "axim b_ready";
      3:       ctrl_name = "axim ar_valid";
      4:       ctrl_name = "axim r_ready";
      5:       ctrl_name = "axis aw_ready";
      6:       ctrl_name = "axis w_ready";
      7:       ctrl_name = "axis b_valid";
      8:       ctrl_name = "axis ar_ready";
      9:       ctrl_name = "axis r_valid";
      10:      ctrl_name = "apb pready";
      11:      ctrl_name = "sleep_o";
      12:      ctrl_name = "halted_o";
      13:      ctrl_name = "bus_err_o";
      14:      ctrl_name = "retire[0] valid";
      15:      ctrl_name = "retire[1] valid";
      16:      ctrl_name = "trace_o valid";
      default: ctrl_name = "?";
    endcase
  endfunction

  task finish_test(input integer pass, input [8*64-1:0] why);
    begin
      $display("cycles after reset release: %0d, retire records: %0d", cycles, retired);
      if (pass) $display("GLS PASS");
      else $display("GLS FAIL: %0s", why);
      $fflush;
      $finish;
    end
  endtask

  // Reset, load, release
  initial begin
    $timeformat(-9, 1, " ns", 1);
    rst_n       = 1'b0;
    released    = 1'b0;
    done        = 1'b0;
    cycles      = 0;
    retired     = 0;
    next_report = ReportCycles;
    if (!$value$plusargs("tohost=%h", tohost)) begin
      $display("GLS FAIL: no +tohost=ADDR");
      $finish;
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 20000;
    if (!$value$plusargs("hart_id=%h", hart_id)) hart_id = 32'd0;
    repeat (ResetCycles) @(posedge clk);
    load_tcms;
    @(negedge clk);
    rst_n    = 1'b1;
    released = 1'b1;
    $display("reset released at %0t; tohost at %08h, limit %0d cycles", $time, tohost, max_cycles);
    $fflush;
  end

  // Checks, at every falling edge after the release
  integer i;
  integer s;
  always @(negedge clk) begin
    if (released && !done) begin
      if ((^ctrl) === 1'bx) begin
        for (i = 0; i < CtrlW; i = i + 1) begin
          if (ctrl[i] !== 1'b0 && ctrl[i] !== 1'b1) begin
            $display("cycle %0d: control output %0s is %b", cycles, ctrl_name(i), ctrl[i]);
          end
        end
        done = 1'b1;
        finish_test(0, "a control output is unknown after reset");
      end
      for (s = 0; s < NumSlot; s = s + 1) begin
        if (!done && ctrl[14+s]) retired = retired + 1;
        if (!done && store[s] && store_addr[s*32+:32] == tohost) begin
          done = 1'b1;
          if (store_wdata[s*32+:32] === 32'd1) begin
            finish_test(1, "");
          end else begin
            $display("tohost = %08h", store_wdata[s*32+:32]);
            finish_test(0, "the program stored a failure code to tohost");
          end
        end
      end
      cycles = cycles + 1;
      if (cycles == next_report) begin
        $display("cycle %0d: %0d retire records", cycles, retired);
        $fflush;
        next_report = next_report + ReportCycles;
      end
      if (!done && cycles > max_cycles) begin
        done = 1'b1;
        finish_test(0, "no store to tohost within the cycle limit");
      end
    end
  end

endmodule
