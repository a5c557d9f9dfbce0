// od_apb_driver: APB4 master of the debug port. One process per debug cycle drives after the
// falling edge of the debug clock: a transfer is a setup phase (PSEL high, PENABLE low) for one
// cycle, then the access phase (PENABLE high) held with an unchanged address, direction, write
// data, strobes and protection until the monitor has sampled PREADY high. Reads drive PSTRB low
// (APB4); PPROT is random per transfer (the debug port ignores it). Between two transfers the
// driver leaves agent.idle_cycles plus a random 0..agent.idle_rand idle cycles; with both 0 a
// queued transfer's setup phase follows the completed access phase directly (back to back).
// While idle, PSEL and PENABLE are low and the other request signals carry random values.
// A transfer whose access phase spans a debug reset is not abandoned: the port handles it as a
// new access after the reset (doc/debug.rst, Resets), and the driver keeps it presented.
typedef class od_apb_agent;

class od_apb_driver;

  virtual od_apb_if    vif;
  od_apb_agent         agent;
  od_apb_txn           req_q[$];
  od_apb_txn           cur;
  bit                  in_setup;
  int unsigned         gap_left;
  longint unsigned     n_started;

  function new(virtual od_apb_if v, od_apb_agent a);
    vif = v;
    agent = a;
    cur = null;
    in_setup = 1'b0;
    gap_left = 0;
    n_started = 0;
  endfunction

  local function void drive_idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'($urandom);
    vif.paddr = 16'($urandom);
    vif.pwdata = $urandom;
    vif.pstrb = 4'($urandom);
    vif.pprot = 3'($urandom);
  endfunction

  local function void drive_setup(od_apb_txn t);
    if (!t.write) t.strb = 4'h0;
    t.prot = 3'($urandom);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = t.write;
    vif.paddr = t.addr;
    vif.pwdata = t.write ? t.wdata : $urandom;
    vif.pstrb = t.strb;
    vif.pprot = t.prot;
  endfunction

  local function int unsigned next_gap();
    int unsigned g;
    g = agent.idle_cycles;
    if (agent.idle_rand != 0) g += $urandom_range(agent.idle_rand, 0);
    return g;
  endfunction

  task run();
    drive_idle();
    forever begin
      @(negedge vif.clk);
      if (cur != null && cur.done) begin
        cur = null;
        gap_left = next_gap();
      end
      if (cur == null) begin
        if (gap_left == 0 && req_q.size() != 0) begin
          od_apb_txn t;
          t = req_q.pop_front();
          cur = t;
          in_setup = 1'b1;
          n_started++;
          agent.mon.start(t);
          drive_setup(t);
        end else begin
          if (gap_left != 0) gap_left--;
          drive_idle();
        end
      end else if (in_setup) begin
        in_setup = 1'b0;
        vif.penable = 1'b1;
      end
      // else: access phase held until PREADY
    end
  endtask

endclass
