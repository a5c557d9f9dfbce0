// od_mac_kat: known-answer check of the testbench's own arithmetic (od_mac_arith) against
// values worked out by hand from the formulas of the instruction-set page, so that the model
// the design is compared with is itself checked against something other than the design.
class od_mac_kat;
  local int unsigned errors;
  local int unsigned checks;

  function new();
    errors = 0;
    checks = 0;
  endfunction

  local function void check_eq(string what, longint got, longint exp);
    checks++;
    if (got != exp) begin
      errors++;
      $display("FAIL model_kat %s: expected %0d got %0d", what, exp, got);
    end
  endfunction

  local function void prod(bit [15:0] x, bit [15:0] y, bit frac, longint exp, bit exp_sat);
    longint p;
    bit     s;
    od_mac_arith::prod(x, y, frac, p, s);
    check_eq($sformatf("P(%04h, %04h, frac=%0d)", x, y, frac), p, exp);
    check_eq($sformatf("P(%04h, %04h, frac=%0d) saturation", x, y, frac), longint'(s),
           longint'(exp_sat));
  endfunction

  local function void rnd(longint t, int unsigned sh, bit [1:0] mode, longint exp);
    bit tie;
    check_eq($sformatf("round(%0d, sh=%0d, rnd=%0d)", t, sh, mode),
           od_mac_arith::round_shift(t, sh, mode, tie), exp);
  endfunction

  local function void e32(longint t, bit [4:0] sh, bit [1:0] mode, bit sat, bit [31:0] exp,
                          bit exp_v);
    bit [31:0] r;
    bit        v;
    bit        tie;
    od_mac_arith::ext32(t, sh, mode, sat, r, v, tie);
    check_eq($sformatf("ext32(%0d, sh=%0d, rnd=%0d, sat=%0d)", t, sh, mode, sat), longint'(r),
           longint'(exp));
    check_eq($sformatf("ext32(%0d, sh=%0d, rnd=%0d, sat=%0d) V", t, sh, mode, sat), longint'(v),
           longint'(exp_v));
  endfunction

  local function void e16(longint t, bit [4:0] sh, bit [1:0] mode, bit sat, bit [15:0] exp,
                          bit exp_v);
    bit [15:0] r;
    bit        v;
    bit        tie;
    od_mac_arith::ext16(t, sh, mode, sat, r, v, tie);
    check_eq($sformatf("ext16(%0d, sh=%0d, rnd=%0d, sat=%0d)", t, sh, mode, sat), longint'(r),
           longint'(exp));
    check_eq($sformatf("ext16(%0d, sh=%0d, rnd=%0d, sat=%0d) V", t, sh, mode, sat), longint'(v),
           longint'(exp_v));
  endfunction

  function bit run();
    longint max40;
    longint min40;
    longint r;
    bit     pos;
    bit     neg;
    max40 = (longint'(1) <<< 39) - 1;
    min40 = -(longint'(1) <<< 39);
    // products: Q15 x Q15 -> Q31 with the -1 x -1 case
    prod(16'h8000, 16'h8000, 1'b1, 64'h7FFF_FFFF, 1'b1);
    prod(16'h8000, 16'h8000, 1'b0, 64'h4000_0000, 1'b0);
    prod(16'h4000, 16'h4000, 1'b1, 64'h2000_0000, 1'b0);
    prod(16'h8000, 16'h7FFF, 1'b1, -64'sd2147418112, 1'b0);
    prod(16'hFFFF, 16'h0001, 1'b0, -64'sd1, 1'b0);
    prod(16'h7FFF, 16'h7FFF, 1'b1, 64'sd2147352578, 1'b0);
    // byte dot products
    check_eq("DOTSS 80808080", od_mac_arith::dot(32'h8080_8080, 32'h8080_8080, 1, 1), 65536);
    check_eq("DOTUU 80808080", od_mac_arith::dot(32'h8080_8080, 32'h8080_8080, 0, 0), 65536);
    check_eq("DOTSU 80808080", od_mac_arith::dot(32'h8080_8080, 32'h8080_8080, 1, 0), -65536);
    check_eq("DOTSS FFFFFFFF", od_mac_arith::dot(32'hFFFF_FFFF, 32'hFFFF_FFFF, 1, 1), 4);
    check_eq("DOTUU FFFFFFFF", od_mac_arith::dot(32'hFFFF_FFFF, 32'hFFFF_FFFF, 0, 0), 260100);
    check_eq("DOTSU FFFFFFFF", od_mac_arith::dot(32'hFFFF_FFFF, 32'hFFFF_FFFF, 1, 0), -1020);
    check_eq("DOTSS mixed", od_mac_arith::dot(32'h7F80_01FF, 32'h807F_FF02, 1, 1), -32515);
    // 40-bit saturation
    od_mac_arith::sat40(max40 + 1, r, pos, neg);
    check_eq("sat40(2^39)", r, max40);
    check_eq("sat40(2^39) upper", longint'(pos), 1);
    od_mac_arith::sat40(min40 - 1, r, pos, neg);
    check_eq("sat40(-2^39-1)", r, min40);
    check_eq("sat40(-2^39-1) lower", longint'(neg), 1);
    od_mac_arith::sat40(max40, r, pos, neg);
    check_eq("sat40(2^39-1)", r, max40);
    check_eq("sat40(2^39-1) clamped", longint'(pos) + longint'(neg), 0);
    // roundings: 1.5, 2.5, -1.5, -2.5 and neighbours, at sh = 4 and sh = 1
    rnd(24, 4, 2'b10, 2);
    rnd(40, 4, 2'b10, 2);
    rnd(40, 4, 2'b01, 3);
    rnd(40, 4, 2'b00, 2);
    rnd(-24, 4, 2'b10, -2);
    rnd(-24, 4, 2'b01, -1);
    rnd(-24, 4, 2'b00, -2);
    rnd(-40, 4, 2'b10, -2);
    rnd(-40, 4, 2'b01, -2);
    rnd(41, 4, 2'b10, 3);
    rnd(39, 4, 2'b10, 2);
    rnd(7, 0, 2'b01, 7);
    rnd(7, 0, 2'b10, 7);
    rnd(3, 1, 2'b10, 2);
    rnd(1, 1, 2'b10, 0);
    rnd(1, 1, 2'b01, 1);
    rnd(-1, 1, 2'b10, 0);
    rnd(-1, 1, 2'b01, 0);
    rnd(-1, 1, 2'b00, -1);
    rnd(max40, 31, 2'b01, 256);
    rnd(min40, 31, 2'b10, -256);
    // extracts: Q31 to Q15 with sh = 16, and the 32-bit bounds
    e16(64'h4000_0000, 5'd16, 2'b00, 1'b1, 16'h4000, 1'b0);
    e16(max40, 5'd16, 2'b00, 1'b1, 16'h7FFF, 1'b1);
    e16(min40, 5'd16, 2'b10, 1'b1, 16'h8000, 1'b1);
    e16(max40, 5'd16, 2'b00, 1'b0, 16'hFFFF, 1'b0);
    e16(64'h7FFF_8000, 5'd16, 2'b01, 1'b1, 16'h7FFF, 1'b1);
    e16(64'h7FFF_8000, 5'd16, 2'b10, 1'b1, 16'h7FFF, 1'b1);
    e16(64'h7FFE_8000, 5'd16, 2'b10, 1'b1, 16'h7FFE, 1'b0);
    e32(max40, 5'd0, 2'b00, 1'b1, 32'h7FFF_FFFF, 1'b1);
    e32(max40, 5'd0, 2'b00, 1'b0, 32'hFFFF_FFFF, 1'b0);
    e32(min40, 5'd8, 2'b00, 1'b1, 32'h8000_0000, 1'b0);
    e32(min40, 5'd7, 2'b00, 1'b1, 32'h8000_0000, 1'b1);
    e32(max40, 5'd8, 2'b01, 1'b1, 32'h7FFF_FFFF, 1'b1);
    e32(max40, 5'd8, 2'b00, 1'b1, 32'h7FFF_FFFF, 1'b0);
    e32(max40, 5'd8, 2'b01, 1'b0, 32'h8000_0000, 1'b0);
    $display("     model_kat: %0d checks, %0d mismatches", checks, errors);
    return errors == 0;
  endfunction
endclass
