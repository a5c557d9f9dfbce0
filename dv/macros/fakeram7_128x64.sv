// fakeram7_128x64: simulation model of the ASAP7 platform macro of the same name: 128 words
// of 64 bits, one port, no write mask; written from the pins of its LEF view and the arcs
// of its Liberty view.
// Function: every input is sampled at the rising edge of clk (setup and hold arcs to clk). With
// ce_in and we_in set, wd_in is written to the word at addr_in (memory_write clocked on clk).
// With ce_in set and we_in clear, the word at addr_in is read (memory_read) and rd_out shows it
// after the edge (rising-edge arc from clk) until the next edge. The views define rd_out only
// after a read: after a write or an edge without ce_in the model drives an undefined word (X,
// random under Verilator), so a user that relies on it reads garbage. The words start random
// (od_macro_pkg); the RAM wrappers reach them by instance name for the testbench backdoor.
// Latency: read data the cycle after the read. Handshakes: none. Simulation only.
module fakeram7_128x64 (
    input  logic        clk,      // clock, rising edge
    input  logic        ce_in,    // chip enable: access at this edge
    input  logic        we_in,    // write (with ce_in); read otherwise
    input  logic [ 6:0] addr_in,  // word address
    input  logic [63:0] wd_in,    // write data
    output logic [63:0] rd_out    // read data
);

  localparam int unsigned Words = 128;
  localparam int unsigned Bits = 64;

  // The handle is set once here; the processes below write the object's words, not the handle.
  /* verilator lint_off PROCASSINIT */
  od_macro_pkg::od_macro_array #(
      .Words(Words),
      .Bits (Bits)
  ) u_array = new(
      $sformatf("%m")
  );
  /* verilator lint_on PROCASSINIT */

  // One process for both kinds of access (a read and a write never share an edge): the array
  // object (a class member) cannot take a nonblocking assignment.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      u_array.mem[addr_in] = wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= u_array.mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end
  /* verilator lint_on BLKSEQ */

  a_fakeram7_128x64_ctrl_known :
  assert property (@(posedge clk) !$isunknown(ce_in) && (!ce_in || !$isunknown({we_in, addr_in})))
  else $error("fakeram7_128x64: unknown chip enable, write enable or address");

endmodule
