// od_tcm_bank: controller of one TCM bank behind a one-port RAM without write mask.
// Function: reads and full-word writes take one bank cycle. A partial write (not every byte
// enable set) is a read-modify-write: the word is read in the grant cycle, merged in the next
// cycle (MERGE) and written then, unless a read is presented in that cycle; the merged word is
// then held (HOLD) and written in the first cycle without a request. busy_o is set in MERGE and
// HOLD; only reads may be presented while busy, and a read of the held word returns the merged
// word (bypass), so a write is visible to every later read.
// Latency: read data (rsp_o.rvalid, rsp_o.rdata) in the cycle after the read request.
// Handshakes: none; the arbiter presents at most one request per cycle and obeys busy_o.
// The RAM word carries check bits reserved for SECDED (written zero in this release).
// The bank reads only the RAM-index bits of req_i.addr (the bank-select and byte bits are the
// arbiter's): the waiver covers the port list.
/* verilator lint_off UNUSEDSIGNAL */
module od_tcm_bank
  import od_tcm_pkg::*;
#(
    parameter od_pkg::od_cfg_t     Cfg   = od_pkg::OD_CFG_NPU_CONTROL,
    parameter od_tcm_pkg::od_tcm_e Tcm   = od_tcm_pkg::TCM_XDTCM,
    parameter type                 req_t = od_tcm_pkg::od_dtcm_req_t,
    parameter type                 rsp_t = od_tcm_pkg::od_dtcm_rsp_t
) (
    // Clock and reset
    input  logic clk_i,   // clock
    input  logic rst_ni,  // asynchronous reset, active low
    // Request from the arbiter
    input  req_t req_i,   // selected request; the bank-select bit of addr is ignored
    output logic busy_o,  // registered: a merged partial-write word is not written yet
    // Read response
    output rsp_t rsp_o    // rvalid and rdata in the cycle after a read
);
  /* verilator lint_on UNUSEDSIGNAL */

  // -----------------------------------------------------------------------------------------------
  // Geometry and parameter checks
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned DataW = tcm_data_w(Tcm);
  localparam int unsigned BeW = DataW / 8;
  localparam int unsigned CheckW = tcm_check_w(Tcm);
  localparam int unsigned RamW = DataW + CheckW;
  localparam int unsigned Depth = tcm_bank_words(Cfg, Tcm);
  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned IdxLsb = tcm_bank_bit(Tcm) + 1;
  localparam int unsigned ReqW = 2 + TCM_AW + BeW + DataW;
  localparam int unsigned RspW = 1 + DataW;
  localparam int unsigned ReqBits = $bits(req_t);
  localparam int unsigned RspBits = $bits(rsp_t);

  if (!od_pkg::is_pow2(tcm_bytes(Cfg, Tcm))) begin : g_check_size
    $error("od_tcm_bank: TCM size must be a power of two");
  end
  if (Depth < 2) begin : g_check_depth
    $error("od_tcm_bank: a bank needs at least two words");
  end
  if (IdxLsb + IdxW > TCM_AW) begin : g_check_aw
    $error("od_tcm_bank: TCM larger than the request offset field");
  end
  if (ReqBits != ReqW) begin : g_check_req
    $error("od_tcm_bank: req_t does not match the bank word width");
  end
  if (RspBits != RspW) begin : g_check_rsp
    $error("od_tcm_bank: rsp_t does not match the bank word width");
  end

  // -----------------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    BANK_IDLE  = 2'd0,  // no partial write pending
    BANK_MERGE = 2'd1,  // RAM output holds the word of a partial write: merge and write
    BANK_HOLD  = 2'd2   // merged word held in hold_q, written when no request is presented
  } bank_state_e;

  bank_state_e             state_q;
  bank_state_e             state_d;
  logic        [ IdxW-1:0] wr_idx_q;  // word of the pending partial write
  logic        [  BeW-1:0] wr_be_q;  // its byte enables
  logic        [DataW-1:0] wr_data_q;  // its data
  logic        [DataW-1:0] hold_q;  // merged word in HOLD
  logic                    rvalid_q;  // a read was done in the previous cycle
  logic                    bypass_q;  // that read addressed the pending word

  // -----------------------------------------------------------------------------------------------
  // Request decode
  // -----------------------------------------------------------------------------------------------
  logic        [ IdxW-1:0] req_idx;
  logic                    req_rd;  // read
  logic                    req_full_wr;  // write of the whole word
  logic                    req_part_wr;  // partial write: read now, merge next cycle
  logic                    busy;
  logic                    pend_wr;  // the pending merged word is written this cycle

  assign req_idx     = req_i.addr[IdxLsb+:IdxW];
  assign req_rd      = req_i.valid & ~req_i.we;
  assign req_full_wr = req_i.valid & req_i.we & (&req_i.be);
  assign req_part_wr = req_i.valid & req_i.we & ~(&req_i.be);
  assign busy        = (state_q != BANK_IDLE);
  assign pend_wr     = busy & ~req_i.valid;
  assign busy_o      = busy;

  // -----------------------------------------------------------------------------------------------
  // Merge: enabled bytes from the write, the others from the RAM word
  // -----------------------------------------------------------------------------------------------
  // The check bits of the RAM word are not read in this release.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ RamW-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DataW-1:0] merge_word;  // RAM word with the pending bytes merged (valid in MERGE)
  logic [DataW-1:0] pend_word;  // word written by the pending write

  always_comb begin
    for (int unsigned k = 0; k < BeW; k++) begin
      merge_word[8*k+:8] = wr_be_q[k] ? wr_data_q[8*k+:8] : ram_rdata[8*k+:8];
    end
  end

  assign pend_word = (state_q == BANK_MERGE) ? merge_word : hold_q;

  // -----------------------------------------------------------------------------------------------
  // Next state
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    case (state_q)
      BANK_IDLE: begin
        if (req_part_wr) begin
          state_d = BANK_MERGE;
        end
      end
      BANK_MERGE: begin
        state_d = req_i.valid ? BANK_HOLD : BANK_IDLE;
      end
      BANK_HOLD: begin
        if (!req_i.valid) begin
          state_d = BANK_IDLE;
        end
      end
      default: begin
        state_d = BANK_IDLE;
      end
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // RAM port
  // -----------------------------------------------------------------------------------------------
  logic            ram_req;
  logic            ram_we;
  logic [IdxW-1:0] ram_addr;
  logic [RamW-1:0] ram_wdata;

  // A request always wins the port; the pending write uses the first cycle without one.
  assign ram_req   = req_i.valid | pend_wr;
  assign ram_we    = pend_wr | req_full_wr;
  assign ram_addr  = pend_wr ? wr_idx_q : req_idx;
  assign ram_wdata = {CheckW'(0), (pend_wr ? pend_word : req_i.wdata)};

  od_ram_1p #(
      .Depth(Depth),
      .Width(RamW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // -----------------------------------------------------------------------------------------------
  // Registers
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= BANK_IDLE;
      rvalid_q <= 1'b0;
      bypass_q <= 1'b0;
    end else begin
      state_q  <= state_d;
      rvalid_q <= req_rd;
      bypass_q <= req_rd & busy & (req_idx == wr_idx_q);
    end
  end

  // Pending write: captured when a partial write is accepted
  always_ff @(posedge clk_i) begin
    if (req_part_wr && !busy) begin
      wr_idx_q  <= req_idx;
      wr_be_q   <= req_i.be;
      wr_data_q <= req_i.wdata;
    end
  end

  // The merged word is captured in MERGE (used when a read delays the write, and by the bypass).
  always_ff @(posedge clk_i) begin
    if (state_q == BANK_MERGE) begin
      hold_q <= merge_word;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Read response
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    rsp_o        = '0;
    rsp_o.rvalid = rvalid_q;
    rsp_o.rdata  = bypass_q ? hold_q : ram_rdata[DataW-1:0];
  end


  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Only reads may be presented while a merged word waits for its write.
  a_busy_read_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy && req_i.valid |-> !req_i.we)
  else $error("od_tcm_bank: write presented while a partial write is pending");

  // The offset lies inside the TCM region.
  a_addr_range :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    req_i.valid |-> (32'(req_i.addr) < tcm_bytes(
      Cfg, Tcm
  )))
  else $error("od_tcm_bank: offset beyond the TCM size");

  // A partial write leaves the bank busy in the next cycle.
  a_part_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_part_wr |=> busy)
  else $error("od_tcm_bank: partial write did not enter MERGE");

  // Control inputs are known.
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      req_i.valid
  ) && (!req_i.valid || !$isunknown(
      {req_i.we, req_i.addr, req_i.be}
  )))
  else $error("od_tcm_bank: unknown request control");
`endif

endmodule
