// od_ecc_dec_formal_top: formal harness of od_ecc_dec (ports as doc/tcm.rst, ECC, describes the
// decoder: code word, check enable; corrected data, corrected, uncorrectable, syndrome). The data
// word, the flipped positions, the kind of error and the check enable are free; the checker
// od_ecc_dec_props builds the code word from the specification's code and holds the assertions.
module od_ecc_dec_formal_top (
    input logic        clk_i,    // concurrent assertions only
    input logic [31:0] d_i,      // true data word
    input logic [ 5:0] p1_i,     // first flipped position
    input logic [ 5:0] p2_i,     // second flipped position
    input logic [ 1:0] nflip_i,  // 0 none, 1 one, 2 two, 3 poison
    input logic        en_i      // check enable
);

  logic [38:0] cw;
  logic [31:0] data;
  logic        ce;
  logic        ue;
  logic [ 6:0] syn;

  od_ecc_dec #(
      .Enable(1'b1)
  ) u_dut (
      .cw_i  (cw),
      .en_i  (en_i),
      .data_o(data),
      .ce_o  (ce),
      .ue_o  (ue),
      .syn_o (syn)
  );

  od_ecc_dec_props u_props (
      .clk_i   (clk_i),
      .d_i     (d_i),
      .p1_i    (p1_i),
      .p2_i    (p2_i),
      .nflip_i (nflip_i),
      .en_i    (en_i),
      .cw_o    (cw),
      .dec_data(data),
      .dec_ce  (ce),
      .dec_ue  (ue),
      .dec_syn (syn)
  );

endmodule
