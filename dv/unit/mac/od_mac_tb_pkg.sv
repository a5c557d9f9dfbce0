// od_mac_tb_pkg: types and classes of the MAC unit testbench (one class per file).
package od_mac_tb_pkg;

  // Operations of the instruction-set page (MAC group op4 0..10, then the accumulator group)
  typedef enum int {
    K_MACD,
    K_MSUD,
    K_MULD,
    K_MACS,
    K_MSUS,
    K_MULS,
    K_MACXS,
    K_MACL,
    K_DOTSS,
    K_DOTUU,
    K_DOTSU,
    K_EXTR,
    K_EXTRH,
    K_EXTRP,
    K_ACCRL,
    K_ACCRH,
    K_ACCWL,
    K_ACCWH,
    K_ACCCLR,
    K_ACCMV,
    K_NONE
  } od_mac_kind_e;

  // Results of one instruction (model)
  typedef struct packed {
    bit [3:0]       we;        // accumulators written (0 when predicated off)
    bit [3:0][39:0] val;       // value per accumulator index
    bit [3:0]       vf;        // V flag per accumulator index
    bit             gpr;       // a GPR result
    bit [31:0]      res;       // the GPR result
    bit             res_v;     // its V flag (the extract saturated)
    bit             po;        // predicated off
    bit             asat_pos;  // events: accumulate saturation at the upper bound
    bit             asat_neg;  // accumulate saturation at the lower bound
    bit             psat;      // fractional -1 x -1 product saturation
    bit             xsat;      // extract saturation
    bit             tie;       // extract discarded exactly one half (rounding tie)
  } od_mac_exp_t;

  // Inputs of one cycle other than the request
  typedef struct packed {
    bit             rst_n;
    bit             test_en;
    bit             e1_adv;
    bit             e2_adv;
    bit             w_adv;
    bit             kill_e1;
    bit             kill_e2;
    bit             commit;
    bit             pred_off;
    bit             csr_re;
    bit [11:0]      csr_raddr;
    bit             csr_we;
    bit [11:0]      csr_waddr;
    bit [31:0]      csr_wdata;
    bit             ss_restore;
    bit [3:0][39:0] ss_acc;
    bit [3:0]       ss_v;
    bit [1:0]       pr_idx;
  } od_mac_ctl_t;

  `include "od_mac_rng.svh"
  `include "od_mac_arith.svh"
  `include "od_mac_kat.svh"
  `include "od_mac_instr.svh"
  `include "od_mac_model.svh"
  `include "od_mac_cfg.svh"
  `include "od_mac_gen.svh"
  `include "od_mac_test.svh"
endpackage
