// od_ecc_dec: decoder and corrector of the (39,32) Hsiao SECDED code (doc/tcm.rst, ECC).
// Function: syndrome = stored check bits XOR the check bits of the stored data (od_ecc_enc).
// Syndrome 0: clean. Equal to the column of data bit j: that bit is flipped back (corrected).
// One bit set: a check bit is wrong, the data is right (corrected). Anything else (even weight,
// an unused weight-3 value, weight 5 or 7): uncorrectable, the data is passed on as read. With
// en_i (the TCM's check enable) or Enable clear nothing is reported and the data passes as read.
// Latency: combinational: the encoder's XOR tree, a 7-bit compare per data bit and one XOR.
// Handshakes: none.
module od_ecc_dec
  import od_tcm_pkg::*;
#(
    parameter bit Enable = 1'b1  // Cfg.ecc_en
) (
    // Code word in
    input  ecc_cw_t                   cw_i,    // {check, data} as read from the RAM
    input  logic                      en_i,    // check enable
    // Result
    output logic     [ECC_DATA_W-1:0] data_o,  // corrected data
    output logic                      ce_o,    // a single-bit error was corrected
    output logic                      ue_o,    // uncorrectable error
    output ecc_syn_t                  syn_o    // syndrome (0 when not checked)
);

  logic     [ECC_DATA_W-1:0] data;
  ecc_syn_t                  check;
  ecc_syn_t                  recomp;
  ecc_syn_t                  syn;
  logic     [ECC_DATA_W-1:0] flip;  // data bit j is the one in error
  logic                      syn_one;  // the syndrome has one bit set: a check bit in error

  assign data  = cw_i[ECC_DATA_W-1:0];
  assign check = cw_i[ECC_CW_W-1:ECC_DATA_W];

  od_ecc_enc #(
      .Enable(Enable)
  ) u_enc (
      .data_i (data),
      .check_o(recomp)
  );

  assign syn = (Enable && en_i) ? (check ^ recomp) : '0;

  for (genvar j = 0; j < ECC_DATA_W; j++) begin : g_flip
    assign flip[j] = (syn == ecc_col(j));
  end

  assign syn_one = (syn != '0) && ((syn & (syn - ecc_syn_t'(1))) == '0);

  assign data_o  = data ^ flip;
  assign ce_o    = (|flip) | syn_one;
  assign ue_o    = (syn != '0) & ~ce_o;
  assign syn_o   = syn;

endmodule
