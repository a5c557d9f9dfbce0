// od_axi_bank_probe: observation of the Y DTCM bank arbiter (od_tb_if y_* signals, the ports of
// od_tcm_arb in doc/tcm.rst), sampled on the agents' strobe every cycle, for two purposes:
//   * the starvation bound: the number of cycles each AXI-slave request of a bank is presented
//     up to and including its grant (the wait). Doc/tcm.rst: at the reset limit L = 10 a
//     request is served at the latest in its eleventh cycle, partial writes included; a request
//     during whose wait a forced cycle finds its bank busy with a merged partial-write word not
//     yet written is in the "partial-write case". The maxima are kept per class and per window;
//   * the corner case of a dual load hitting a bank in the cycle its modulo pointer wraps, with
//     an AXI-slave request to the same bank: given the modulo buffer (base, length, step) of the
//     Y pointer, a core request whose address is the last before a wrap is a wrap cycle; counted
//     when the slave requests the same bank in that cycle, when it requests the other bank, and
//     when the forced cycle held the wrapping dual load (forced cycle, then the core presents
//     the wrapping address).
class od_axi_bank_probe;

  virtual od_tb_if vif;
  od_tb_cfg        cfg;
  bit              in_req[2];
  int unsigned     wait_n[2];
  bit              busy_forced[2];    // the partial-write case happened during this wait
  // starvation figures since clear()
  int unsigned     max_wait;          // requests without the partial-write case
  int unsigned     max_wait_pw;       // requests with it
  longint unsigned n_req;
  longint unsigned n_req_pw;
  longint unsigned n_forced;
  // modulo-wrap corner
  bit              mod_on;
  bit [31:0]       mod_base;          // byte offset in Y DTCM
  int unsigned     mod_len;
  int              mod_step;
  bit              prev_force;
  longint unsigned n_wrap;
  longint unsigned n_wrap_same;       // slave request to the wrapping access's bank
  longint unsigned n_wrap_other;      // slave request to the other bank only
  longint unsigned n_wrap_forced;     // the forced cycle held the wrapping dual load

  function new(virtual od_tb_if v, od_tb_cfg c);
    vif = v;
    cfg = c;
    mod_on = 1'b0;
    prev_force = 1'b0;
    for (int b = 0; b < 2; b++) begin
      in_req[b] = 1'b0;
      wait_n[b] = 0;
      busy_forced[b] = 1'b0;
    end
    clear();
  endfunction

  function void clear();
    max_wait = 0;
    max_wait_pw = 0;
    n_req = 0;
    n_req_pw = 0;
    n_forced = 0;
    n_wrap = 0;
    n_wrap_same = 0;
    n_wrap_other = 0;
    n_wrap_forced = 0;
  endfunction

  function void set_modulo(bit [31:0] base_off, int unsigned len, int step);
    mod_on = 1'b1;
    mod_base = base_off;
    mod_len = len;
    mod_step = step;
  endfunction

  // The core's access at offset a is the last before its pointer wraps
  function bit wraps(bit [31:0] a);
    longint n;
    n = longint'(a) + longint'(mod_step);
    if (mod_step >= 0) return n >= longint'(mod_base) + longint'(mod_len);
    return n < longint'(mod_base);
  endfunction

  function void sample();
    logic [1:0] sreq;
    bit [31:0]  core_addr;
    if (vif.rst_n !== 1'b1) begin
      for (int b = 0; b < 2; b++) in_req[b] = 1'b0;
      prev_force = 1'b0;
      return;
    end
    core_addr = vif.y_core_addr;
    sreq = vif.y_slv_valid;
    if (vif.y_force) n_forced++;
    for (int b = 0; b < 2; b++) begin
      if (sreq[b]) begin
        if (!in_req[b]) begin
          in_req[b] = 1'b1;
          wait_n[b] = 0;
          busy_forced[b] = 1'b0;
        end
        wait_n[b]++;
        if (vif.y_force && vif.y_busy[b]) busy_forced[b] = 1'b1;
        if (vif.y_slv_gnt[b]) begin
          if (busy_forced[b]) begin
            n_req_pw++;
            if (wait_n[b] > max_wait_pw) max_wait_pw = wait_n[b];
          end else begin
            n_req++;
            if (wait_n[b] > max_wait) max_wait = wait_n[b];
          end
          in_req[b] = 1'b0;
        end
      end else begin
        in_req[b] = 1'b0;
      end
    end
    if (mod_on && vif.y_core_valid && vif.y_core_gnt && wraps(core_addr)) begin
      int unsigned cb;
      cb = 32'(core_addr[2]);
      n_wrap++;
      if (sreq[cb]) n_wrap_same++;
      else if (sreq[1 - cb]) n_wrap_other++;
      if (prev_force) n_wrap_forced++;
    end
    prev_force = vif.y_force;
  endfunction

  task run();
    forever begin
      @(posedge vif.smp);
      sample();
    end
  endtask

  function string summary();
    return $sformatf({"Y bank probe: %0d slave requests, longest wait %0d cycles; %0d in the ",
                      "partial-write case, longest %0d; %0d forced cycles; wraps %0d (slave on ",
                      "the same bank %0d, on the other %0d, forced cycle before %0d)"}, n_req,
                     max_wait, n_req_pw, max_wait_pw, n_forced, n_wrap, n_wrap_same,
                     n_wrap_other, n_wrap_forced);
  endfunction

endclass
