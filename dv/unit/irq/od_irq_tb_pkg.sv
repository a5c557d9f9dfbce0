// od_irq_tb_pkg: types and classes of the interrupt-controller testbench (one class per file).
// od_irq_in_t is everything the testbench drives in one cycle, od_irq_out_t everything it
// observes; the reference model maps the first to the second cycle by cycle.
package od_irq_tb_pkg;

  typedef struct {
    bit          rst;           // reset asserted in this cycle
    bit [63:0]   irq;           // external source pins
    bit          req_valid;     // register request
    bit          req_we;
    bit [31:0]   req_addr;
    bit [3:0]    req_be;
    bit [31:0]   req_wdata;
    int unsigned level;         // trap unit: current level
    int unsigned thresh;        // threshold
    bit          msie;          // mie bits
    bit          mtie;
    bit          meie;
    bit          claim;
    int unsigned claim_id;
    bit          complete;
    int unsigned complete_id;
    bit          bus_err;       // BIU write error pulse
    bit [31:0]   bus_err_addr;
    bit [31:0]   ecc_rdata;     // od_tcm_ecc: read data of the addressed ECC register
    bit          ecc_ce;        // ECCSTAT.CEP (input of source N+3)
    bit          ecc_ue;        // ECCSTAT.UEP (input of source N+4)
  } od_irq_in_t;

  typedef struct {
    bit          cand_valid;
    int unsigned cand_id;
    int unsigned cand_prio;
    bit          irq_req;
    bit          msip;
    bit          mtip;
    bit          meip;
    bit          bus_err;
    bit          rsp_valid;
    bit [31:0]   rsp_rdata;
    bit          rsp_err;
    bit          limit_we;      // TCMSTARVE write to the arbiters
    bit [7:0]    limit;         // its value
  } od_irq_out_t;

  `include "od_irq_rng.svh"
  `include "od_irq_cfg.svh"
  `include "od_irq_model.svh"
  `include "od_irq_trap_agent.svh"
  `include "od_irq_stim.svh"
  `include "od_irq_latency.svh"
  `include "od_irq_test.svh"
endpackage
