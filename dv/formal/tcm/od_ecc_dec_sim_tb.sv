// od_ecc_dec_sim_tb: runs the concurrent form of od_ecc_dec_props (FORMAL not defined) in a
// simulation: every clock a random data word, two random positions, a random error kind and a
// random check enable drive od_ecc_dec_formal_top; 40,000 cycles, then $finish. A failed
// assertion stops the run with an error.
// Run: verilator --binary --timing -Wall --top-module od_ecc_dec_sim_tb (files of
// od_ecc_dec.f with ../../../rtl paths, then this file).
module od_ecc_dec_sim_tb;
  logic               clk = 1'b0;
  logic        [31:0] d;
  logic        [ 5:0] p1;
  logic        [ 5:0] p2;
  logic        [ 1:0] nflip;
  logic               en;
  int unsigned        n = 0;

  od_ecc_dec_formal_top u_top (
      .clk_i  (clk),
      .d_i    (d),
      .p1_i   (p1),
      .p2_i   (p2),
      .nflip_i(nflip),
      .en_i   (en)
  );

  always #5 clk = ~clk;

  always @(negedge clk) begin
    d     <= $urandom();
    p1    <= 6'($urandom_range(38));
    p2    <= 6'($urandom_range(38));
    nflip <= 2'($urandom_range(3));
    en    <= ($urandom_range(7) != 0);
    n     <= n + 1;
    if (n == 40000) begin
      $display("od_ecc_dec_sim_tb: 40000 cycles, done");
      $finish;
    end
  end
endmodule
