// od_apb_checker: APB4 protocol rules of the debug port, checked on every sampling strobe of
// the debug clock while the debug reset is released (the first cycle after a reset is not
// compared with the one before it: a transfer may continue across the reset):
//   * PENABLE only with PSEL; the cycle after a setup phase is an access phase;
//   * address, direction, write data, strobes and protection unchanged from the setup phase
//     through the access phase until PREADY;
//   * after the completing cycle (PREADY high) PENABLE is low: a new transfer starts with a
//     setup phase;
//   * PSTRB low during reads (APB4);
//   * PSLVERR only together with PREADY in an access phase (+apb_pslverr_lax turns this one rule
//     off, for diagnosis only: no test of the list uses it);
//   * hang watchdog: an access phase longer than +apb_hang_cycles debug cycles (default 2000)
//     fails the test.
// With `strict` set (the debug tests) it also checks the port rule of doc/debug.rst
// (Assertions): PREADY only in an access phase.
class od_apb_checker;

  virtual od_apb_if vif;
  od_test_status    st;
  int unsigned      hang_cycles;
  bit               strict;
  bit               pslverr_lax;
  longint unsigned  n_cycles;
  longint unsigned  n_errors;
  longint unsigned  max_access;

  // previous cycle
  bit               p_valid;
  bit               p_sel;
  bit               p_en;
  bit               p_ready;
  bit               p_write;
  bit [15:0]        p_addr;
  bit [31:0]        p_wdata;
  bit [3:0]         p_strb;
  bit [2:0]         p_prot;
  longint unsigned  access_len;

  function new(virtual od_apb_if v, od_test_status s);
    vif = v;
    st = s;
    hang_cycles = 2000;
    void'($value$plusargs("apb_hang_cycles=%d", hang_cycles));
    strict = 1'b0;
    pslverr_lax = $test$plusargs("apb_pslverr_lax");
    n_cycles = 0;
    n_errors = 0;
    max_access = 0;
    p_valid = 1'b0;
    access_len = 0;
  endfunction

  local function void err(string msg);
    n_errors++;
    st.fail("apb checker", $sformatf("debug cycle %0d: %s", n_cycles, msg));
  endfunction

  local function bit same_request();
    return vif.pwrite == p_write && vif.paddr == p_addr && vif.pstrb == p_strb &&
           vif.pprot == p_prot && (!p_write || vif.pwdata == p_wdata);
  endfunction

  function void sample();
    bit sel;
    bit en;
    bit rdy;
    n_cycles++;
    if (vif.rst_n !== 1'b1) begin
      p_valid = 1'b0;
      access_len = 0;
      return;
    end
    sel = (vif.psel === 1'b1);
    en = (vif.penable === 1'b1);
    rdy = (vif.pready === 1'b1);
    if (en && !sel) err("PENABLE high without PSEL");
    if (sel && !vif.pwrite && vif.pstrb != 4'h0) err($sformatf("PSTRB %h in a read", vif.pstrb));
    if (sel && en && !rdy && vif.pslverr === 1'b1 && !pslverr_lax) begin
      err("PSLVERR high without PREADY");
    end
    if (strict && rdy && !(sel && en)) err("PREADY high outside an access phase");
    if (p_valid) begin
      if (p_sel && !p_en) begin
        if (!(sel && en)) err("the cycle after a setup phase is not an access phase");
        else if (!same_request()) err("request changed between setup and access phase");
      end
      if (p_sel && p_en && !p_ready) begin
        if (!(sel && en)) err("access phase abandoned before PREADY");
        else if (!same_request()) err("request changed during the access phase");
      end
      if (p_sel && p_en && p_ready && en) err("PENABLE high in the cycle after PREADY");
    end
    if (sel && en) begin
      access_len++;
      if (access_len > max_access) max_access = access_len;
      if (access_len == longint'(hang_cycles) + 1) begin
        err($sformatf("access phase at %04h longer than %0d debug cycles (hang)", vif.paddr,
                      hang_cycles));
      end
      if (rdy) access_len = 0;
    end else begin
      access_len = 0;
    end
    p_valid = 1'b1;
    p_sel = sel;
    p_en = en;
    p_ready = rdy;
    p_write = vif.pwrite;
    p_addr = vif.paddr;
    p_wdata = vif.pwdata;
    p_strb = vif.pstrb;
    p_prot = vif.pprot;
  endfunction

  task run();
    forever begin
      @(posedge vif.smp);
      sample();
    end
  endtask

endclass
