// od_biu_err_model: model of the imprecise write-error report and capture of the BIU page. A B
// response with SLVERR or DECERR taken in cycle t gives wr_err for one cycle in t+1 with the
// write's address (the address of its AW). The capture registers change at the end of each
// cycle: pending is set by an error and cleared by a clear of bit 0 (an error wins); the address
// is taken from an error when pending was clear or is cleared in that cycle; overflow is set by
// an error while pending stays set and cleared by a clear of bit 1. Random clears are driven.
class od_biu_err_model;
  virtual od_biu_if        vif;
  od_biu_cfg               cfg;
  od_biu_rng               rng;
  od_biu_status            st;
  od_biu_slave             slv;
  bit                      pend;
  bit                      ovf;
  bit               [31:0] addr;
  bit                      pulse;  // wr_err expected in this cycle
  bit               [31:0] pulse_addr;
  bit               [ 1:0] clr;

  function new(virtual od_biu_if vif, od_biu_cfg cfg, od_biu_rng rng, od_biu_status st,
               od_biu_slave slv);
    this.vif = vif;
    this.cfg = cfg;
    this.rng = rng;
    this.st  = st;
    this.slv = slv;
    on_reset();
  endfunction

  function void on_reset();
    pend  = 1'b0;
    ovf   = 1'b0;
    addr  = '0;
    pulse = 1'b0;
    clr   = '0;
  endfunction

  function void drive(bit gen);
    clr         = (gen && rng.chance(cfg.clr_p)) ? 2'(rng.range(1, 3)) : 2'b00;
    vif.err_clr = clr;
  endfunction

  function void sample();
    if (vif.wr_err !== pulse || (pulse && vif.wr_err_addr !== pulse_addr)) begin
      st.error($sformatf("wr_err %0b addr %08h, expected %0b addr %08h", vif.wr_err,
                         vif.wr_err_addr, pulse, pulse_addr));
    end
    if (vif.bus_err !== pend || vif.bus_err_ovf !== ovf || vif.bus_err_addr !== addr) begin
      st.error($sformatf("capture pend %0b ovf %0b addr %08h, expected %0b %0b %08h",
                         vif.bus_err, vif.bus_err_ovf, vif.bus_err_addr, pend, ovf, addr));
    end
    if (clr[0] && pend) st.count("err_clear");
    if (clr[0] && pend && pulse) st.count("err_clear_with_new");
    if (pulse) st.count("wr_err");
    if (pulse && pend && !clr[0]) st.count("wr_err_ovf");
    // end of the cycle
    if (pulse && (!pend || clr[0])) addr = pulse_addr;
    ovf   = (pulse && pend && !clr[0]) || (ovf && !clr[1]);
    pend  = pulse || (pend && !clr[0]);
    pulse = slv.b_hs && (slv.b_done.resp != 2'b00);
    if (pulse) pulse_addr = slv.b_done.addr;
  endfunction
endclass
