// fakeram7_64x25: Icarus model of the ASAP7 platform macro of the same name (64 words of 25
// bits, one port, no write mask) for the gate-level check (make gls); the macro models of the
// test bench need class support that Icarus lacks. The behaviour is that of
// syn/gls/od_gls_ram_body.vh. Latency: read data the cycle after the read. Handshakes: none.
// Simulation only.
module fakeram7_64x25 (
    input             clk,      // clock, rising edge
    input             ce_in,    // chip enable: access at this edge
    input             we_in,    // write (with ce_in); read otherwise
    input      [ 5:0] addr_in,  // word address
    input      [24:0] wd_in,    // write data
    output reg [24:0] rd_out    // read data
);

  localparam integer Words = 64;
  localparam integer Width = 25;

`include "od_gls_ram_body.vh"

endmodule
