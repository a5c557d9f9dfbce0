// od_test_dbg_ic_inspect: debug inspection of the instruction cache through the APB without a
// state change (+dbg_seq=ic_inspect, program cases/ic_dbg.S; doc/icache.rst, Debug; doc/debug.rst,
// debug APB window 0x3400 to 0x3414). The program fills way 0 of one set with a routine of one
// cache line (allocation mask 01) and times it in a subroutine that stops at the WAIT point 1
// before its third call. The first time, this sequence halts and resumes only (reference run);
// the second time it halts, then selects every fetch line of both ways of that set (IC_SEL) and
// reads IC_TAG, IC_DLO, IC_DHI and IC_DPAR twice each, and IC_INFO, and checks:
//   * way 0: valid, the line address of the routine, not locked, lru 1 (way 1 is replaced next:
//     the fill of way 0 and every hit in it set lru to the other way), the stored tag parity
//     (even: the XOR of the tag bits, [31:13] or [31:11]) and no tag parity error; data words
//     equal to the routine's words in memory, stored parities the XOR of each word, no error;
//   * way 1: not valid (the allocation mask never allowed it);
//   * every second reading equal to the first (nothing changed between them);
//   * IC_INFO = ICINFO (sets, 2 ways, 5).
// The program then compares the third call of both runs (result #0, limit 0): an inspection that
// cleared the line or its LRU state would make the call after it miss. At the WAIT point 2 after
// that, the sequence writes the routine's first word through the debug memory window (the value
// memory holds, so the program runs on unchanged) and checks that way 0's line then reads not
// valid (doc/icache.rst, Debug write: a debug write through the BIU invalidates the line of its
// address).
class od_test_dbg_ic_inspect extends od_test_dbg_seq;

  localparam bit [15:0] IcSel = 16'h3400;
  localparam bit [15:0] IcTag = 16'h3404;
  localparam bit [15:0] IcDlo = 16'h3408;
  localparam bit [15:0] IcDhi = 16'h340C;
  localparam bit [15:0] IcDpar = 16'h3410;
  localparam bit [15:0] IcInfo = 16'h3414;
  localparam bit [31:0] Code = 32'h8010_0000;  // ic_dbg.S: IC_CODE, the routine's line

  function new();
    super.new("ic_inspect");
    halt_limit = 4000;
  endfunction

  local function int unsigned sets();
    return cfg.dut_cfg.icache_bytes / 64;
  endfunction

  local function bit [31:0] mem_word(bit [31:0] a);
    bit [31:0] w;
    for (int unsigned i = 0; i < 4; i++) w[8*i+:8] = env.ref_m.model.read_byte(a + i);
    return w;
  endfunction

  task rd_checked(input bit [15:0] a, output bit [31:0] v, input string what);
    bit e;
    dbg.rd(a, v, e);
    check(!e, $sformatf("%s (%04h): PSLVERR", what, a));
  endtask

  task inspect();
    bit e;
    bit [31:0] v;
    bit [31:0] v2;
    int unsigned set_idx;
    int unsigned tag_lo;
    set_idx = (Code >> 5) & (sets() - 1);
    tag_lo = $clog2(sets()) + 5;
    rd_checked(IcInfo, v, "IC_INFO");
    check(v == (sets() | (2 << 16) | (5 << 24)),
          $sformatf("IC_INFO = %08h, ICINFO of %0d sets is %08h", v, sets(),
                    sets() | (2 << 16) | (5 << 24)));
    for (int unsigned way = 0; way < 2; way++) begin
      for (int unsigned fl = 0; fl < 4; fl++) begin
        bit [31:0] tag;
        bit [31:0] lo;
        bit [31:0] hi;
        bit [31:0] par;
        bit [31:0] sel;
        bit        tpar;
        string     at;
        at = $sformatf("way %0d set %0d line %0d", way, set_idx, fl);
        sel = 32'(way) | (32'(fl) << 1) | (32'(set_idx) << 4);
        dbg.wr(IcSel, sel, e);
        check(!e, {"IC_SEL write ", at, ": PSLVERR"});
        rd_checked(IcSel, v, "IC_SEL");
        check(v == sel, $sformatf("IC_SEL reads %08h after writing %08h", v, sel));
        rd_checked(IcTag, tag, {"IC_TAG ", at});
        rd_checked(IcDlo, lo, {"IC_DLO ", at});
        rd_checked(IcDhi, hi, {"IC_DHI ", at});
        rd_checked(IcDpar, par, {"IC_DPAR ", at});
        // second reading: equal
        rd_checked(IcTag, v2, {"IC_TAG ", at});
        check(v2 == tag, $sformatf("%s: IC_TAG %08h then %08h", at, tag, v2));
        rd_checked(IcDlo, v2, {"IC_DLO ", at});
        check(v2 == lo, $sformatf("%s: IC_DLO %08h then %08h", at, lo, v2));
        rd_checked(IcDhi, v2, {"IC_DHI ", at});
        check(v2 == hi, $sformatf("%s: IC_DHI %08h then %08h", at, hi, v2));
        rd_checked(IcDpar, v2, {"IC_DPAR ", at});
        check(v2 == par, $sformatf("%s: IC_DPAR %08h then %08h", at, par, v2));
        $display("[%0t] ic_inspect %s: TAG %08h DLO %08h DHI %08h DPAR %08h", $time, at, tag,
                 lo, hi, par);
        if (way == 1) begin
          check(tag[0] == 1'b0, $sformatf("%s: IC_TAG %08h valid (way 1 never allocated)", at,
                                          tag));
          continue;
        end
        tpar = ^(Code >> tag_lo);
        check(tag[0] == 1'b1, $sformatf("%s: IC_TAG %08h not valid", at, tag));
        check(tag[31:5] == Code[31:5], $sformatf("%s: IC_TAG line address %08h, expected %08h",
                                                 at, {tag[31:5], 5'd0}, Code));
        check(tag[2] == 1'b0, $sformatf("%s: IC_TAG %08h shows the way locked", at, tag));
        check(tag[1] == 1'b1, $sformatf("%s: IC_TAG %08h: lru %0d, way 1 is next", at, tag,
                                        tag[1]));
        check(tag[4] == tpar && tag[3] == 1'b0,
              $sformatf("%s: IC_TAG %08h: stored tag parity %0d (expected %0d), error %0d", at,
                        tag, tag[4], tpar, tag[3]));
        check(lo == mem_word(Code + 8 * fl) && hi == mem_word(Code + 8 * fl + 4),
              $sformatf("%s: data %08h %08h, memory %08h %08h", at, hi, lo,
                        mem_word(Code + 8 * fl + 4), mem_word(Code + 8 * fl)));
        check(par[1:0] == {^hi, ^lo} && par[3:2] == 2'b00,
              $sformatf("%s: IC_DPAR %08h, stored parities %0d%0d expected, no error", at, par,
                        ^hi, ^lo));
      end
    end
  endtask

  task write_inval();
    bit e;
    bit [31:0] v;
    bit [31:0] sel;
    sel = ((Code >> 5) & (sets() - 1)) << 4;
    dbg.mem_write(Code, 2, mem_word(Code), e);
    check(!e, $sformatf("debug write of %08h: error", Code));
    dbg.wr(IcSel, sel, e);
    check(!e, "IC_SEL write after the debug write: PSLVERR");
    rd_checked(IcTag, v, "IC_TAG after the debug write");
    $display("[%0t] ic_inspect after the debug write of %08h: TAG %08h", $time, Code, v);
    check(v[0] == 1'b0, $sformatf("IC_TAG %08h: way 0 valid after a debug write to its line", v));
  endtask

  virtual task body();
    /* verilator lint_off UNUSEDSIGNAL */
    // the DPC is checked by halt_at_point
    bit [31:0] dpc;
    /* verilator lint_on UNUSEDSIGNAL */
    // reference run: halt and resume only
    halt_at_point(1, dpc);
    resume_checked();
    // inspected run
    halt_at_point(1, dpc);
    inspect();
    resume_checked();
    // debug write to the line
    halt_at_point(2, dpc);
    write_inval();
    resume_checked();
  endtask

endclass
