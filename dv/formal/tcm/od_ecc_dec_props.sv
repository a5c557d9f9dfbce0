// od_ecc_dec_props: properties of the (39,32) SECDED decoder od_ecc_dec, written from
// doc/tcm.rst (ECC, Code) without reference to the design's encoder: the checker builds the
// code word of the free data word d_i from the page's column table H[0..31] (data bit j: the
// j-th 7-bit value with three bits set, ascending; check bit i: the column 1 << i), flips one
// or two of its 39 bits (positions p1_i, p2_i) or poisons it (check bits XOR 0x03), and states
// what the decoder must answer. With FORMAL defined the expressions are immediate assertions
// (SymbiYosys), otherwise the same expressions as concurrent assertions (Verilator).
// Properties, check enable set: no flip: data d_i, no flag, syndrome 0; one flip anywhere in the
// 39 bits: data d_i (corrected), ce_o, not ue_o, syndrome the column of the flipped bit; two
// distinct flips: ue_o, not ce_o, syndrome the XOR of the two columns; poison: ue_o, syndrome
// 0x03. Check enable clear: data as read, no flag, syndrome 0. Never ce_o and ue_o together.
module od_ecc_dec_props (
    // Clock (concurrent assertions only)
    input  logic        clk_i,
    // Stimulus (free)
    input  logic [31:0] d_i,       // true data word
    input  logic [ 5:0] p1_i,      // first flipped bit position (0..38)
    input  logic [ 5:0] p2_i,      // second flipped bit position (0..38)
    input  logic [ 1:0] nflip_i,   // 0 none, 1 one flip (p1), 2 two flips (p1, p2), 3 poison
    input  logic        en_i,      // check enable
    // Decoder under check
    output logic [38:0] cw_o,      // code word presented to the decoder (built here)
    input  logic [31:0] dec_data,  // od_ecc_dec data_o
    input  logic        dec_ce,    // od_ecc_dec ce_o
    input  logic        dec_ue,    // od_ecc_dec ue_o
    input  logic [ 6:0] dec_syn    // od_ecc_dec syn_o
);

  // Columns of the data bits as doc/tcm.rst, Code, prints them (the 7-bit values with three
  // bits set, ascending, the first 32); check bit i has the column 1 << i
  localparam logic [31:0][6:0] HCOL = {
    7'h62,
    7'h61,
    7'h58,
    7'h54,
    7'h52,
    7'h51,
    7'h4C,
    7'h4A,
    7'h49,
    7'h46,
    7'h45,
    7'h43,
    7'h38,
    7'h34,
    7'h32,
    7'h31,
    7'h2C,
    7'h2A,
    7'h29,
    7'h26,
    7'h25,
    7'h23,
    7'h1C,
    7'h1A,
    7'h19,
    7'h16,
    7'h15,
    7'h13,
    7'h0E,
    7'h0D,
    7'h0B,
    7'h07
  };

  // Column of code-word bit k (0..38)
  function automatic logic [6:0] col(int unsigned k);
    if (k >= 32) col = 7'(1 << (k - 32));
    else col = HCOL[k];
  endfunction

  function automatic logic [6:0] enc(logic [31:0] d);
    enc = 7'h00;
    for (int unsigned j = 0; j < 32; j++) begin
      if (d[j]) enc = enc ^ col(j);
    end
  endfunction

  logic [38:0] good;  // the code word of d_i
  logic [38:0] flip;  // mask applied
  logic [ 6:0] s_exp;  // expected syndrome of a flipped word
  logic        legal;  // stimulus in range

  always_comb begin
    good  = {enc(d_i), d_i};
    flip  = '0;
    s_exp = '0;
    for (int unsigned k = 0; k < 39; k++) begin
      if ((nflip_i == 2'd1 || nflip_i == 2'd2) && p1_i == 6'(k)) begin
        flip[k] = 1'b1;
        s_exp   = s_exp ^ col(k);
      end
      if (nflip_i == 2'd2 && p2_i == 6'(k)) begin
        flip[k] = 1'b1;
        s_exp   = s_exp ^ col(k);
      end
    end
    if (nflip_i == 2'd3) begin
      flip  = {7'h03, 32'h0};
      s_exp = 7'h03;
    end
    legal = (p1_i < 6'd39) && (p2_i < 6'd39) && (nflip_i != 2'd2 || p1_i != p2_i);
  end

  logic p_clean;
  logic p_single;
  logic p_double;
  logic p_poison;
  logic p_off;
  logic p_excl;

  assign cw_o = good ^ flip;
  assign p_clean = !(legal && en_i && nflip_i == 2'd0) ||
                   (dec_data == d_i && !dec_ce && !dec_ue && dec_syn == 7'h00);
  assign p_single = !(legal && en_i && nflip_i == 2'd1) ||
                    (dec_data == d_i && dec_ce && !dec_ue && dec_syn == s_exp);
  assign p_double = !(legal && en_i && nflip_i == 2'd2) || (dec_ue && !dec_ce && dec_syn == s_exp);
  assign p_poison = !(legal && en_i && nflip_i == 2'd3) || (dec_ue && !dec_ce && dec_syn == 7'h03);
  assign p_off = !(legal && !en_i) || (dec_data == cw_o[31:0] && !dec_ce && !dec_ue &&
                                       dec_syn == 7'h00);
  assign p_excl = !(dec_ce && dec_ue);

`ifdef FORMAL
  // Formal: immediate assertions; the stimulus ranges are assumptions
  always_comb begin
    f_legal : assume (legal);
    f_clean : assert (p_clean);
    f_single : assert (p_single);
    f_double : assert (p_double);
    f_poison : assert (p_poison);
    f_off : assert (p_off);
    f_excl : assert (p_excl);
  end
`else
  // Simulation: the same expressions as concurrent assertions
  assert property (@(posedge clk_i) p_clean)
  else $error("od_ecc_dec_props: clean word %h not passed as clean", cw_o);
  assert property (@(posedge clk_i) p_single)
  else $error("od_ecc_dec_props: single flip at %0d of %h not corrected", p1_i, d_i);
  assert property (@(posedge clk_i) p_double)
  else $error("od_ecc_dec_props: double flip %0d/%0d of %h not detected", p1_i, p2_i, d_i);
  assert property (@(posedge clk_i) p_poison)
  else $error("od_ecc_dec_props: poisoned word %h not uncorrectable", cw_o);
  assert property (@(posedge clk_i) p_off)
  else $error("od_ecc_dec_props: check disabled but data changed or flagged");
  assert property (@(posedge clk_i) p_excl)
  else $error("od_ecc_dec_props: ce_o and ue_o together");
`endif

endmodule
