// od_ic_mem: the memory image behind the AXI slave agent of the instruction-cache unit bench.
// A fetch line's data is a hash of its address and of the version of its cache line (a version
// step models code written through the master port); a fetch line may be marked to answer
// with SLVERR or DECERR.
class od_ic_mem;
  local int unsigned ver[ln_t];
  local bit          bad[fl_t];

  function data_t read(fl_t a);
    bit [63:0] h;
    h = {a, 3'b000} * 64'h9E37_79B9_7F4A_7C15;
    h = h ^ (64'(version(a[31:5])) << 40) ^ 64'h5DEE_CE66_D1CE_4E5B;
    h = h ^ (h >> 29);
    h = h * 64'hBF58_476D_1CE4_E5B9;
    return h ^ (h >> 32);
  endfunction

  function int unsigned version(ln_t l);
    return ver.exists(l) ? ver[l] : 0;
  endfunction

  // Code written through the master port: every fetch line of the cache line changes
  function void write_line(ln_t l);
    ver[l] = version(l) + 1;
  endfunction

  function bit err(fl_t a);
    return bad.exists(a) ? bad[a] : 1'b0;
  endfunction

  function void set_err(fl_t a, bit e);
    bad[a] = e;
  endfunction

  function void clear_errs();
    bad.delete();
  endfunction
endclass
