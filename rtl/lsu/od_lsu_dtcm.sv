// od_lsu_dtcm: DTCM request and response path of the load-store unit (X and Y DTCM core ports).
// Function: in E1, a load's lower word (address lo) is read at bank lo[2] and, for a 32-bit load,
// its upper word (address hi, the upper-halfword address) at bank hi[2] when that is the other
// bank, in the same cycle; both banks of a DTCM are then held. When hi lies in another word of
// the same bank (a modulo wrap), E1 reads the lower word only and sec_o tells od_lsu to register
// a second read with E2. In E2 that read is presented from the E2 registers in the first cycle in
// which the core grants of every DTCM that needs one are set (the X and Y second reads of a dual
// load go together); sec_wait_o holds E2 until then and sec_data_o marks the cycle its data
// returns. The raw lower and upper words of each DTCM are selected by the E2 bank bits.
// Latency: E1 reads return in the first E2 cycle; a second read adds one cycle when granted at
// once. Handshakes: a read is presented only with core_gnt (the arbiter asserts it); the E1 reads
// are off while sec_wait_o holds E2 (od_lsu's issue condition), so the second read has the port.
// The grants, sec_wait_o and the bank selects of the responses are registered state. The rvalid
// bits of the responses are read by the assertions only: the waiver covers the port list.
/* verilator lint_off UNUSEDSIGNAL */
module od_lsu_dtcm
  import od_pkg::*;
  import od_tcm_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg             = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             dtcm_core_req_t = od_tcm_pkg::od_dtcm_core_req_t,
    parameter type             dtcm_core_rsp_t = od_tcm_pkg::od_dtcm_core_rsp_t
) (
    input  logic           clk_i,             // clock
    input  logic           rst_ni,            // asynchronous reset, active low
    // E1 reads (od_lsu: issue condition and region; od_agu: addresses)
    input  logic           x_rd_i,            // read the X DTCM this cycle
    input  logic           y_rd_i,            // read the Y DTCM this cycle
    input  logic           x_ld32_i,          // the X DTCM access is a 32-bit load
    input  logic           y_ld32_i,          // the Y DTCM access is a 32-bit load
    input  tcm_addr_t      x_lo_i,            // X DTCM offset of the access address
    input  tcm_addr_t      x_hi_i,            // ... of its upper-halfword address
    input  tcm_addr_t      y_lo_i,            // Y DTCM offset of the access address
    input  tcm_addr_t      y_hi_i,            // ... of its upper-halfword address
    output logic           x_sec_o,           // the X upper word needs a second read
    output logic           y_sec_o,           // the Y upper word needs a second read
    // E2 record (E2 registers of od_lsu)
    input  logic           e2_sec_x_i,        // the E2 load needs the X second read
    input  logic           e2_sec_y_i,        // ... the Y second read
    input  logic           e2_chg_i,          // E2 takes another instruction or empties
    input  tcm_addr_t      e2_x_lo_i,         // X DTCM offsets of the E2 load
    input  tcm_addr_t      e2_x_hi_i,
    input  tcm_addr_t      e2_y_lo_i,         // Y DTCM offsets of the E2 load
    input  tcm_addr_t      e2_y_hi_i,
    output logic           sec_wait_o,        // E2 waits for its second read (registered state)
    output logic           sec_data_o,        // the second read's data is on the ports
    output word_t          x_lo_o,            // X DTCM lower word of this cycle
    output word_t          x_hi_o,            // X DTCM upper word
    output word_t          y_lo_o,            // Y DTCM lower word
    output word_t          y_hi_o,            // Y DTCM upper word
    // X DTCM core port (u_xdtcm_arb)
    output dtcm_core_req_t xdtcm_core_req_o,  // one read per bank
    input  logic           xdtcm_core_gnt_i,  // core grant (registered state)
    input  dtcm_core_rsp_t xdtcm_core_rsp_i,  // read data per bank, the cycle after
    // Y DTCM core port (u_ydtcm_arb)
    output dtcm_core_req_t ydtcm_core_req_o,
    input  logic           ydtcm_core_gnt_i,
    input  dtcm_core_rsp_t ydtcm_core_rsp_i
);
  /* verilator lint_on UNUSEDSIGNAL */

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned NB = TCM_NUM_BANKS;
  localparam int unsigned BankBit = tcm_bank_bit(TCM_XDTCM);

  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_lsu_dtcm: illegal configuration");
  end
  if (NB != 2) begin : g_check_nb
    $error("od_lsu_dtcm: two banks per DTCM");
  end
  if ($bits(dtcm_core_req_t) != NB * $bits(od_dtcm_req_t)) begin : g_check_req
    $error("od_lsu_dtcm: dtcm_core_req_t must hold one od_dtcm_req_t per bank");
  end

  // Same bank, different word: the two words need two reads of one bank
  function automatic logic same_bank_other_word(tcm_addr_t lo, tcm_addr_t hi);
    return (lo[BankBit] == hi[BankBit]) && (lo[TCM_AW-1:BankBit+1] != hi[TCM_AW-1:BankBit+1]);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Second read state: sec_done_q once the second read is granted, sec_data_q in its data cycle
  // -----------------------------------------------------------------------------------------------
  logic sec_need;  // the E2 load needs a second read
  logic sec_done_q;
  logic sec_data_q;
  logic sec_go;  // present the second read(s) this cycle

  assign sec_need = e2_sec_x_i | e2_sec_y_i;
  assign sec_wait_o = sec_need & ~sec_done_q;
  assign sec_go = sec_wait_o & (~e2_sec_x_i | xdtcm_core_gnt_i) & (~e2_sec_y_i | ydtcm_core_gnt_i);
  assign sec_data_o = sec_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_done_q <= 1'b0;
      sec_data_q <= 1'b0;
    end else if (e2_chg_i) begin
      sec_done_q <= 1'b0;
      sec_data_q <= 1'b0;
    end else begin
      if (sec_go) begin
        sec_done_q <= 1'b1;
      end
      sec_data_q <= sec_go;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Core requests. Bank b reads the lower word when lo selects it, else the upper word of a
  // 32-bit load when hi selects it; the address is a 2:1 multiplexer on the AGU's bit 2, and the
  // second read (E2 registers) enters through a multiplexer whose select is registered state.
  // -----------------------------------------------------------------------------------------------
  function automatic dtcm_core_req_t bank_reqs(logic rd, logic ld32, tcm_addr_t lo, tcm_addr_t hi);
    dtcm_core_req_t r;
    r = '0;
    for (int unsigned b = 0; b < NB; b++) begin
      r[b].valid = rd & ((lo[BankBit] == 1'(b)) | (ld32 & (hi[BankBit] == 1'(b))));
      r[b].addr  = (lo[BankBit] == 1'(b)) ? lo : hi;
    end
    return r;
  endfunction

  function automatic dtcm_core_req_t sec_reqs(logic go, tcm_addr_t hi);
    dtcm_core_req_t r;
    r = '0;
    for (int unsigned b = 0; b < NB; b++) begin
      r[b].valid = go & (hi[BankBit] == 1'(b));
      r[b].addr  = hi;
    end
    return r;
  endfunction

  assign x_sec_o = x_ld32_i & same_bank_other_word(x_lo_i, x_hi_i);
  assign y_sec_o = y_ld32_i & same_bank_other_word(y_lo_i, y_hi_i);

  assign xdtcm_core_req_o = sec_wait_o ? sec_reqs(
      sec_go & e2_sec_x_i, e2_x_hi_i
  ) : bank_reqs(
      x_rd_i, x_ld32_i, x_lo_i, x_hi_i
  );
  assign ydtcm_core_req_o = sec_wait_o ? sec_reqs(
      sec_go & e2_sec_y_i, e2_y_hi_i
  ) : bank_reqs(
      y_rd_i, y_ld32_i, y_lo_i, y_hi_i
  );

  // -----------------------------------------------------------------------------------------------
  // Read data: the bank of each E2 address (for a sub-word load lo and hi are equal)
  // -----------------------------------------------------------------------------------------------
  assign x_lo_o = xdtcm_core_rsp_i[e2_x_lo_i[BankBit]].rdata;
  assign x_hi_o = xdtcm_core_rsp_i[e2_x_hi_i[BankBit]].rdata;
  assign y_lo_o = ydtcm_core_rsp_i[e2_y_lo_i[BankBit]].rdata;
  assign y_hi_o = ydtcm_core_rsp_i[e2_y_hi_i[BankBit]].rdata;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar b = 0; b < NB; b++) begin : g_sva_bank
    // A core read is presented only with the grant (the DTCM arbiters never refuse one).
    a_x_gnt :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      xdtcm_core_req_o[b].valid |-> xdtcm_core_gnt_i
    )
    else $error("od_lsu_dtcm: X DTCM read without the core grant");

    a_y_gnt :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      ydtcm_core_req_o[b].valid |-> ydtcm_core_gnt_i
    )
    else $error("od_lsu_dtcm: Y DTCM read without the core grant");

    // Request b reads bank b.
    a_x_bank :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      xdtcm_core_req_o[b].valid |-> (xdtcm_core_req_o[b].addr[BankBit] == 1'(b))
    )
    else $error("od_lsu_dtcm: X DTCM request %0d for the other bank", b);

    a_y_bank :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      ydtcm_core_req_o[b].valid |-> (ydtcm_core_req_o[b].addr[BankBit] == 1'(b))
    )
    else $error("od_lsu_dtcm: Y DTCM request %0d for the other bank", b);

    // Every read returns its data in the next cycle.
    a_x_rvalid :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      xdtcm_core_req_o[b].valid |=> xdtcm_core_rsp_i[b].rvalid
    )
    else $error("od_lsu_dtcm: X DTCM bank %0d read data missing", b);

    a_y_rvalid :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      ydtcm_core_req_o[b].valid |=> ydtcm_core_rsp_i[b].rvalid
    )
    else $error("od_lsu_dtcm: Y DTCM bank %0d read data missing", b);
  end

  // No E1 read is issued while a second read is pending (od_lsu holds E1 with sec_wait_o).
  a_sec_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sec_wait_o |-> !x_rd_i && !y_rd_i)
  else $error("od_lsu_dtcm: E1 read while a second read is pending");

  // A second read is needed only after a wrap: never for the word-aligned or linear load.
  a_sec_wrap :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    x_rd_i && x_sec_o |-> (x_hi_i != x_lo_i + tcm_addr_t'(2))
  )
  else $error("od_lsu_dtcm: second read for a load without a wrap");
`endif

endmodule
