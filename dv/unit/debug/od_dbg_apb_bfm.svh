// od_dbg_apb_bfm: APB4 master of the debug-unit testbench. One transfer at a time: the setup
// phase and the access phase are driven at the falling edge of the debug clock, PREADY is
// sampled at the falling edge, and the transfer ends at the rising edge after it; the bus is
// idle for one cycle between transfers. A transfer that sees no PREADY within the timeout is a
// hang: it is logged as a failure and abandoned.
class od_dbg_apb_bfm;
  virtual od_dbg_apb_if vif;
  int unsigned timeout = 4000;  // debug cycles of one access phase
  int unsigned last_cycles;  // access-phase cycles of the last transfer (1: no wait)
  bit hung;

  function new(virtual od_dbg_apb_if vif);
    this.vif = vif;
    hung     = 1'b0;
  endfunction

  task automatic drive_idle();
    vif.req.psel    = 1'b0;
    vif.req.penable = 1'b0;
    vif.req.pwrite  = 1'b0;
    vif.req.paddr   = '0;
    vif.req.pwdata  = '0;
    vif.req.pstrb   = '0;
    vif.req.pprot   = '0;
  endtask

  task automatic idle(int unsigned n);
    repeat (n) @(negedge vif.clk);
  endtask

  task automatic xfer(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                      output logic [31:0] rdata, output bit err);
    int unsigned n;
    @(negedge vif.clk);
    vif.req.psel    = 1'b1;
    vif.req.penable = 1'b0;
    vif.req.pwrite  = write;
    vif.req.paddr   = addr;
    vif.req.pwdata  = write ? wdata : '0;
    vif.req.pstrb   = write ? strb : 4'h0;
    vif.req.pprot   = 3'b010;
    @(negedge vif.clk);
    vif.req.penable = 1'b1;
    n               = 0;
    do begin
      @(negedge vif.clk);
      n++;
    end while (!vif.rsp.pready && (n < timeout));
    last_cycles = n + 1;
    rdata       = vif.rsp.prdata;
    err         = vif.rsp.pslverr;
    if (!vif.rsp.pready) begin
      hung = 1'b1;
      err  = 1'b1;
      od_dbg_log::check(1'b0, $sformatf("APB transfer to %04h hung (no PREADY)", addr));
    end
    @(negedge vif.clk);
    drive_idle();
  endtask

  task automatic write(logic [15:0] addr, logic [31:0] data, output bit err);
    logic [31:0] unused;
    xfer(1'b1, addr, data, 4'hF, unused, err);
  endtask

  task automatic read(logic [15:0] addr, output logic [31:0] data, output bit err);
    xfer(1'b0, addr, '0, 4'h0, data, err);
  endtask
endclass
