// od_tb_if: the signals the class-based environment sees: clocks, resets, reset-sampled inputs,
// the retire bundle and the status outputs of od_dsp_top.
interface od_tb_if (
  input logic clk,
  input logic dbg_clk
);
  logic                      rst_n = 1'b0;       // low from time 0 (power-up reset)
  logic                      dbg_rst_n = 1'b0;
  logic [31:0]               boot_addr;
  logic [31:0]               hart_id;
  od_pkg::od_retire_bundle_t retire;
  logic                      sleep;
  logic                      halted;
  logic                      bus_err;
endinterface
