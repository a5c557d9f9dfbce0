// od_test_status: verdict of the running test, shared by every component through an explicit
// handle. The first failure or the end-of-test store sets done; later failures are still
// counted and printed. A test that ends without a verdict fails.
class od_test_status;

  bit    done;
  bit    passed;
  int    errors;
  string reason;

  function new();
    done = 1'b0;
    passed = 1'b0;
    errors = 0;
    reason = "no verdict";
  endfunction

  function void fail(string src, string msg);
    errors++;
    $display("[%0t] ERROR %s: %s", $time, src, msg);
    if (!done) begin
      done = 1'b1;
      passed = 1'b0;
      reason = {src, ": ", msg};
    end
  endfunction

  function void pass(string msg);
    if (!done) begin
      done = 1'b1;
      passed = (errors == 0);
      reason = msg;
    end
  endfunction

  function void clear();
    done = 1'b0;
    passed = 1'b0;
    reason = "no verdict";
  endfunction

endclass
