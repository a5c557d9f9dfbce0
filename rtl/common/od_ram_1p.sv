// od_ram_1p: one-port synchronous RAM wrapper, Depth words of Width bits, no write mask.
// Handshakes: req_i with we_i writes wdata_i at addr_i at the clock edge; req_i without we_i
// reads addr_i and rdata_o shows the word from the cycle after the request until the next read
// (writes and idle cycles do not change rdata_o). rdata_o is undefined before the first read.
// Latency: one cycle for reads; a write is visible to a read in the next cycle.
// Implementation: by default a behavioural array `mem` [0:Depth-1] (flops for small arrays).
// With OD_ASAP7_MACROS defined, arrays above FlopMaxBits bits are tiled onto the ASAP7 fakeram
// macro with the smallest total footprint including the placement halo: in width by columns of
// macros (unused data bits tied low), in depth by rows selected by the upper address bits (only
// the addressed row is enabled; the row of a read is registered to select the macro output in
// the next cycle, and a hold register keeps rdata_o stable when the macros are not read). The
// macros are instantiated in synthesis and in simulation (models in dv/macros); there the
// backdoor reaches the macro model arrays by instance name (od_macro_pkg).
// Simulation only: sim_write(addr, data) and sim_read(addr) for testbench preload and checks.
module od_ram_1p #(
    parameter int unsigned Depth = 256,  // words, at least 2
    parameter int unsigned Width = 32,  // bits per word, at least 1
    localparam int unsigned AddrW = (Depth > 1) ? unsigned'($clog2(Depth)) : 32'd1
) (
    // Clock
    input  logic             clk_i,    // clock
    // Access port
    input  logic             req_i,    // access this cycle
    input  logic             we_i,     // write (with req_i); read otherwise
    input  logic [AddrW-1:0] addr_i,   // word address, below Depth
    input  logic [Width-1:0] wdata_i,  // write data
    output logic [Width-1:0] rdata_o   // read data, registered, held until the next read
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (Depth < 2) begin : g_check_depth
    $error("od_ram_1p: Depth must be at least 2");
  end
  if (Width < 1) begin : g_check_width
    $error("od_ram_1p: Width must be at least 1");
  end

  // -----------------------------------------------------------------------------------------------
  // Macro table (ASAP7 fakeram, one port, no mask) and selection by total footprint
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned NumMacros = 9;

  localparam int unsigned MacroDepthTbl[NumMacros] = '{2048, 256, 256, 128, 64, 64, 64, 256, 64};
  localparam int unsigned MacroWidthTbl[NumMacros] = '{39, 32, 34, 64, 21, 25, 28, 256, 256};
  localparam int unsigned MacroXNmTbl[NumMacros] = '{
      20330,
      8360,
      8930,
      16720,
      5510,
      13110,
      14630,
      33250,
      33250
  };
  localparam int unsigned MacroYNmTbl[NumMacros] = '{
      166600,
      42000,
      42000,
      21600,
      11200,
      6000,
      6000,
      84000,
      46800
  };

  // Macro whose tiling has the smallest footprint (od_ram_pkg::tile_area)
  function automatic int unsigned pick_macro();
    int unsigned     best;
    longint unsigned best_area;
    longint unsigned area;
    best      = 0;
    best_area = '1;
    for (int unsigned i = 0; i < NumMacros; i++) begin
      area = od_ram_pkg::tile_area(Depth, Width, MacroDepthTbl[i], MacroWidthTbl[i], MacroXNmTbl[i],
                                   MacroYNmTbl[i]);
      if (area < best_area) begin
        best      = i;
        best_area = area;
      end
    end
    return best;
  endfunction

`ifdef OD_ASAP7_MACROS
  localparam int unsigned FlopMaxBits = 4096;  // flow limit for arrays kept in flops
  localparam bit UseMacro = (Depth * Width) > FlopMaxBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  localparam int unsigned MacroSel = pick_macro();
  localparam int unsigned MacroDepth = MacroDepthTbl[MacroSel];
  localparam int unsigned MacroWidth = MacroWidthTbl[MacroSel];
  localparam int unsigned MacroAddrW = unsigned'($clog2(MacroDepth));
  localparam int unsigned NumRows = od_ram_pkg::ceil_div(Depth, MacroDepth);
  localparam int unsigned NumCols = od_ram_pkg::ceil_div(Width, MacroWidth);
  localparam int unsigned RowW = (NumRows > 1) ? unsigned'($clog2(NumRows)) : 32'd1;
`ifdef OD_ASAP7_MACROS
  localparam int unsigned TileW = NumCols * MacroWidth;  // bits of one row of macros
`endif

  if (UseMacro && (NumRows * NumCols > 64)) begin : g_check_tiles
    $error("od_ram_1p: more than 64 macros for one array");
  end
  if (UseMacro && (NumRows > 1) && (RowW != AddrW - MacroAddrW)) begin : g_check_rows
    $error("od_ram_1p: row index width does not match the address split");
  end
  if (UseMacro && ((MacroDepth & (MacroDepth - 1)) != 0)) begin : g_check_macro_depth
    $error("od_ram_1p: macro depth must be a power of two");
  end

  if (!UseMacro) begin : g_flop
    // ---------------------------------------------------------------------------------------------
    // Flop array (or behavioural array in simulation)
    // ---------------------------------------------------------------------------------------------
    logic [Width-1:0] mem     [0:Depth-1];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macro
    // Elaborated only with OD_ASAP7_MACROS (UseMacro is clear without it)
`ifdef OD_ASAP7_MACROS
    // ---------------------------------------------------------------------------------------------
    // Macro tiles: NumRows x NumCols macros of MacroDepth x MacroWidth
    // ---------------------------------------------------------------------------------------------
    logic [   NumRows-1:0]            tile_ce;  // chip enable per row
    logic [MacroAddrW-1:0]            tile_addr;  // address inside a macro
    // Macro outputs per row. Bits above Width in the last column are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [   NumRows-1:0][TileW-1:0] tile_rd;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [      RowW-1:0]            row;  // row of the access
    logic [      RowW-1:0]            rd_row_q;  // row of the last read
    logic                             rd_fresh_q;  // macro outputs hold a new read word
    logic [     Width-1:0]            rd_word;  // word of the addressed row
    logic [     Width-1:0]            rd_hold_q;  // last read word

    // The row index is the address above the macro address (RowW = AddrW - MacroAddrW when the
    // array has more than one row); a shallower array is zero-extended into one macro.
    if (AddrW > MacroAddrW) begin : g_addr_split
      assign tile_addr = addr_i[MacroAddrW-1:0];
      assign row       = addr_i[AddrW-1:MacroAddrW];
    end else if (AddrW == MacroAddrW) begin : g_addr_full
      assign tile_addr = addr_i;
      assign row       = '0;
    end else begin : g_addr_extend
      assign tile_addr = {{(MacroAddrW - AddrW) {1'b0}}, addr_i};
      assign row       = '0;
    end

    for (genvar r = 0; r < NumRows; r++) begin : g_ce
      assign tile_ce[r] = req_i & (row == RowW'(unsigned'(r)));
    end

    // Read select: registered row and a flag for a read in the previous cycle. They follow the
    // request every cycle and need no reset: before the first read rdata_o is undefined anyway.
    always_ff @(posedge clk_i) begin
      rd_fresh_q <= req_i & ~we_i;
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rd_row_q <= row;
      end
    end

    assign rd_word = tile_rd[rd_row_q][Width-1:0];

    always_ff @(posedge clk_i) begin
      if (rd_fresh_q) begin
        rd_hold_q <= rd_word;
      end
    end

    assign rdata_o = rd_fresh_q ? rd_word : rd_hold_q;

    // ---------------------------------------------------------------------------------------------
    // Macro instances
    // ---------------------------------------------------------------------------------------------
    // Write data; bits above Width in the last column are tied low.
    logic [TileW-1:0] tile_wd;
`ifndef SYNTHESIS
    // Backdoor: the arrays of the macro models (od_macro_pkg), found by instance name at the
    // first backdoor access
    od_macro_pkg::od_macro_tiles tiles = new(
        $sformatf("%m"), "u_macro", NumRows, NumCols, MacroDepth, MacroWidth
    );
`endif

    if (TileW > Width) begin : g_wd_pad
      assign tile_wd = {{(TileW - Width) {1'b0}}, wdata_i};
    end else begin : g_wd_full
      assign tile_wd = wdata_i;
    end

    for (genvar r = 0; r < NumRows; r++) begin : g_row
      for (genvar c = 0; c < NumCols; c++) begin : g_col
        if (MacroSel == 0) begin : g_cell
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd[c*MacroWidth+:MacroWidth]),
              .rd_out (tile_rd[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroSel == 1) begin : g_cell
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd[c*MacroWidth+:MacroWidth]),
              .rd_out (tile_rd[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroSel == 2) begin : g_cell
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd[c*MacroWidth+:MacroWidth]),
              .rd_out (tile_rd[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroSel == 3) begin : g_cell
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd[c*MacroWidth+:MacroWidth]),
              .rd_out (tile_rd[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroSel == 4) begin : g_cell
          fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd[c*MacroWidth+:MacroWidth]),
              .rd_out (tile_rd[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroSel == 5) begin : g_cell
          fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd[c*MacroWidth+:MacroWidth]),
              .rd_out (tile_rd[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroSel == 6) begin : g_cell
          fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd[c*MacroWidth+:MacroWidth]),
              .rd_out (tile_rd[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroSel == 7) begin : g_cell
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd[c*MacroWidth+:MacroWidth]),
              .rd_out (tile_rd[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_cell
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd[c*MacroWidth+:MacroWidth]),
              .rd_out (tile_rd[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end
`endif
  end

  // -----------------------------------------------------------------------------------------------
  // Simulation access for testbenches
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Backdoor of the flop array or of the macro tiles (od_macro_pkg::od_macro_tiles: wrapper
  // word addr is word addr & (MacroDepth - 1) of every macro of row addr >> MacroAddrW).
  if (!UseMacro) begin : g_bd
    function automatic void write(logic [AddrW-1:0] addr, logic [Width-1:0] data);
      g_flop.mem[addr] = data;
    endfunction

    function automatic logic [Width-1:0] read(logic [AddrW-1:0] addr);
      return g_flop.mem[addr];
    endfunction
  end else begin : g_bd
    // Elaborated only with OD_ASAP7_MACROS (UseMacro is clear without it)
    function automatic void write(logic [AddrW-1:0] addr, logic [Width-1:0] data);
`ifdef OD_ASAP7_MACROS
      g_macro.tiles.write(32'(addr), od_macro_pkg::row_word_t'(data));
`else
      $fatal(1, "od_ram_1p: macro backdoor write without OD_ASAP7_MACROS");
`endif
    endfunction

    function automatic logic [Width-1:0] read(logic [AddrW-1:0] addr);
`ifdef OD_ASAP7_MACROS
      return Width'(g_macro.tiles.read(32'(addr)));
`else
      $fatal(1, "od_ram_1p: macro backdoor read without OD_ASAP7_MACROS");
      return 'x;
`endif
    endfunction
  end

  function automatic void sim_write(int unsigned addr, logic [Width-1:0] data);
    if (addr < Depth) begin
      g_bd.write(AddrW'(addr), data);
    end else begin
      $error("od_ram_1p: sim_write address %0d beyond Depth %0d", addr, Depth);
    end
  endfunction

  function automatic logic [Width-1:0] sim_read(int unsigned addr);
    if (addr < Depth) begin
      return g_bd.read(AddrW'(addr));
    end
    $error("od_ram_1p: sim_read address %0d beyond Depth %0d", addr, Depth);
    return 'x;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
  if ((1 << AddrW) > Depth) begin : g_addr_range
    a_ram_1p_addr :
    assert property (@(posedge clk_i) req_i |-> (32'(addr_i) < Depth))
    else $error("od_ram_1p: address %0d beyond Depth %0d", addr_i, Depth);
  end

  a_ram_1p_ctrl_known :
  assert property (@(posedge clk_i) !$isunknown(req_i) && (!req_i || !$isunknown({we_i, addr_i})))
  else $error("od_ram_1p: unknown request, write enable or address");
`endif

endmodule
