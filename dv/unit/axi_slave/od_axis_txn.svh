// od_axis_txn: one AXI4 burst of the testbench master: the request, the write data and strobes,
// and what the reference model expects (response, beat addresses and byte lanes, footprint).
class od_axis_txn;
  // Request
  bit          is_write;
  bit [3:0]    id;
  bit [31:0]   addr;
  bit [7:0]    len;
  bit [2:0]    size;
  bit [1:0]    burst;
  bit          lock;
  bit [127:0]  attr;  // random bits under the other address-channel fields
  bit [63:0]   data[];  // write data per beat
  bit [7:0]    strb[];  // write strobes per beat
  // Expected, from od_axis_model::expect_burst
  bit          err;     // SLVERR on every beat, nothing written
  int unsigned tcm;     // 0 ITCM, 1 X DTCM, 2 Y DTCM (when not err)
  bit [31:0]   baddr[];  // address of each beat
  int unsigned lo[];    // lowest byte lane of each beat
  int unsigned hi[];    // highest byte lane of each beat
  bit [31:0]   fp_lo;   // footprint: every byte the burst may touch is in fp_lo .. fp_hi
  bit [31:0]   fp_hi;
  // Progress
  int unsigned w_sent;  // W beats handed to the slave
  int unsigned r_got;   // R beats received
  bit          ax_sent;  // AW or AR taken
  int unsigned done_cycle;

  function int unsigned beats();
    return 32'(len) + 1;
  endfunction

  function string str();
    string s;
    s = $sformatf("%s id %0d addr %08h len %0d size %0d burst %0d", is_write ? "WR" : "RD", id,
                  addr, len, size, burst);
    if (lock) s = {s, " excl"};
    if (err) s = {s, " (SLVERR)"};
    return s;
  endfunction

  // Footprints of two bursts share a byte
  function bit overlaps(od_axis_txn o);
    if (err || o.err) return 1'b0;
    return !(fp_hi < o.fp_lo || o.fp_hi < fp_lo);
  endfunction
endclass
