// od_ram_1r1w: one-read one-write synchronous RAM wrapper, Depth words of Width bits, with a
// write mask of MaskW lanes (lane l covers bits [l*Width/MaskW +: Width/MaskW]; MaskW = Width is a
// per-bit mask, MaskW = Width/8 a byte mask).
// Handshakes: wr_req_i writes the lanes of wr_data_i selected by wr_mask_i at wr_addr_i at the
// clock edge. rd_req_i reads rd_addr_i; rdata_o shows the word from the cycle after the request
// until the next read. A read and a write of the same address in one cycle return the old word.
// rdata_o is undefined before the first read.
// Latency: one cycle for reads; a write is visible to a read in the next cycle.
// Implementation: by default a behavioural array `mem` [0:Depth-1] (flops for small arrays).
// With OD_ASAP7_MACROS defined, arrays above FlopMaxBits bits are tiled onto the ASAP7
// fakeregfile macro (one read and one write port, per-bit write mask, mask bit set = write) with
// the smallest total footprint including the placement halo: in width by columns (unused bits
// masked off), in depth by rows selected by the upper address bits; the row of a read is
// registered for the output select and a hold register keeps rdata_o stable between reads. The
// macros are instantiated in synthesis and in simulation (models in dv/macros; both macro clocks
// on clk_i); there the backdoor reaches the macro model arrays by instance name (od_macro_pkg).
// Simulation only: sim_write(addr, data) and sim_read(addr) for testbench preload and checks.
module od_ram_1r1w #(
    parameter int unsigned Depth = 32,  // words, at least 2
    parameter int unsigned Width = 64,  // bits per word, at least 1
    parameter int unsigned MaskW = Width,  // write-mask lanes
    localparam int unsigned AddrW = (Depth > 1) ? unsigned'($clog2(Depth)) : 32'd1
) (
    // Clock
    input  logic             clk_i,      // clock
    // Read port
    input  logic             rd_req_i,   // read this cycle
    input  logic [AddrW-1:0] rd_addr_i,  // read word address, below Depth
    output logic [Width-1:0] rdata_o,    // read data, registered, held until the next read
    // Write port
    input  logic             wr_req_i,   // write this cycle
    input  logic [AddrW-1:0] wr_addr_i,  // write word address, below Depth
    input  logic [Width-1:0] wr_data_i,  // write data
    input  logic [MaskW-1:0] wr_mask_i   // lanes to write
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (Depth < 2) begin : g_check_depth
    $error("od_ram_1r1w: Depth must be at least 2");
  end
  if (Width < 1) begin : g_check_width
    $error("od_ram_1r1w: Width must be at least 1");
  end
  if ((MaskW < 1) || (MaskW > Width) || ((Width % MaskW) != 0)) begin : g_check_mask
    $error("od_ram_1r1w: MaskW must divide Width");
  end

  localparam int unsigned LaneW = Width / MaskW;  // bits per mask lane

  // -----------------------------------------------------------------------------------------------
  // Macro table (ASAP7 fakeregfile, 1R1W, per-bit mask) and selection by total footprint
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned NumMacros = 3;

  localparam int unsigned MacroDepthTbl[NumMacros] = '{128, 64, 32};
  localparam int unsigned MacroWidthTbl[NumMacros] = '{64, 64, 46};
  localparam int unsigned MacroXNmTbl[NumMacros] = '{8360, 8360, 6080};
  localparam int unsigned MacroYNmTbl[NumMacros] = '{33600, 28000, 16800};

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
    $error("od_ram_1r1w: more than 64 macros for one array");
  end
  if (UseMacro && (NumRows > 1) && (RowW != AddrW - MacroAddrW)) begin : g_check_rows
    $error("od_ram_1r1w: row index width does not match the address split");
  end
  if (UseMacro && ((MacroDepth & (MacroDepth - 1)) != 0)) begin : g_check_macro_depth
    $error("od_ram_1r1w: macro depth must be a power of two");
  end

  if (!UseMacro) begin : g_flop
    // ---------------------------------------------------------------------------------------------
    // Flop array (or behavioural array in simulation)
    // ---------------------------------------------------------------------------------------------
    logic [Width-1:0] mem     [0:Depth-1];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (wr_req_i) begin
        for (int unsigned l = 0; l < MaskW; l++) begin
          if (wr_mask_i[l]) begin
            mem[wr_addr_i][l*LaneW+:LaneW] <= wr_data_i[l*LaneW+:LaneW];
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_req_i) begin
        rdata_q <= mem[rd_addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macro
    // Elaborated only with OD_ASAP7_MACROS (UseMacro is clear without it)
`ifdef OD_ASAP7_MACROS
    // ---------------------------------------------------------------------------------------------
    // Macro tiles: NumRows x NumCols macros of MacroDepth x MacroWidth
    // ---------------------------------------------------------------------------------------------
    logic [   NumRows-1:0]            tile_ren;  // read enable per row
    logic [   NumRows-1:0]            tile_wen;  // write enable per row
    logic [MacroAddrW-1:0]            tile_raddr;  // read address inside a macro
    logic [MacroAddrW-1:0]            tile_waddr;  // write address inside a macro
    logic [     Width-1:0]            bit_mask;  // write mask expanded to bits
    // Macro outputs per row. Bits above Width in the last column are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [   NumRows-1:0][TileW-1:0] tile_rd;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [      RowW-1:0]            rd_row;  // row of the read
    logic [      RowW-1:0]            wr_row;  // row of the write
    logic [      RowW-1:0]            rd_row_q;  // row of the last read
    logic                             rd_fresh_q;  // macro outputs hold a new read word
    logic [     Width-1:0]            rd_word;  // word of the addressed row
    logic [     Width-1:0]            rd_hold_q;  // last read word

    // The row index is the address above the macro address (RowW = AddrW - MacroAddrW when the
    // array has more than one row); a shallower array is zero-extended into one macro.
    if (AddrW > MacroAddrW) begin : g_addr_split
      assign tile_raddr = rd_addr_i[MacroAddrW-1:0];
      assign tile_waddr = wr_addr_i[MacroAddrW-1:0];
      assign rd_row     = rd_addr_i[AddrW-1:MacroAddrW];
      assign wr_row     = wr_addr_i[AddrW-1:MacroAddrW];
    end else if (AddrW == MacroAddrW) begin : g_addr_full
      assign tile_raddr = rd_addr_i;
      assign tile_waddr = wr_addr_i;
      assign rd_row     = '0;
      assign wr_row     = '0;
    end else begin : g_addr_extend
      assign tile_raddr = {{(MacroAddrW - AddrW) {1'b0}}, rd_addr_i};
      assign tile_waddr = {{(MacroAddrW - AddrW) {1'b0}}, wr_addr_i};
      assign rd_row     = '0;
      assign wr_row     = '0;
    end

    for (genvar r = 0; r < NumRows; r++) begin : g_en
      assign tile_ren[r] = rd_req_i & (rd_row == RowW'(unsigned'(r)));
      assign tile_wen[r] = wr_req_i & (wr_row == RowW'(unsigned'(r)));
    end

    for (genvar l = 0; l < MaskW; l++) begin : g_mask
      assign bit_mask[l*LaneW+:LaneW] = {LaneW{wr_mask_i[l]}};
    end

    // Read select: registered row and a flag for a read in the previous cycle. They follow the
    // request every cycle and need no reset: before the first read rdata_o is undefined anyway.
    always_ff @(posedge clk_i) begin
      rd_fresh_q <= rd_req_i;
    end

    always_ff @(posedge clk_i) begin
      if (rd_req_i) begin
        rd_row_q <= rd_row;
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
    // Write data and mask; bits above Width in the last column are tied low (not written).
    logic [TileW-1:0] tile_wd;
    logic [TileW-1:0] tile_wmask;
`ifndef SYNTHESIS
    // Backdoor: the arrays of the macro models (od_macro_pkg), found by instance name at the
    // first backdoor access
    od_macro_pkg::od_macro_tiles tiles = new(
        $sformatf("%m"), "u_macro.u_model", NumRows, NumCols, MacroDepth, MacroWidth
    );
`endif

    if (TileW > Width) begin : g_wd_pad
      assign tile_wd    = {{(TileW - Width) {1'b0}}, wr_data_i};
      assign tile_wmask = {{(TileW - Width) {1'b0}}, bit_mask};
    end else begin : g_wd_full
      assign tile_wd    = wr_data_i;
      assign tile_wmask = bit_mask;
    end

    for (genvar r = 0; r < NumRows; r++) begin : g_row
      for (genvar c = 0; c < NumCols; c++) begin : g_col
        if (MacroSel == 0) begin : g_cell
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (tile_ren[r]),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rd[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (tile_wen[r]),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wd[c*MacroWidth+:MacroWidth]),
              .wmask_in (tile_wmask[c*MacroWidth+:MacroWidth])
          );
        end else if (MacroSel == 1) begin : g_cell
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (tile_ren[r]),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rd[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (tile_wen[r]),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wd[c*MacroWidth+:MacroWidth]),
              .wmask_in (tile_wmask[c*MacroWidth+:MacroWidth])
          );
        end else begin : g_cell
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (tile_ren[r]),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rd[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (tile_wen[r]),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wd[c*MacroWidth+:MacroWidth]),
              .wmask_in (tile_wmask[c*MacroWidth+:MacroWidth])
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
      $fatal(1, "od_ram_1r1w: macro backdoor write without OD_ASAP7_MACROS");
`endif
    endfunction

    function automatic logic [Width-1:0] read(logic [AddrW-1:0] addr);
`ifdef OD_ASAP7_MACROS
      return Width'(g_macro.tiles.read(32'(addr)));
`else
      $fatal(1, "od_ram_1r1w: macro backdoor read without OD_ASAP7_MACROS");
      return 'x;
`endif
    endfunction
  end

  function automatic void sim_write(int unsigned addr, logic [Width-1:0] data);
    if (addr < Depth) begin
      g_bd.write(AddrW'(addr), data);
    end else begin
      $error("od_ram_1r1w: sim_write address %0d beyond Depth %0d", addr, Depth);
    end
  endfunction

  function automatic logic [Width-1:0] sim_read(int unsigned addr);
    if (addr < Depth) begin
      return g_bd.read(AddrW'(addr));
    end
    $error("od_ram_1r1w: sim_read address %0d beyond Depth %0d", addr, Depth);
    return 'x;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
  if ((1 << AddrW) > Depth) begin : g_addr_range
    a_ram_1r1w_rd_addr :
    assert property (@(posedge clk_i) rd_req_i |-> (32'(rd_addr_i) < Depth))
    else $error("od_ram_1r1w: read address %0d beyond Depth %0d", rd_addr_i, Depth);

    a_ram_1r1w_wr_addr :
    assert property (@(posedge clk_i) wr_req_i |-> (32'(wr_addr_i) < Depth))
    else $error("od_ram_1r1w: write address %0d beyond Depth %0d", wr_addr_i, Depth);
  end

  a_ram_1r1w_ctrl_known :
  assert property (@(posedge clk_i) !$isunknown(
      {rd_req_i, wr_req_i}
  ) && (!rd_req_i || !$isunknown(
      rd_addr_i
  )) && (!wr_req_i || !$isunknown(
      {wr_addr_i, wr_mask_i}
  )))
  else $error("od_ram_1r1w: unknown request, address or mask");
`endif

endmodule
