// od_dbg_predictor_apb: the APB side of the debug predictor (od_dbg_predictor). The APB monitor
// calls write_apb() once per completed transfer; this listener hands the transfer to the
// predictor, which is the retire listener of the same checks (a class has one base class).
typedef class od_dbg_predictor;

class od_dbg_predictor_apb extends od_apb_listener;

  od_dbg_predictor pred;

  function new(od_dbg_predictor p);
    pred = p;
  endfunction

  virtual function void write_apb(od_apb_txn t);
    pred.apb_done(t);
  endfunction

endclass
