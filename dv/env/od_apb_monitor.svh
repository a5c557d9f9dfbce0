// od_apb_monitor: samples the debug port on every sampling strobe of the debug clock (the
// values the rising edge captures), counts debug cycles from the start of the simulation and
// builds one od_apb_txn per completed transfer (PSEL, PENABLE and PREADY high): address,
// direction, data, strobes, PSLVERR, the cycle of its setup phase (t_start), of its completing
// cycle (t_end) and the core cycle of the environment (the retire monitor's counter). Every
// registered listener (od_apb_listener) gets the transfer once, in completion order. The
// transfer the driver started (start()) gets the same results, which completes it for the
// agent's read and write tasks. +apb_trace prints every transfer.
class od_apb_monitor;

  virtual od_apb_if     vif;
  od_retire_monitor     rmon;
  od_apb_listener       listeners[$];
  od_apb_txn            pending;
  longint unsigned      cycle;
  longint unsigned      setup_cycle;
  longint unsigned      n_txn;
  longint unsigned      n_err;
  bit                   trace;          // +apb_trace: print every transfer

  function new(virtual od_apb_if v, od_retire_monitor r);
    vif = v;
    rmon = r;
    pending = null;
    cycle = 0;
    setup_cycle = 0;
    n_txn = 0;
    n_err = 0;
    trace = $test$plusargs("apb_trace");
  endfunction

  function void add_listener(od_apb_listener l);
    listeners.push_back(l);
  endfunction

  // The driver presents t from the next setup phase on
  function void start(od_apb_txn t);
    pending = t;
    t.done = 1'b0;
    t.in_reset = 1'b0;
  endfunction

  task run();
    forever begin
      @(posedge vif.smp);
      cycle++;
      if (vif.rst_n !== 1'b1 && pending != null) pending.in_reset = 1'b1;
      if (vif.psel === 1'b1 && vif.penable !== 1'b1) setup_cycle = cycle;
      if (vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1) complete();
    end
  endtask

  local function void complete();
    od_apb_txn t;
    t = new();
    t.addr = vif.paddr;
    t.write = vif.pwrite;
    t.wdata = vif.pwdata;
    t.strb = vif.pstrb;
    t.prot = vif.pprot;
    t.rdata = vif.prdata;
    t.slverr = vif.pslverr;
    t.t_start = setup_cycle;
    t.t_end = cycle;
    t.core_cycle_end = (rmon != null) ? rmon.cycle : 0;
    t.done = 1'b1;
    n_txn++;
    if (t.slverr) n_err++;
    if (pending != null) begin
      t.in_reset = pending.in_reset;
      pending.rdata = t.rdata;
      pending.slverr = t.slverr;
      pending.t_start = t.t_start;
      pending.t_end = t.t_end;
      pending.core_cycle_end = t.core_cycle_end;
      pending.done = 1'b1;
      pending = null;
    end
    if (trace) $display("[%0t] %s", $time, t.sprint());
    foreach (listeners[i]) listeners[i].write_apb(t);
  endfunction

endclass
