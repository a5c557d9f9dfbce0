// od_dbg_log: check bookkeeping of the debug-unit testbench. Every check goes through here;
// a failed check prints one FAIL line with its values. The top module reads the counters.
class od_dbg_log;
  static int unsigned checks = 0;
  static int unsigned errors = 0;

  static function void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("%t FAIL %s", $time, what);
    end
  endfunction

  static function void check_eq(string what, logic [31:0] got, logic [31:0] exp);
    checks++;
    if (got !== exp) begin
      errors++;
      $display("%t FAIL %s: got %08h expected %08h", $time, what, got, exp);
    end
  endfunction

  static function void note(string what);
    $display("%t       %s", $time, what);
  endfunction
endclass
