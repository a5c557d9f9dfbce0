// od_axi_slv_agent: the AXI4 slave agent on the design's master port (the BIU's bus): the
// memory model (od_axi_slv_mem, with error regions and random error injection), the responder
// (od_axi_slv_driver: random latency and back-pressure) and the protocol checker of the port,
// run from one process per cycle like the master agent. Until the BIU exists the design keeps
// the port idle and the agent sees no transfer; the checker still checks that every valid the
// design drives is low in reset and stays low (no unknown value, no handshake rule broken).
class od_axi_slv_agent;

  virtual od_tb_if   vif;
  od_tb_cfg          cfg;
  od_test_status     st;
  od_axi_slv_mem     mem;
  od_axi_slv_driver  drv;
  od_axi_checker     chk;
  longint unsigned   cycle;
  bit                rst_fell;

  function new(virtual od_tb_if v, od_tb_cfg c, od_test_status s);
    vif = v;
    cfg = c;
    st = s;
    rst_fell = 1'b0;
    mem = new();
    drv = new(v, s, mem);
    chk = new("master port", 1'b0, s);
    cycle = 0;
  endfunction

  local function void check_channels(bit in_reset);
    od_axi_pkg::mst_req_t q;
    od_axi_pkg::mst_rsp_t r;
    q = vif.axim_req;
    r = vif.axim_rsp;
    chk.sample(0, q.aw_valid, r.aw_ready, 128'(q.aw), in_reset, cycle);
    chk.sample(1, q.w_valid, r.w_ready, 128'(q.w), in_reset, cycle);
    chk.sample(2, r.b_valid, q.b_ready, 128'(r.b), in_reset, cycle);
    chk.sample(3, q.ar_valid, r.ar_ready, 128'(q.ar), in_reset, cycle);
    chk.sample(4, r.r_valid, q.r_ready, 128'(r.r), in_reset, cycle);
  endfunction

  task run();
    // rst_ni fell since the last falling clock edge, also in a pulse shorter than a cycle that
    // no sample sees low: that cycle is a reset cycle too
    fork
      forever begin
        @(negedge vif.rst_n);
        rst_fell = 1'b1;
      end
    join_none
    forever begin
      @(negedge vif.clk);
      cycle++;
      if (vif.rst_n !== 1'b1 || rst_fell) begin
        rst_fell = 1'b0;
        drv.clear();
        drv.drive_idle();
        @(posedge vif.smp);
        check_channels(1'b1);
        continue;
      end
      drv.drive();
      @(posedge vif.smp);
      drv.sample(cycle);
      // a cycle in which the reset is asserted (asynchronously, after the falling edge) is
      // not checked: the design's valids already fell, the agent's not yet; the next cycle
      // is checked as a reset cycle
      if (vif.rst_n === 1'b1 && !rst_fell) check_channels(1'b0);
    end
  endtask

  function string summary();
    return $sformatf("AXI slave agent (master port): %s transfers, %0d errors injected",
                     drv.summary(), mem.n_err_injected);
  endfunction

endclass
