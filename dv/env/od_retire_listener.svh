// od_retire_listener: base class of everything that consumes retired instructions (scoreboard,
// coverage, end-of-test, commit log). The retire monitor calls write() for every record in
// program order, and group_done() after each cycle's group.
virtual class od_retire_listener;
  pure virtual function void write(od_retire_txn t);
  virtual function void group_done(longint unsigned cycle);
  endfunction
endclass
