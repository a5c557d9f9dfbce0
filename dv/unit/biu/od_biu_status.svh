// od_biu_status: cycle count, error log and event counters shared by the BIU testbench classes.
// The first error fails the test; the run stops at the end of that cycle. Each test names the
// events it was written to produce and fails if one of them did not occur.
class od_biu_status;
  string       test;
  int unsigned cycle;
  int unsigned errors;
  int unsigned events[string];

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

  function void count(string ev);
    if (events.exists(ev)) events[ev]++;
    else events[ev] = 1;
  endfunction

  function int unsigned seen(string ev);
    return events.exists(ev) ? events[ev] : 0;
  endfunction
endclass
