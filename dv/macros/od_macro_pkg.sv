// od_macro_pkg: storage of the ASAP7 RAM macro simulation models (dv/macros) and the backdoor
// the RAM wrappers (od_ram_1p, od_ram_1r1w: sim_write, sim_read) use to reach it.
// Function: each model holds its words in an od_macro_array object that registers itself under
// the model's instance name; a wrapper's od_macro_tiles object finds the objects of its tiles by
// name once and then reads and writes macro words directly (one wrapper word is one word of
// every macro of a tile row), so program loading needs no second copy of the data.
// The words start random (from the simulation seed): no initial value is relied on.
// The one-port models never read and write at the same edge, so their clocked process writes
// the object with blocking assignments. The 1R1W models may: masked_write records the replaced
// word with its time, and read_port returns it when the same word was written in the same time
// step, so a read at the edge of a write returns the old word whatever the process order.
// Latency: none (functions act at once). Handshakes: none. Simulation only.
package od_macro_pkg;

  localparam int unsigned MaxBits = 256;  // widest macro word

  typedef logic [MaxBits-1:0] word_t;

  // Backdoor view of one macro array, words zero-extended to MaxBits. The classes belong to this
  // package's file; the arguments of the prototypes are used by the implementations.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  virtual class od_macro_array_base;
    pure virtual function void write_word(int unsigned addr, word_t data);
    pure virtual function word_t read_word(int unsigned addr);
  endclass
  /* verilator lint_on UNUSEDSIGNAL */

  od_macro_array_base registry[string];  // every model's array by instance name

  function automatic od_macro_array_base find(string name);
    if (!registry.exists(name)) begin
      $fatal(1, "od_macro_pkg: no macro model at %s", name);
    end
    return registry[name];
  endfunction

  // A macro narrower than MaxBits takes the low bits of a backdoor word
  /* verilator lint_off UNUSEDSIGNAL */
  class od_macro_array #(
      int unsigned Words = 256,
      int unsigned Bits  = 32
  ) extends od_macro_array_base;
    logic        [Bits-1:0] mem                                       [Words];
    realtime                wr_time;  // time of the last masked_write
    int unsigned            wr_addr;  // its word
    logic        [Bits-1:0] wr_old;  // the word it replaced

    function new(string name);
      foreach (mem[i]) begin
        for (int unsigned b = 0; b < Bits; b += 32) begin
          mem[i] = (mem[i] << 32) | Bits'($urandom);
        end
      end
      wr_time        = -1.0;
      wr_addr        = 0;
      wr_old         = '0;
      registry[name] = this;
    endfunction

    virtual function void write_word(int unsigned addr, word_t data);
      if (addr >= Words) begin
        $fatal(1, "od_macro_array: backdoor write address %0d beyond %0d words", addr, Words);
      end
      mem[addr] = data[Bits-1:0];
    endfunction

    virtual function word_t read_word(int unsigned addr);
      if (addr >= Words) begin
        $fatal(1, "od_macro_array: backdoor read address %0d beyond %0d words", addr, Words);
      end
      return word_t'(mem[addr]);
    endfunction

    // Write port of a 1R1W macro: the bits of data whose mask bit is set
    function void masked_write(int unsigned addr, logic [Bits-1:0] data, logic [Bits-1:0] mask);
      wr_time   = $realtime;
      wr_addr   = addr;
      wr_old    = mem[addr];
      mem[addr] = (data & mask) | (mem[addr] & ~mask);
    endfunction

    // Read port of a 1R1W macro: the word before a write of the same time step
    function logic [Bits-1:0] read_port(int unsigned addr);
      if ((wr_time == $realtime) && (wr_addr == addr)) begin
        return wr_old;
      end
      return mem[addr];
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned MaxRowBits = 1024;  // widest row of macros of one RAM wrapper

  typedef logic [MaxRowBits-1:0] row_word_t;

  // The macro tiles of one RAM wrapper: rows x cols macros of depth words of bits bits; the
  // macro of row r and column c is the model at <path>.g_row[r].g_col[c].g_cell.<model>. Word
  // addr of the wrapper is word addr & (depth - 1) of every macro of row addr >> log2(depth),
  // column c holding bits [c * bits +: bits]. The arrays are looked up at the first access (the
  // models register themselves during elaboration, in no defined order).
  class od_macro_tiles;
    string              path;  // the wrapper's instance name
    string              model;  // the model's name inside g_cell
    int unsigned        rows;
    int unsigned        cols;
    int unsigned        depth;  // macro words, a power of two
    int unsigned        addr_w;  // log2(depth)
    int unsigned        bits;  // macro word bits
    od_macro_array_base tile                                     [];  // index r * cols + c

    function new(string wrapper_path, string model_name, int unsigned tile_rows,
                 int unsigned tile_cols, int unsigned macro_depth, int unsigned macro_bits);
      path   = wrapper_path;
      model  = model_name;
      rows   = tile_rows;
      cols   = tile_cols;
      depth  = macro_depth;
      addr_w = $clog2(macro_depth);
      bits   = macro_bits;
      tile   = new[tile_rows * tile_cols];
      if ((cols * bits > MaxRowBits) || (bits > MaxBits) || ((depth & (depth - 1)) != 0)) begin
        $fatal(1, "od_macro_tiles: %s: tile shape out of range", path);
      end
    endfunction

    function od_macro_array_base get(int unsigned r, int unsigned c);
      if (tile[r*cols+c] == null) begin
        tile[r*cols+c] = find($sformatf("%s.g_row[%0d].g_col[%0d].g_cell.%s", path, r, c, model));
      end
      return tile[r*cols+c];
    endfunction

    // Backdoor write of one wrapper word (bits above the row's width are dropped)
    function void write(int unsigned addr, row_word_t data);
      int unsigned r;
      r = addr >> addr_w;
      if (r >= rows) begin
        $fatal(1, "od_macro_tiles: %s: backdoor write address %0d beyond the tiles", path, addr);
      end
      for (int unsigned c = 0; c < cols; c++) begin
        get(r, c).write_word(addr & (depth - 1), word_t'(data >> (c * bits)));
      end
    endfunction

    // Backdoor read of one wrapper word, zero-extended to MaxRowBits
    function row_word_t read(int unsigned addr);
      int unsigned r;
      row_word_t   data;
      r    = addr >> addr_w;
      data = '0;
      if (r >= rows) begin
        $fatal(1, "od_macro_tiles: %s: backdoor read address %0d beyond the tiles", path, addr);
      end
      for (int unsigned c = 0; c < cols; c++) begin
        data = data | (row_word_t'(get(r, c).read_word(addr & (depth - 1))) << (c * bits));
      end
      return data;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
