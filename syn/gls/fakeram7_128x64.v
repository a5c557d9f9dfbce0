// fakeram7_128x64: Icarus model of the ASAP7 platform macro of the same name (128 words of 64
// bits, one port, no write mask) for the gate-level check (make gls); the macro models of the
// test bench need class support that Icarus lacks. The behaviour is that of
// syn/gls/od_gls_ram_body.vh. Latency: read data the cycle after the read. Handshakes: none.
// Simulation only.
module fakeram7_128x64 (
    input             clk,      // clock, rising edge
    input             ce_in,    // chip enable: access at this edge
    input             we_in,    // write (with ce_in); read otherwise
    input      [ 6:0] addr_in,  // word address
    input      [63:0] wd_in,    // write data
    output reg [63:0] rd_out    // read data
);

  localparam integer Words = 128;
  localparam integer Width = 64;

`include "od_gls_ram_body.vh"

endmodule
