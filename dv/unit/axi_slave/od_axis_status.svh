// od_axis_status: cycle count and error log shared by the testbench classes. The first error
// fails the test; the run stops at the end of that cycle.
class od_axis_status;
  string       test;
  int unsigned cycle;
  int unsigned errors;

  function new(string test);
    this.test = test;
  endfunction

  function void error(string m);
    if (errors < 20) $display("FAIL %s/%s cycle %0d: %s", Variant, test, cycle, m);
    errors++;
  endfunction

  function bit failed();
    return errors != 0;
  endfunction
endclass
