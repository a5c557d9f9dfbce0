// od_apb_listener: base class of everything that consumes completed APB transfers of the debug
// port (the debug predictor of the reference model, the debug coverage, latency checks). The
// APB monitor calls write_apb() once per completed transfer, in completion order.
virtual class od_apb_listener;
  virtual function void write_apb(od_apb_txn t);
  endfunction
endclass
