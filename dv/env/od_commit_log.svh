// od_commit_log: writes one line per retired instruction for the comparisons with QEMU and Spike
// (dv/scripts/qemu_cmp.py, dv/scripts/spike_cmp.py):
//   <seq> <pc> <raw> <trap 0/1> <rd or -> <value or -> [<rd2> <value2>] [f<fd> <value>]
//   [fcsr <value>] [xs<csr> <value> ...]
// f<fd> is the FPR write. xs<csr> is an extension-state write (loop setup, ARWR of m, b, l,
// LBCTL; csr the register's CSR number in hex): QEMU has no such state, so a user-level
// program compared with it must have none. fcsr is the whole fcsr ({frm, fflags}) after the
// instruction, given for every instruction that changes it or may change it: an FPU
// instruction (fflags_we, with the accrued fflags it reports) and a CSR write of fflags, frm or
// fcsr (the value read back).
// The log keeps fcsr from these records alone; it starts at 0 as both sides reset it.
class od_commit_log extends od_retire_listener;

  localparam logic [11:0] CSR_FFLAGS = 12'h001;
  localparam logic [11:0] CSR_FRM = 12'h002;
  localparam logic [11:0] CSR_FCSR = 12'h003;

  int         fd;
  logic [4:0] fflags;
  logic [2:0] frm;

  function new(string path);
    fd = $fopen(path, "w");
    fflags = '0;
    frm = '0;
    if (fd == 0) $display("ERROR commit_log: cannot open %s", path);
  endfunction

  virtual function void write(od_retire_txn t);
    string s;
    bit    fcsr_given;
    if (fd == 0) return;
    s = $sformatf("%0d %08h %08h %0d", t.seq, t.rec.pc, t.rec.raw, t.rec.trap);
    if (t.rec.gpr_we && t.rec.gpr_waddr != 5'd0)
      s = {s, $sformatf(" %0d %08h", t.rec.gpr_waddr, t.rec.gpr_wdata)};
    else s = {s, " - -"};
    if (t.rec.gpr2_we && t.rec.gpr2_waddr != 5'd0)
      s = {s, $sformatf(" %0d %08h", t.rec.gpr2_waddr, t.rec.gpr2_wdata)};
    if (t.rec.fpr_we) s = {s, $sformatf(" f%0d %08h", t.rec.fpr_waddr, t.rec.fpr_wdata)};
    fcsr_given = 1'b0;
    if (!t.rec.trap && t.rec.fflags_we) begin
      fflags = t.rec.fflags_wdata;
      fcsr_given = 1'b1;
    end
    if (!t.rec.trap && t.rec.csr_we) begin
      case (t.rec.csr_addr)
        CSR_FFLAGS: begin
          fflags = t.rec.csr_wdata[4:0];
          fcsr_given = 1'b1;
        end
        CSR_FRM: begin
          frm = t.rec.csr_wdata[2:0];
          fcsr_given = 1'b1;
        end
        CSR_FCSR: begin
          fflags = t.rec.csr_wdata[4:0];
          frm = t.rec.csr_wdata[7:5];
          fcsr_given = 1'b1;
        end
        default: ;
      endcase
    end
    if (fcsr_given) s = {s, $sformatf(" fcsr %02h", {frm, fflags})};
    for (int i = 0; i < od_pkg::NUM_XS_WR; i++) begin
      if (t.rec.xs_we[i]) s = {s, $sformatf(" xs%03h %08h", t.rec.xs_idx[i], t.rec.xs_wdata[i])};
    end
    $fdisplay(fd, "%s", s);
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction

endclass
