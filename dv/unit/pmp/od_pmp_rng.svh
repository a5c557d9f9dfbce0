// od_pmp_rng: xorshift64* generator seeded from a seed name, so a named seed gives the same
// stimulus on every host.
class od_pmp_rng;
  local longint unsigned state;

  function new(string name);
    state = 64'h9E37_79B9_7F4A_7C15;
    for (int i = 0; i < name.len(); i++) begin
      state = (state ^ longint'(name[i])) * 64'h0000_0100_0000_01B3;
    end
    if (state == 0) state = 1;
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // Uniform in [0, n-1]
  function int unsigned below(int unsigned n);
    return int'(next() >> 33) % n;
  endfunction

  // True with probability pct percent
  function bit chance(int unsigned pct);
    return below(100) < pct;
  endfunction

  function logic [31:0] word();
    return 32'(next() >> 16);
  endfunction
endclass
