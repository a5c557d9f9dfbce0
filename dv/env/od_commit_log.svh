// od_commit_log: writes one line per retired instruction for the comparison with QEMU
// (dv/scripts/qemu_cmp.py):
//   <seq> <pc> <raw> <trap 0/1> <rd or -> <value or -> [<rd2> <value2>]
class od_commit_log extends od_retire_listener;

  int fd;

  function new(string path);
    fd = $fopen(path, "w");
    if (fd == 0) $display("ERROR commit_log: cannot open %s", path);
  endfunction

  virtual function void write(od_retire_txn t);
    string s;
    if (fd == 0) return;
    s = $sformatf("%0d %08h %08h %0d", t.seq, t.rec.pc, t.rec.raw, t.rec.trap);
    if (t.rec.gpr_we && t.rec.gpr_waddr != 5'd0)
      s = {s, $sformatf(" %0d %08h", t.rec.gpr_waddr, t.rec.gpr_wdata)};
    else s = {s, " - -"};
    if (t.rec.gpr2_we && t.rec.gpr2_waddr != 5'd0)
      s = {s, $sformatf(" %0d %08h", t.rec.gpr2_waddr, t.rec.gpr2_wdata)};
    $fdisplay(fd, "%s", s);
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction

endclass
