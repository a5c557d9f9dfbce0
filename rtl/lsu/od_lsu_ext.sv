// od_lsu_ext: data-side ITCM load and AXI load path (BIU load port) of the load-store unit.
// Function: an ITCM load in E2 is requested from the E2 registers on the ITCM core port and holds
// E2 until the cycle after the grant; its word is selected from the line by address bit 2. An
// AXI load decides in its first E2 cycle whether an older AXI store overlaps it (od_lsu's
// overlap term) and raises the BIU request at the end of that cycle when none does and the PMP
// allows it; the request is held until the BIU grant and E2 waits for the response (word
// selected from the beat by address bit 2, bus error reported).
// Latency: ITCM one E2 hold cycle when granted at once; AXI L + 4 cycles in E2 for a slave
// latency L. Handshakes: the ITCM request and the BIU request come from registers (the fetch
// grant and the BIU stay functions of registered state); a BIU request is never withdrawn (it is
// raised only when no flush can discard the load). Only the line and beat data, the grants and
// the response valid and error are used: the waiver covers the port list.
/* verilator lint_off UNUSEDSIGNAL */
module od_lsu_ext
  import od_pkg::*;
  import od_tcm_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg          = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             itcm_req_t   = od_tcm_pkg::od_itcm_req_t,
    parameter type             itcm_rsp_t   = od_tcm_pkg::od_itcm_rsp_t,
    parameter type             biu_ld_req_t = od_biu_pkg::od_biu_ld_req_t,
    parameter type             biu_ld_rsp_t = od_biu_pkg::od_biu_ld_rsp_t
) (
    input  logic              clk_i,            // clock
    input  logic              rst_ni,           // asynchronous reset, active low
    // E2 record (od_lsu)
    input  logic              e2_itcm_i,        // E2 holds an ITCM load that accesses memory
    input  logic              e2_axi_i,         // E2 holds an AXI load that accesses memory
    input  word_t             e2_addr_i,        // its address
    input  logic        [1:0] e2_size_i,        // its size
    input  logic              e2_done_i,        // its result is captured
    input  logic              e2_chg_i,         // E2 takes another instruction or empties
    input  logic              kill_e2_i,        // discard E2
    input  logic              ax_overlap_i,     // an older AXI store writes a byte of the load
    input  logic              deny_i,           // the PMP denies the load
    input  logic              deny_q_i,         // the PMP denial registered inside E2
    // Status
    output logic              itcm_wait_o,      // the ITCM read is not yet granted
    output logic              itcm_gnt_o,       // the ITCM read was granted (data now or held)
    output logic              ax_wait_o,        // E2 waits for the AXI response
    output logic              ax_rsp_o,         // the AXI response is on biu_ld_rsp_i
    output logic              ax_err_o,         // ... and it is an error
    output word_t             itcm_word_o,      // the ITCM word of the load
    output word_t             axi_word_o,       // the AXI word of the load
    // ITCM data side (u_itcm_arb core port)
    output itcm_req_t         itcm_core_req_o,  // read from E2 registers
    input  logic              itcm_core_gnt_i,  // accepted
    input  itcm_rsp_t         itcm_core_rsp_i,  // line the cycle after the grant
    // BIU load port
    output biu_ld_req_t       biu_ld_req_o,     // AXI load from E2 registers
    input  logic              biu_ld_gnt_i,     // the BIU takes the load
    input  biu_ld_rsp_t       biu_ld_rsp_i      // load beat or bus error
);
  /* verilator lint_on UNUSEDSIGNAL */

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_lsu_ext: illegal configuration");
  end

  localparam int unsigned LineW = ITCM_W;
  localparam int unsigned LineLsb = 3;  // byte offset bits of a 64-bit line or beat

  // -----------------------------------------------------------------------------------------------
  // Data-side ITCM load: requested from E2 registers, holds E2 until the cycle after the grant
  // -----------------------------------------------------------------------------------------------
  logic itcm_gnt_q;  // data-side ITCM read granted in the previous cycle or earlier

  assign itcm_wait_o = e2_itcm_i & ~itcm_gnt_q & ~e2_done_i;
  assign itcm_gnt_o  = itcm_gnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itcm_gnt_q <= 1'b0;
    end else if (e2_chg_i) begin
      itcm_gnt_q <= 1'b0;
    end else if (itcm_wait_o && itcm_core_gnt_i) begin
      itcm_gnt_q <= 1'b1;
    end
  end

  always_comb begin
    itcm_core_req_o = '0;
    itcm_core_req_o.valid = itcm_wait_o;
    itcm_core_req_o.addr  = tcm_addr_t'({e2_addr_i[XLEN-1:LineLsb], 3'b000}) &
                            tcm_addr_t'(Cfg.itcm_bytes - 1);
  end

  assign itcm_word_o = e2_addr_i[2] ? itcm_core_rsp_i.rdata[LineW-1:32] :
                                      itcm_core_rsp_i.rdata[31:0];

  // -----------------------------------------------------------------------------------------------
  // AXI load: requested from E2 registers through the BIU, holds E2 until its response
  // -----------------------------------------------------------------------------------------------
  // The request is raised from the second E2 cycle on. In the first cycle an older instruction
  // may still be in W and trap, and its flush would discard the load; after that cycle W holds a
  // bubble (E2 is held), so the read is never speculative. The first cycle decides the overlap
  // with older AXI stores: the store in W (it enters the buffer at the end of that cycle), the
  // buffer entries and the writes the BIU has in flight. An older store can only move on from
  // there (buffer, BIU, answered) and no store can enter while E2 is held, so a registered "no
  // overlap" stays true, and an overlapping load waits until the store's B response.
  logic ax_req_q;  // the request is presented to the BIU
  logic ax_sent_q;  // the BIU took it; its response is awaited
  logic ax_raise;  // raise the request at the end of this cycle

  assign ax_rsp_o = ax_sent_q & biu_ld_rsp_i.valid;
  assign ax_err_o = ax_rsp_o & biu_ld_rsp_i.err;
  // A load the PMP denies is never raised; its hold ends with the registered denial, so the hold
  // stays a function of registers (one hold cycle, then the fault leaves E2).
  assign ax_raise   = e2_axi_i & ~ax_req_q & ~ax_sent_q & ~e2_done_i & ~ax_overlap_i &
                      ~kill_e2_i & ~deny_i;
  assign ax_wait_o = e2_axi_i & ~e2_done_i & ~ax_rsp_o & ~deny_q_i;
  assign axi_word_o = e2_addr_i[2] ? biu_ld_rsp_i.data[63:32] : biu_ld_rsp_i.data[31:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ax_req_q  <= 1'b0;
      ax_sent_q <= 1'b0;
    end else if (e2_chg_i) begin
      ax_req_q  <= 1'b0;
      ax_sent_q <= 1'b0;
    end else begin
      if (ax_req_q && biu_ld_gnt_i) begin
        ax_req_q  <= 1'b0;
        ax_sent_q <= 1'b1;
      end else if (ax_raise) begin
        ax_req_q <= 1'b1;
      end
      if (ax_rsp_o) begin
        ax_sent_q <= 1'b0;
      end
    end
  end

  always_comb begin
    biu_ld_req_o       = '0;
    biu_ld_req_o.valid = ax_req_q;
    biu_ld_req_o.addr  = e2_addr_i;
    biu_ld_req_o.size  = e2_size_i;
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The ITCM line arrives the cycle after the grant.
  a_itcm_data :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    itcm_wait_o && itcm_core_gnt_i && !kill_e2_i |=> itcm_core_rsp_i.rvalid
  )
  else $error("od_lsu_ext: ITCM line missing after the grant");

  // A data-side ITCM request stays until granted unless its instruction is discarded.
  a_itcm_stable :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    itcm_wait_o && !itcm_core_gnt_i && !kill_e2_i |=> itcm_wait_o
  )
  else $error("od_lsu_ext: data-side ITCM request withdrawn");

  // An AXI load is requested only when no flush can discard it (see the AXI load section), so
  // the request is never withdrawn and every response belongs to the load waiting in E2.
  a_axi_no_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ax_req_q || ax_sent_q) |-> !kill_e2_i)
  else $error("od_lsu_ext: AXI load discarded after its request");

  a_axi_rsp_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) biu_ld_rsp_i.valid |-> ax_sent_q)
  else $error("od_lsu_ext: BIU load response without a waiting load");

  // Only AXI loads use the BIU read port, and never one the PMP denies.
  a_axi_req_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ax_req_q |-> e2_axi_i && !deny_i)
  else $error("od_lsu_ext: BIU load request for an access that is not an allowed AXI load");
`endif

endmodule
