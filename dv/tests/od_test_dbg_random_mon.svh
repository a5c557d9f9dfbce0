// od_test_dbg_random_mon: a retire listener for od_test_dbg_random: keeps the word addresses of
// the loads that retired (the data windows of the generated program; the program's only store
// outside them, to tohost, is never loaded), so that the sequence writes and reads through the
// debug port only words that the program itself uses as data.
class od_test_dbg_random_mon extends od_env_pkg::od_retire_listener;

  localparam int unsigned MaxAddrs = 256;

  bit [31:0] addrs[$];
  bit        seen[bit [31:0]];

  function void add_word(bit [31:0] w);
    if (!seen.exists(w) && addrs.size() < MaxAddrs) begin
      seen[w] = 1'b1;
      addrs.push_back(w);
    end
  endfunction

  virtual function void write(od_env_pkg::od_retire_txn t);
    if (!t.rec.trap && !t.rec.pred_off) begin
      if (t.rec.mem[0].kind == od_pkg::MEMK_LOAD) add_word({t.rec.mem[0].addr[31:2], 2'b00});
      if (t.rec.mem[1].kind == od_pkg::MEMK_LOAD) add_word({t.rec.mem[1].addr[31:2], 2'b00});
    end
  endfunction

endclass
