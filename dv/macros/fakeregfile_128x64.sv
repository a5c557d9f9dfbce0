// fakeregfile_128x64: simulation model of the ASAP7 platform macro of the same name: 128 words
// of 64 bits, one read and one write port, per-bit write mask; written from the pins of
// its LEF view and the arcs of its Liberty view.
// Function: the read pins are sampled at the rising edge of rclk, the write pins at the rising
// edge of wclk (setup and hold arcs). With wen_in set, the bits of wdata_in whose wmask_in bit
// is set are written to the word at waddr_in (wdata_in and wmask_in both carry memory_write
// clocked on wclk; the views give no mask polarity, the model takes a set bit as "write").
// With ren_in set, the word at raddr_in is read (memory_read) and rdata_out shows it after the
// edge (rising-edge arc from rclk) until the next rclk edge; without ren_in the model drives an
// undefined word (X, random under Verilator). The views do not order a read and a write of the
// same word at the same edge: the model returns the word before the write. The words start
// random (od_macro_pkg); the RAM wrappers reach them by instance name for the backdoor.
// Latency: read data the cycle after the read. Handshakes: none. Simulation only.
module fakeregfile_128x64 (
    // Read port
    input  logic        rclk,       // read clock, rising edge
    input  logic        ren_in,     // read at this edge
    input  logic [ 6:0] raddr_in,   // read word address
    output logic [63:0] rdata_out,  // read data
    // Write port
    input  logic        wclk,       // write clock, rising edge
    input  logic        wen_in,     // write at this edge
    input  logic [ 6:0] waddr_in,   // write word address
    input  logic [63:0] wdata_in,   // write data
    input  logic [63:0] wmask_in    // bits to write (set = write)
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

  // The ports are separate processes; the array object orders a read and a write of the same
  // word in one time step (old word), whichever process runs first.
  always @(posedge wclk) begin
    if (wen_in) begin
      u_array.masked_write(32'(waddr_in), wdata_in, wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= u_array.read_port(32'(raddr_in));
    end else begin
      rdata_out <= 'x;
    end
  end

  a_fakeregfile_128x64_rd_known :
  assert property (@(posedge rclk) !$isunknown(ren_in) && (!ren_in || !$isunknown(raddr_in)))
  else $error("fakeregfile_128x64: unknown read enable or address");

  a_fakeregfile_128x64_wr_known :
  assert property (@(posedge wclk) !$isunknown(
      wen_in
  ) && (!wen_in || !$isunknown(
      {waddr_in, wmask_in}
  )))
  else $error("fakeregfile_128x64: unknown write enable, address or mask");

endmodule
