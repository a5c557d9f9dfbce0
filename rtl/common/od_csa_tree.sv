// od_csa_tree: carry-save reduction of Rows rows of Width bits to a sum row and a carry row, the
// shared tree of the integer multiplier (od_mul), the MAC multipliers (od_mac_mul) and the FMA.
// Function: sum_o + carry_o equals the sum of rows_i modulo 2^Width (the carry out of the top
// bit of each compressor is dropped). For non-negative rows whose sum is below 2^Width the pair
// is exact: no compressor then has a carry out of its top bit, so no row ever wraps.
// Structure: levels of 3:2 compressors on whole rows; each level takes the rows in groups of
// three and passes the remaining one or two rows on (Rows = 24: seven levels 24, 16, 11, 8, 6,
// 4, 3, 2; 19: six levels; 9: four levels), each two XOR delays deep.
// Latency: combinational. Handshakes: none.
module od_csa_tree #(
    parameter int unsigned Rows  = 24,  // input rows, at least 1
    parameter int unsigned Width = 48   // row width
) (
    // Rows
    input  logic [ Rows-1:0][Width-1:0] rows_i,  // operands
    // Carry-save result
    output logic [Width-1:0]            sum_o,   // sum row
    output logic [Width-1:0]            carry_o  // carry row (already shifted)
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks and level geometry (elaboration-time arithmetic only)
  // -----------------------------------------------------------------------------------------------
  if (Rows < 1) begin : g_check_rows
    $error("od_csa_tree: Rows must be at least 1");
  end
  if (Width < 2) begin : g_check_width
    $error("od_csa_tree: Width must be at least 2");
  end

  function automatic int unsigned next_rows(int unsigned n);
    return 2 * (n / 3) + (n % 3);
  endfunction

  function automatic int unsigned rows_at(int unsigned n, int unsigned lvl);
    int unsigned r;
    r = n;
    for (int unsigned i = 0; i < lvl; i++) begin
      r = next_rows(r);
    end
    return r;
  endfunction

  function automatic int unsigned num_levels(int unsigned n);
    int unsigned r;
    int unsigned l;
    r = n;
    l = 0;
    while (r > 2) begin
      r = next_rows(r);
      l++;
    end
    return l;
  endfunction

  localparam int unsigned Levels = num_levels(Rows);

  // -----------------------------------------------------------------------------------------------
  // Levels: level 0 is the input; level l + 1 compresses each full group of three rows of level l
  // -----------------------------------------------------------------------------------------------
  for (genvar l = 0; l <= Levels; l++) begin : g_lvl
    localparam int unsigned N = rows_at(Rows, l);

    logic [N-1:0][Width-1:0] r;

    if (l == 0) begin : g_in
      assign r = rows_i;
    end else begin : g_csa
      localparam int unsigned P = rows_at(Rows, l - 1);
      localparam int unsigned G = P / 3;

      for (genvar g = 0; g < G; g++) begin : g_grp
        logic [Width-1:0] x;
        logic [Width-1:0] y;
        logic [Width-1:0] z;
        assign x        = g_lvl[l-1].r[3*g];
        assign y        = g_lvl[l-1].r[3*g+1];
        assign z        = g_lvl[l-1].r[3*g+2];
        assign r[2*g]   = x ^ y ^ z;
        assign r[2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end
      for (genvar k = 3 * G; k < P; k++) begin : g_pass
        assign r[2*G+k-3*G] = g_lvl[l-1].r[k];
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Result rows
  // -----------------------------------------------------------------------------------------------
  if (Rows == 1) begin : g_one
    assign sum_o   = g_lvl[0].r[0];
    assign carry_o = '0;
  end else begin : g_two
    assign sum_o   = g_lvl[Levels].r[0];
    assign carry_o = g_lvl[Levels].r[1];
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions (combinational cell: deferred immediate assertion on the settled values)
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic logic [Width-1:0] ref_sum(logic [Rows-1:0][Width-1:0] v);
    logic [Width-1:0] acc;
    acc = '0;
    for (int unsigned i = 0; i < Rows; i++) begin
      acc = acc + v[i];
    end
    return acc;
  endfunction

  always_comb begin
    a_csa_tree_sum :
    assert final ($isunknown(rows_i) || ((sum_o + carry_o) == ref_sum(rows_i)))
    else $error("od_csa_tree: sum and carry rows do not add up to the rows");
  end
`endif

endmodule
