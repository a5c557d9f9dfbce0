// od_fpu_tb_pkg: types and classes of the FPU unit testbench (one class per file), and the
// DPI-C reference arithmetic of od_fpu_ref.cc.
package od_fpu_tb_pkg;
  import od_fpu_pkg::*;

  // Reference arithmetic (od_fpu_ref.cc): result and {NV, DZ, OF, UF, NX} of one operation
  import "DPI-C" function void od_fpu_ref_calc(
    input int op,
    input int rm,
    input int unsigned a,
    input int unsigned b,
    input int unsigned c,
    output int unsigned res,
    output int unsigned flags
  );

  // 0 when the host arithmetic is fit to be the reference (see od_fpu_ref.cc)
  import "DPI-C" function int od_fpu_ref_host_check();

  // Inputs of one cycle other than the request
  typedef struct packed {
    bit        rst_n;
    bit        test_en;
    bit        e1_adv;
    bit        e2_adv;
    bit        w_adv;
    bit        kill_e1;
    bit        kill_e2;
    bit        commit;
    bit        csr_re;
    bit [11:0] csr_raddr;
    bit        csr_we;
    bit [11:0] csr_waddr;
    bit [31:0] csr_wdata;
  } od_fpu_ctl_t;

  // Expected outputs of one cycle
  typedef struct packed {
    bit        e1_hold;
    bit        ds_busy;
    bit        ds_done;
    bit        e2_valid;
    bit        e2_gpr;
    bit [31:0] e2_result;
    bit [4:0]  e2_fflags;
    bit        fpr_we;
    bit [4:0]  fpr_waddr;  // compared when fpr_we
    bit [31:0] fpr_wdata;  // compared when fpr_we
    bit [4:0]  fpr_fflags;
    bit        fwd_we;
    bit [4:0]  fwd_idx;    // compared when fwd_we
    bit [31:0] fwd_data;   // compared when fwd_we
    bit        busy;
    bit [2:0]  frm;
    bit [4:0]  fflags;
    bit        csr_hit;
    bit [31:0] csr_rdata;  // compared on a hit
  } od_fpu_exp_t;

  `include "od_fpu_rng.svh"
  `include "od_fpu_instr.svh"
  `include "od_fpu_kat.svh"
  `include "od_fpu_opnd.svh"
  `include "od_fpu_model.svh"
  `include "od_fpu_cfg.svh"
  `include "od_fpu_gen.svh"
  `include "od_fpu_test.svh"
endpackage
