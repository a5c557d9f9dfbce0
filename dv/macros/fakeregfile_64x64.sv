// fakeregfile_64x64: simulation model of the ASAP7 platform macro of the same name: 64 words
// of 64 bits, one read and one write port, per-bit write mask; the pins of its LEF view, the
// behaviour of od_fakeregfile_model (its header gives the timing arcs and the read-during-write
// order), whose instance u_model holds the words for the RAM wrappers' backdoor.
// Latency: read data the cycle after the read. Handshakes: none. Simulation only.
module fakeregfile_64x64 (
    // Read port
    input  logic        rclk,       // read clock, rising edge
    input  logic        ren_in,     // read at this edge
    input  logic [ 5:0] raddr_in,   // read word address
    output logic [63:0] rdata_out,  // read data
    // Write port
    input  logic        wclk,       // write clock, rising edge
    input  logic        wen_in,     // write at this edge
    input  logic [ 5:0] waddr_in,   // write word address
    input  logic [63:0] wdata_in,   // write data
    input  logic [63:0] wmask_in    // bits to write (set = write)
);

  od_fakeregfile_model #(
      .Words(64),
      .Bits (64),
      .Name ("fakeregfile_64x64")
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule
