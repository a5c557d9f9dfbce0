// od_ecc_enc: encoder of the (39,32) Hsiao SECDED code of the TCMs (doc/tcm.rst, ECC).
// Function: check bit i is the XOR of the data bits whose column od_tcm_pkg::ecc_col(j) has bit
// i set (15, 15, 14, 14, 14, 12 and 12 data bits). With Enable clear the check bits are 0.
// Latency: combinational (one XOR tree of at most 15 inputs per check bit).
// Handshakes: none.
module od_ecc_enc
  import od_tcm_pkg::*;
#(
    parameter bit Enable = 1'b1  // Cfg.ecc_en
) (
    // Data in, check bits out
    input  logic     [ECC_DATA_W-1:0] data_i,  // data word
    output ecc_syn_t                  check_o  // its check bits
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks: the matrix columns are distinct values of weight three
  // -----------------------------------------------------------------------------------------------
  for (genvar j = 0; j < ECC_DATA_W; j++) begin : g_check_col
    if (($countones(ecc_col(j)) != 3) || ((j > 0) && (ecc_col(j) <= ecc_col(j - 1)))) begin : g_bad
      $error("od_ecc_enc: parity-check column %0d is not a new weight-3 value", j);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Check bits
  // -----------------------------------------------------------------------------------------------
  for (genvar i = 0; i < ECC_CHECK_W; i++) begin : g_check
    logic [ECC_DATA_W-1:0] sel;  // data bits that enter check bit i

    for (genvar j = 0; j < ECC_DATA_W; j++) begin : g_sel
      localparam ecc_syn_t Col = ecc_col(j);
      assign sel[j] = Col[i] ? data_i[j] : 1'b0;
    end

    assign check_o[i] = Enable ? ^sel : 1'b0;
  end

endmodule
