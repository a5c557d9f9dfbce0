// od_apb_agent: the APB agent of the debug port: driver (APB4 master), monitor (one od_apb_txn per
// completed transfer, to the listeners) and protocol checker, on od_apb_if. The tasks read() and
// write() perform one transfer each and return its PRDATA and PSLVERR; calls are serialized (one
// caller at a time, in the order of the calls), so two sequences may share the agent, and one
// transfer is on the port at a time. idle_cycles (default 0) and a random 0..idle_rand (default 3)
// idle cycles separate two transfers; with both 0 the transfers run back to back. With no call the
// port stays idle (PSEL low), as in every test that does not use the debug port.
class od_apb_agent;

  virtual od_apb_if vif;
  od_tb_cfg         cfg;
  od_test_status    st;
  od_apb_driver     drv;
  od_apb_monitor    mon;
  od_apb_checker    chk;
  int unsigned      next_ticket;  // callers are served in the order of their calls
  int unsigned      serving;
  // read by the driver through its agent handle
  /* verilator lint_off UNUSEDSIGNAL */
  int unsigned      idle_cycles;
  int unsigned      idle_rand;
  /* verilator lint_on UNUSEDSIGNAL */
  od_apb_txn        last;         // the transfer that completed last (its timing)

  function new(virtual od_apb_if v, od_tb_cfg c, od_test_status s, od_retire_monitor r);
    vif = v;
    cfg = c;
    st = s;
    idle_cycles = 0;
    idle_rand = 3;
    next_ticket = 0;
    serving = 0;
    mon = new(v, r);
    chk = new(v, s);
    drv = new(v, this);
  endfunction

  task run();
    fork
      drv.run();
      mon.run();
      chk.run();
    join_none
  endtask

  // One transfer as given (strobes included; a read drives PSTRB low); returns when it completed
  task xfer(od_apb_txn t);
    int unsigned my_ticket;
    // one caller at a time, in the order of the calls (a caller that loops cannot starve another)
    my_ticket = next_ticket;
    next_ticket++;
    while (serving != my_ticket) @(negedge vif.clk);
    t.done = 1'b0;
    drv.req_q.push_back(t);
    wait (t.done);
    last = t;
    serving++;
  endtask

  task read(input bit [15:0] addr, output bit [31:0] data, output bit err);
    od_apb_txn t;
    t = new();
    t.addr = addr;
    t.write = 1'b0;
    xfer(t);
    data = t.rdata;
    err = t.slverr;
  endtask

  task write(input bit [15:0] addr, input bit [31:0] data, output bit err);
    od_apb_txn t;
    t = new();
    t.addr = addr;
    t.write = 1'b1;
    t.wdata = data;
    t.strb = 4'hF;
    xfer(t);
    err = t.slverr;
  endtask

  // A write with the given strobes (PSTRB other than 4'hF is refused by the port)
  task write_strb(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb,
                  output bit err);
    od_apb_txn t;
    t = new();
    t.addr = addr;
    t.write = 1'b1;
    t.wdata = data;
    t.strb = strb;
    xfer(t);
    err = t.slverr;
  endtask

  function string summary();
    return $sformatf({"APB agent: %0d transfers (%0d PSLVERR), longest access phase %0d debug ",
                      "cycles; checker: %0d errors in %0d debug cycles"}, mon.n_txn, mon.n_err,
                     chk.max_access, chk.n_errors, chk.n_cycles);
  endfunction

endclass
