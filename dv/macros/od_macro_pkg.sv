// od_macro_pkg: storage of the ASAP7 RAM macro simulation models (dv/macros) and the backdoor
// the RAM wrappers (od_ram_1p, od_ram_1r1w: sim_write, sim_read) use to reach it.
// Function: each model holds its words in an od_macro_array object that registers itself under
// the model's instance name; a wrapper finds the objects of its tiles by name once and then
// reads and writes macro words directly, so program loading needs no second copy of the data.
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
  /* verilator lint_on DECLFILENAME */

endpackage
