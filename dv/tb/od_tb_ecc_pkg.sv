// od_tb_ecc_pkg: the test bench's own encoder of the TCM SECDED code (doc/tcm.rst, ECC), written
// from the specification and independently of the design's od_ecc_enc: the parity-check column
// of data bit j is the j-th three-bit combination {a < b < c} of the seven check bits, taken in
// ascending order of its value 2^a + 2^b + 2^c (c outermost, then b, then a). The backdoors of
// the top-level bench and of the TCM and AXI-slave unit benches write RAM words with it.
// Latency: none (functions). Handshakes: none. Simulation only.
package od_tb_ecc_pkg;

  // Check bits of a 32-bit data word
  function automatic logic [6:0] tb_ecc_check(logic [31:0] d);
    logic [6:0] c;
    int         j;
    c = '0;
    j = 0;
    for (int hi = 2; hi < 7; hi++) begin
      for (int mid = 1; mid < hi; mid++) begin
        for (int lo = 0; lo < mid; lo++) begin
          if (j < 32) begin
            if (d[j]) begin
              c[hi]  = ~c[hi];
              c[mid] = ~c[mid];
              c[lo]  = ~c[lo];
            end
          end
          j++;
        end
      end
    end
    return c;
  endfunction

  // A DTCM bank RAM word: {check, data}
  function automatic logic [38:0] tb_ecc_dtcm_word(logic [31:0] d);
    return {tb_ecc_check(d), d};
  endfunction

  // An ITCM bank RAM word: {cw_hi, cw_lo}, each code word {check, data} of one half
  function automatic logic [77:0] tb_ecc_itcm_word(logic [63:0] d);
    return {tb_ecc_dtcm_word(d[63:32]), tb_ecc_dtcm_word(d[31:0])};
  endfunction

  // The data of an ITCM RAM word
  function automatic logic [63:0] tb_ecc_itcm_data(logic [77:0] w);
    return {w[70:39], w[31:0]};
  endfunction

endpackage
