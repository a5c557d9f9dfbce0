// od_ic_rng: deterministic pseudo-random source of the instruction-cache unit testbench
// (xorshift64*). The state starts from a 64-bit FNV-1a hash of the seed name, so a named seed
// gives the same stimulus with every simulator build and on every host.
class od_ic_rng;
  local bit [63:0] state;

  function new(string name);
    bit [63:0] h;
    h = 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      h = h ^ 64'(name[i]);
      h = h * 64'h0000_0100_0000_01B3;
    end
    state = h ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 64'd0) begin
      state = 64'd1;
    end
  endfunction

  function bit [31:0] next();
    bit [63:0] m;
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    m = state * 64'h2545_F491_4F6C_DD1D;
    return m[63:32];
  endfunction

  function bit [63:0] next64();
    bit [63:0] v;
    v[63:32] = next();
    v[31:0]  = next();
    return v;
  endfunction

  // Uniform in 0 .. n-1 (n > 0)
  function int unsigned below(int unsigned n);
    return next() % n;
  endfunction

  // Uniform in lo .. hi
  function int unsigned range(int unsigned lo, int unsigned hi);
    return lo + below(hi - lo + 1);
  endfunction

  // True with probability p / 1000
  function bit chance(int unsigned p);
    return below(1000) < p;
  endfunction
endclass
