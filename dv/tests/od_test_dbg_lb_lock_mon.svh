// od_test_dbg_lb_lock_mon: a retire listener for od_test_dbg_lb_lock: records every fetch line
// (line address, PC bits [31:3]) that holds an instruction the program committed. A record
// that took an exception did not commit and is not recorded; a predicated-off instruction
// retires on the program's path and is recorded. A 32-bit instruction that starts at the last
// halfword of a line (PC bits [2:1] = 3) lies in that line and the next, and counts for both.
class od_test_dbg_lb_lock_mon extends od_env_pkg::od_retire_listener;

  bit          lines[bit [28:0]];
  int unsigned n_records;

  function new();
    n_records = 0;
  endfunction

  virtual function void write(od_env_pkg::od_retire_txn t);
    bit [28:0] l;
    if (t.rec.trap) return;
    n_records++;
    l = t.rec.pc[31:3];
    lines[l] = 1'b1;
    if (!t.rec.rvc && t.rec.pc[2:1] == 2'd3) lines[l+1] = 1'b1;
  endfunction

  function bit holds(bit [28:0] line);
    return lines.exists(line);
  endfunction

endclass
