// od_mac_arith: the MAC and accumulator arithmetic of the instruction-set page, written as
// plain integer arithmetic on 64-bit values (no carry-save forms, no bit tricks of the design):
// the 16 x 16 product P(x, y) with the fractional doubling and the -1 x -1 saturation, the byte
// dot products, the 40-bit accumulate saturation, and the extract (shift, the three roundings,
// saturation to 32 or 16 bits). All functions are static and have no state.
class od_mac_arith;
  static function longint max40();
    return (longint'(1) <<< 39) - 1;
  endfunction

  static function longint min40();
    return -(longint'(1) <<< 39);
  endfunction

  // 40-bit two's-complement pattern to its value
  static function longint sx40(bit [39:0] a);
    return longint'($signed(a));
  endfunction

  static function longint sx16(bit [15:0] a);
    return longint'($signed(a));
  endfunction

  // P(x, y): sext(x) * sext(y); fractional: (x * y) << 1, with -32768 x -32768 = 2^31 - 1 (sat)
  static function void prod(input bit [15:0] x, input bit [15:0] y, input bit frac,
                            output longint p, output bit sat);
    p   = sx16(x) * sx16(y);
    sat = 1'b0;
    if (frac) begin
      if (x == 16'h8000 && y == 16'h8000) begin
        p   = (longint'(1) <<< 31) - 1;
        sat = 1'b1;
      end else begin
        p = p * 2;
      end
    end
  endfunction

  // sum over the four bytes of b_j(a) * b_j(b); sa / sb: the bytes of a / b are signed
  static function longint dot(bit [31:0] a, bit [31:0] b, bit sa, bit sb);
    longint sum;
    longint x;
    longint y;
    sum = 0;
    for (int j = 0; j < 4; j++) begin
      x = sa ? longint'($signed(a[8*j+:8])) : longint'(a[8*j+:8]);
      y = sb ? longint'($signed(b[8*j+:8])) : longint'(b[8*j+:8]);
      sum += x * y;
    end
    return sum;
  endfunction

  // t clamped to [-2^39, 2^39 - 1]; pos / neg: the upper / lower bound was taken
  static function void sat40(input longint t, output longint r, output bit pos, output bit neg);
    pos = (t > max40());
    neg = (t < min40());
    r   = pos ? max40() : (neg ? min40() : t);
  endfunction

  // Shift right by sh with rounding rnd (00 truncate, 01 round half up, 10 round half to even).
  // tie: the discarded part is exactly one half (the case where the two roundings differ).
  static function longint round_shift(input longint t, input int unsigned sh, input bit [1:0] rnd,
                                      output bit tie);
    longint q;
    longint f;
    longint half;
    q   = t >>> sh;
    tie = 1'b0;
    if (sh == 0 || rnd == 2'b00) begin
      return q;
    end
    half = longint'(1) <<< (sh - 1);
    f    = t - (q <<< sh);  // t mod 2^sh, in 0 .. 2^sh - 1
    tie  = (f == half);
    if (rnd == 2'b01) begin
      return (t + half) >>> sh;
    end
    if (f > half || (f == half && q[0])) begin
      return q + 1;
    end
    return q;
  endfunction

  // r clamped to the signed n-bit range; v: it was clamped
  static function void sat_bits(input longint r, input int unsigned n, output longint y,
                                output bit v);
    longint hi;
    longint lo;
    hi = (longint'(1) <<< (n - 1)) - 1;
    lo = -(longint'(1) <<< (n - 1));
    v  = (r > hi) || (r < lo);
    y  = (r > hi) ? hi : ((r < lo) ? lo : r);
  endfunction

  // ext32 of the instruction-set page
  static function void ext32(input longint t, input bit [4:0] sh, input bit [1:0] rnd,
                             input bit sat, output bit [31:0] res, output bit v,
                             output bit tie);
    longint r;
    longint y;
    r = round_shift(t, int'(sh), rnd, tie);
    v = 1'b0;
    if (sat) begin
      sat_bits(r, 32, y, v);
      res = y[31:0];
    end else begin
      res = r[31:0];
    end
  endfunction

  // ext16 of the instruction-set page
  static function void ext16(input longint t, input bit [4:0] sh, input bit [1:0] rnd,
                             input bit sat, output bit [15:0] res, output bit v,
                             output bit tie);
    longint r;
    longint y;
    r = round_shift(t, int'(sh), rnd, tie);
    v = 1'b0;
    if (sat) begin
      sat_bits(r, 16, y, v);
      res = y[15:0];
    end else begin
      res = r[15:0];
    end
  endfunction
endclass
