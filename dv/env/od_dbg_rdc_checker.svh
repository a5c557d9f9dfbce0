// od_dbg_rdc_checker: the reset-crossing check of the debug controls (doc/debug.rst, Resets;
// the coding standard: every clock or reset crossing goes through the common cells). The halt
// request and CTRL.EBREAK_HALT as od_core takes them (od_tb_if probes, dv/tb/od_tb_dbg_probe.svh)
// drive core flops, so outside the core's own reset they may change only at a rising core clock
// edge. A change at any other time is an asynchronous change reaching the core: in zero-delay
// simulation every flop still sees one value at the next edge, in silicon a change close to that
// edge leaves flops with different views of one signal. Every such change fails the test with its
// time and signal. Changes while the core's synchronized reset is low are not checked (the core
// flops are held then). The check runs in every test; a debug reset alone (dbg_rst_ni) while the
// core runs is the case that exercises it.
class od_dbg_rdc_checker;

  virtual od_tb_if vif;
  od_test_status   st;
  realtime         t_edge;        // time of the last rising core clock edge
  longint unsigned n_edge;        // changes at a rising edge
  longint unsigned n_async;       // changes between edges, outside the core reset
  longint unsigned n_in_reset;    // changes while the core is in reset

  function new(virtual od_tb_if v, od_test_status s);
    vif = v;
    st = s;
    t_edge = 0;
    n_edge = 0;
    n_async = 0;
    n_in_reset = 0;
  endfunction

  local function void changed(string name, logic old_v, logic new_v);
    if (vif.core_rst_n !== 1'b1) begin
      n_in_reset++;
    end else if ($realtime == t_edge) begin
      n_edge++;
    end else begin
      n_async++;
      st.fail("debug reset crossing", $sformatf({"%s as the core takes it changed %b -> %b at ",
                                                 "%0t ps, %0t ps after the last core clock ",
                                                 "edge (not at a clock edge; core out of ",
                                                 "reset, dbg_rst_ni %b)"}, name, old_v, new_v,
                                                $realtime, $realtime - t_edge, vif.dbg_rst_n));
    end
  endfunction

  task run();
    fork
      forever begin
        @(posedge vif.clk);
        t_edge = $realtime;
      end
      forever begin
        logic h;
        logic e;
        h = vif.dbg_core_halt_req;
        e = vif.dbg_core_ebreak_halt;
        @(vif.dbg_core_halt_req or vif.dbg_core_ebreak_halt);
        if (vif.dbg_core_halt_req !== h) changed("halt request", h, vif.dbg_core_halt_req);
        if (vif.dbg_core_ebreak_halt !== e) begin
          changed("CTRL.EBREAK_HALT", e, vif.dbg_core_ebreak_halt);
        end
      end
    join_none
  endtask

  function string summary();
    return $sformatf({"debug reset crossing: %0d control changes at core clock edges, %0d ",
                      "between edges, %0d in core reset"}, n_edge, n_async, n_in_reset);
  endfunction

endclass
