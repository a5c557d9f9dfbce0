// od_lzc: leading-zero count (Trailing = 0) or trailing-zero count (Trailing = 1).
// Function: cnt_o is the number of zero bits above the highest set bit of in_i (leading mode) or
// below the lowest set bit (trailing mode); in trailing mode that is the index of the lowest set
// bit. empty_o is set when in_i is zero; cnt_o is then all ones.
// Latency: combinational. Structure: the input is padded with zeros to the next power of two and
// reduced by a binary tree of $clog2(Width) levels; each node keeps a valid bit and the count
// within its half, and selects the lower half when that half has a set bit. The depth is one OR
// and one 2:1 mux per level.
module od_lzc #(
    parameter int unsigned Width = 32,  // input bits, at least 1
    parameter bit Trailing = 1'b0,  // 0: count leading zeros, 1: count trailing zeros
    localparam int unsigned CntW = (Width > 1) ? unsigned'($clog2(Width)) : 32'd1
) (
    // Operand and result
    input  logic [Width-1:0] in_i,    // operand
    output logic [ CntW-1:0] cnt_o,   // zero count; all ones when empty_o
    output logic             empty_o  // in_i is zero
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (Width < 1) begin : g_check_width
    $error("od_lzc: Width must be at least 1");
  end

  // Tree geometry: Levels levels over Leaves = 2**Levels leaves
  localparam int unsigned Levels = (Width > 1) ? unsigned'($clog2(Width)) : 32'd0;
  localparam int unsigned Leaves = 1 << Levels;

  // -----------------------------------------------------------------------------------------------
  // Leaves: leaf 0 is the bit counted first (MSB in leading mode, LSB in trailing mode)
  // -----------------------------------------------------------------------------------------------
  logic [Leaves-1:0] leaf;

  for (genvar i = 0; i < Leaves; i++) begin : g_leaf
    if (i >= Width) begin : g_pad
      assign leaf[i] = 1'b0;
    end else if (Trailing) begin : g_trailing
      assign leaf[i] = in_i[i];
    end else begin : g_leading
      assign leaf[i] = in_i[Width-1-i];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Reduction tree: level l has Leaves >> l nodes, each with a valid bit and an l-bit count
  // -----------------------------------------------------------------------------------------------
  for (genvar l = 1; l <= Levels; l++) begin : g_lvl
    localparam int unsigned Nodes = Leaves >> l;

    logic [Nodes-1:0]        valid;
    logic [Nodes-1:0][l-1:0] cnt;

    for (genvar n = 0; n < Nodes; n++) begin : g_node
      if (l == 1) begin : g_first
        // Two leaves: the count is 0 when the first leaf is set.
        assign valid[n] = leaf[2*n] | leaf[2*n+1];
        assign cnt[n]   = ~leaf[2*n];
      end else begin : g_inner
        // Lower half first; the upper half adds 2**(l-1) through the new MSB.
        assign valid[n] = g_lvl[l-1].valid[2*n] | g_lvl[l-1].valid[2*n+1];
        assign cnt[n]   = g_lvl[l-1].valid[2*n] ? {1'b0, g_lvl[l-1].cnt[2*n]}
                                                : {1'b1, g_lvl[l-1].cnt[2*n+1]};
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Root
  // -----------------------------------------------------------------------------------------------
  if (Levels == 0) begin : g_root_single
    // A single bit: the count is 0 when it is set, all ones (1) when empty.
    assign cnt_o   = ~leaf[0];
    assign empty_o = ~leaf[0];
  end else begin : g_root_tree
    assign cnt_o   = g_lvl[Levels].cnt[0];
    assign empty_o = ~g_lvl[Levels].valid[0];
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions (combinational cell: deferred immediate assertions on the settled values)
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reference count by a linear scan, for checking only.
  function automatic logic [CntW:0] ref_count(logic [Width-1:0] v);
    logic [CntW:0] c;
    logic          found;
    c     = '0;
    found = 1'b0;
    for (int unsigned i = 0; i < Width; i++) begin
      if (!found && v[Trailing?i : Width-1-i]) begin
        found = 1'b1;
      end else if (!found) begin
        c = c + 1'b1;
      end
    end
    return c;
  endfunction

  always_comb begin
    a_lzc_empty :
    assert final (empty_o == (in_i == '0))
    else $error("od_lzc: empty_o wrong for in_i=%h", in_i);
    a_lzc_count :
    assert final (empty_o || ({1'b0, cnt_o} == ref_count(in_i)))
    else $error("od_lzc: cnt_o=%0d wrong for in_i=%h", cnt_o, in_i);
    a_lzc_empty_cnt :
    assert final (!empty_o || (cnt_o == '1))
    else $error("od_lzc: cnt_o not all ones when empty");
  end
`endif

endmodule
