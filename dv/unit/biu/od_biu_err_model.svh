// od_biu_err_model: model of the imprecise write-error report of the BIU page. A B response with
// SLVERR or DECERR taken in cycle t gives wr_err for one cycle in t+1 with the write's address
// (the address of its AW); a debug write's error is not reported there. The sticky capture of
// these reports is the interrupt controller's (BERRST, BERRADDR) and is checked by that unit's
// testbench.
class od_biu_err_model;
  virtual od_biu_if        vif;
  od_biu_cfg               cfg;
  od_biu_rng               rng;
  od_biu_status            st;
  od_biu_slave             slv;
  bit                      pulse;  // wr_err expected in this cycle
  bit               [31:0] pulse_addr;
  bit                      pulse_prev;  // wr_err was expected in the previous cycle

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
    pulse      = 1'b0;
    pulse_prev = 1'b0;
  endfunction

  function void drive(bit gen);
  endfunction

  function void sample();
    if (vif.wr_err !== pulse || (pulse && vif.wr_err_addr !== pulse_addr)) begin
      st.error($sformatf("wr_err %0b addr %08h, expected %0b addr %08h", vif.wr_err,
                         vif.wr_err_addr, pulse, pulse_addr));
    end
    if (pulse) st.count("wr_err");
    if (pulse && pulse_prev) st.count("wr_err_back_to_back");
    // end of the cycle
    pulse_prev = pulse;
    pulse      = slv.b_hs && (slv.b_done.id == 4'(IdStore)) && (slv.b_done.resp != 2'b00);
    if (pulse) pulse_addr = slv.b_done.addr;
  endfunction
endclass
