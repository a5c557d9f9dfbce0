// od_dbg_rdc_checker: the reset-crossing check of the debug outputs into the core clock domain
// (doc/debug.rst, Resets; the coding standard: every clock or reset crossing goes through the
// common cells). Every signal that the debug unit presents to a core-clock receiver, as that
// receiver takes it (od_tb_if probes, dv/tb/od_tb_dbg_probe.svh): the halt request,
// CTRL.EBREAK_HALT, the interrupt mask, the issue block and the watchpoint hits at od_core; the
// GPR, FPR, CSR and debug-PC ports, the loop-buffer read and its invalidation at od_core; the
// three TCM debug requests at their arbiters and the BIU debug request at the BIU (every field:
// valid, address, byte enables, data); the run commands of the access port at od_dbg_run; the
// configuration write enable of od_dbg_exec (an input of every configuration flop) and the
// configuration as od_dbg_run takes it: halt on reset, every breakpoint, every watchpoint's
// address, mask and control. Its receivers are core flops, so outside the core's own reset each
// may change only at a rising core clock edge. A change of any bit at any other time is an
// asynchronous change reaching the core: in zero-delay simulation every flop still sees one
// value at the next edge, in silicon a change close to that edge leaves flops with different
// views of one signal (a merge without its grant, a read credit without its address). Every
// such change fails the test with its time, signal and values, and is counted per signal for the
// summary. Changes while the core's synchronized reset is low are not checked (the core flops
// are held then). The check runs in every test; a debug reset alone (dbg_rst_ni) while the core
// runs is the case that exercises it.
class od_dbg_rdc_checker;

  localparam int unsigned NumSig = 24;
  typedef logic [127:0] probe_t;

  virtual od_tb_if vif;
  od_test_status   st;
  realtime         t_edge;        // time of the last rising core clock edge
  longint unsigned n_edge;        // changes at a rising edge
  longint unsigned n_async;       // changes between edges, outside the core reset
  longint unsigned n_in_reset;    // changes while the core is in reset
  longint unsigned n_sig_async[NumSig];
  string           names[NumSig];

  function new(virtual od_tb_if v, od_test_status s);
    vif = v;
    st = s;
    t_edge = 0;
    n_edge = 0;
    n_async = 0;
    n_in_reset = 0;
    foreach (n_sig_async[i]) n_sig_async[i] = 0;
    names = '{"halt request", "CTRL.EBREAK_HALT", "interrupt mask", "issue block",
              "watchpoint hits", "GPR request", "FPR request", "CSR read request",
              "CSR read write flag", "CSR write", "debug-PC write", "loop-buffer read",
              "loop-buffer invalidation", "ITCM debug request", "X DTCM debug request",
              "Y DTCM debug request", "BIU debug request", "run commands (halt, resume, step)",
              "configuration write enable (od_dbg_exec)", "CTRL.HALT_ON_RESET",
              "breakpoint addresses", "watchpoint addresses", "watchpoint masks",
              "watchpoint controls"};
  endfunction

  // the probes in the order of names
  local function void sample(output probe_t v[NumSig]);
    v[0] = 128'(vif.dbg_core_halt_req);
    v[1] = 128'(vif.dbg_core_ebreak_halt);
    v[2] = 128'(vif.dbg_core_irq_mask);
    v[3] = 128'(vif.dbg_core_issue_block);
    v[4] = 128'(vif.dbg_core_wp_hit);
    v[5] = vif.dbg_core_gpr_req;
    v[6] = vif.dbg_core_fpr_req;
    v[7] = vif.dbg_core_csr_rd_req;
    v[8] = 128'(vif.dbg_core_csr_rd_we);
    v[9] = vif.dbg_core_csr_wr;
    v[10] = vif.dbg_core_dpc_wr;
    v[11] = vif.dbg_core_lb_rd;
    v[12] = 128'(vif.dbg_core_lb_inval);
    v[13] = vif.dbg_itcm_req;
    v[14] = vif.dbg_xdtcm_req;
    v[15] = vif.dbg_ydtcm_req;
    v[16] = vif.dbg_biu_req;
    v[17] = 128'(vif.dbg_run_cmd);
    v[18] = 128'(vif.dbg_cfg_wr);
    v[19] = 128'(vif.dbg_run_hor);
    v[20] = vif.dbg_run_bp;
    v[21] = vif.dbg_run_wp_addr;
    v[22] = vif.dbg_run_wp_mask;
    v[23] = 128'(vif.dbg_run_wp_ctrl);
  endfunction

  local function void changed(int unsigned i, probe_t old_v, probe_t new_v);
    if (vif.core_rst_n !== 1'b1) begin
      n_in_reset++;
    end else if ($realtime == t_edge) begin
      n_edge++;
    end else begin
      n_async++;
      n_sig_async[i]++;
      st.fail("debug reset crossing", $sformatf({"%s as the core takes it changed %0h -> %0h ",
                                                 "at %0t ps, %0t ps after the last core clock ",
                                                 "edge (not at a clock edge; core out of ",
                                                 "reset, dbg_rst_ni %b)"}, names[i], old_v,
                                                new_v, $realtime, $realtime - t_edge,
                                                vif.dbg_rst_n));
    end
  endfunction

  task run();
    fork
      forever begin
        @(posedge vif.clk);
        t_edge = $realtime;
      end
      forever begin
        probe_t prev_v[NumSig];
        probe_t cur_v[NumSig];
        sample(prev_v);
        @(vif.dbg_core_halt_req or vif.dbg_core_ebreak_halt or vif.dbg_core_irq_mask or
          vif.dbg_core_issue_block or vif.dbg_core_wp_hit or vif.dbg_core_gpr_req or
          vif.dbg_core_fpr_req or vif.dbg_core_csr_rd_req or vif.dbg_core_csr_rd_we or
          vif.dbg_core_csr_wr or vif.dbg_core_dpc_wr or vif.dbg_core_lb_rd or
          vif.dbg_core_lb_inval or vif.dbg_itcm_req or vif.dbg_xdtcm_req or
          vif.dbg_ydtcm_req or vif.dbg_biu_req or vif.dbg_run_cmd or vif.dbg_cfg_wr or
          vif.dbg_run_hor or vif.dbg_run_bp or vif.dbg_run_wp_addr or vif.dbg_run_wp_mask or
          vif.dbg_run_wp_ctrl);
        sample(cur_v);
        for (int unsigned i = 0; i < NumSig; i++) begin
          if (cur_v[i] !== prev_v[i]) changed(i, prev_v[i], cur_v[i]);
        end
      end
    join_none
  endtask

  function string summary();
    string s;
    s = $sformatf({"debug reset crossing: %0d debug output changes at core clock edges, %0d ",
                   "between edges, %0d in core reset"}, n_edge, n_async, n_in_reset);
    for (int unsigned i = 0; i < NumSig; i++) begin
      if (n_sig_async[i] != 0) s = {s, $sformatf("; %s %0d between edges", names[i],
                                                 n_sig_async[i])};
    end
    return s;
  endfunction

endclass
