// od_align_if: the ports of od_align as one interface for the class-based align testbench.
// The test drives inputs after the falling clock edge and samples outputs one time step later.
interface od_align_if (
  input logic clk_i  // core clock
);
  logic               rst_ni;
  // Line write
  logic               fl_valid_i;
  od_pkg::line_addr_t fl_addr_i;
  logic [1:0]         fl_start_i;
  logic [1:0]         fl_end_i;
  logic [63:0]        fl_data_i;
  logic [1:0]         fl_fault_i;
  logic               fl_taken_i;
  logic [31:0]        fl_target_i;
  logic [1:0]         fl_loop_end_i;
  // Queue status
  logic [2:0]         fq_count_o;
  // Flush
  logic               flush_i;
  // Bundle
  od_pkg::od_bundle_t bundle_o;
  logic [1:0]         consume_i;
endinterface
