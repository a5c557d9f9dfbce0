// od_fakeregfile_model: simulation model of the ASAP7 fakeregfile macros (Words words of Bits
// bits, one read and one write port, per-bit write mask), behind the named models
// fakeregfile_<Words>x<Bits>; written from the pins of their LEF views and the arcs of their
// Liberty views.
// Function: the read pins are sampled at the rising edge of rclk, the write pins at the rising
// edge of wclk (setup and hold arcs). With wen_in set, the bits of wdata_in whose wmask_in bit
// is set are written to the word at waddr_in (wdata_in and wmask_in both carry memory_write
// clocked on wclk; the views give no mask polarity, the model takes a set bit as "write").
// With ren_in set, the word at raddr_in is read (memory_read) and rdata_out shows it after the
// edge (rising-edge arc from rclk) until the next rclk edge; without ren_in the model drives an
// undefined word (X, random under Verilator). The views do not order a read and a write of the
// same word at the same edge: the model returns the word before the write. The words start
// random (od_macro_pkg) and are registered under this instance's name (u_model inside the named
// model), where the RAM wrapper's backdoor finds them.
// Latency: read data the cycle after the read. Handshakes: none. Simulation only.
module od_fakeregfile_model #(
    parameter  int unsigned Words = 64,             // words, a power of two
    parameter  int unsigned Bits  = 64,             // bits per word
    parameter  string       Name  = "fakeregfile",  // macro name, for the messages
    localparam int unsigned AddrW = $clog2(Words)
) (
    // Read port
    input  logic             rclk,       // read clock, rising edge
    input  logic             ren_in,     // read at this edge
    input  logic [AddrW-1:0] raddr_in,   // read word address
    output logic [ Bits-1:0] rdata_out,  // read data
    // Write port
    input  logic             wclk,       // write clock, rising edge
    input  logic             wen_in,     // write at this edge
    input  logic [AddrW-1:0] waddr_in,   // write word address
    input  logic [ Bits-1:0] wdata_in,   // write data
    input  logic [ Bits-1:0] wmask_in    // bits to write (set = write)
);

  if ((Words < 2) || ((Words & (Words - 1)) != 0)) begin : g_check_words
    $error("od_fakeregfile_model: Words must be a power of two");
  end
  if ((Bits < 1) || (Bits > od_macro_pkg::MaxBits)) begin : g_check_bits
    $error("od_fakeregfile_model: Bits out of range");
  end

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

  a_fakeregfile_rd_known :
  assert property (@(posedge rclk) !$isunknown(ren_in) && (!ren_in || !$isunknown(raddr_in)))
  else $error("%s: unknown read enable or address", Name);

  a_fakeregfile_wr_known :
  assert property (@(posedge wclk) !$isunknown(
      wen_in
  ) && (!wen_in || !$isunknown(
      {waddr_in, wmask_in}
  )))
  else $error("%s: unknown write enable, address or mask", Name);

endmodule
