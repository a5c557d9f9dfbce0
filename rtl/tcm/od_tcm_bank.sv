// od_tcm_bank: controller of one TCM bank behind a one-port RAM without write mask.
// Function: reads and full-word writes take one bank cycle. A partial write (not every byte
// enable set) is a read-modify-write: the word is read in the grant cycle and merged in the
// next cycle (merge), where it is written at once if no request is presented, else kept in a
// write-back buffer of HoldN words that are written in later cycles without a request. Reads
// of a buffered word return it (bypass); a full write of a buffered word drops it; a partial
// write of a buffered word merges into it. busy_o (registered) is set while a merged word is
// not yet in the RAM (merge or buffer); the arbiter keeps the words held at most HoldN.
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
    output logic busy_o,  // registered: a merged word is not yet written to the RAM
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
  localparam int unsigned HoldN = 2;  // merged words the bank can keep unwritten
  localparam int unsigned CntW = $clog2(HoldN + 2);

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
  if ((HoldN < 1) || (HoldN > 4)) begin : g_check_hold
    $error("od_tcm_bank: the write-back buffer holds 1 to 4 words");
  end

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [DataW-1:0] word_t;
  typedef logic [HoldN-1:0] hold_sel_t;

  // -----------------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------------
  // Merge: a partial write read its word last cycle; the RAM output is that word.
  logic                  merge_q;
  idx_t                  mrg_idx_q;  // its word
  logic      [  BeW-1:0] mrg_be_q;  // its byte enables
  word_t                 mrg_data_q;  // its data
  // Write-back buffer: merged words not yet written to the RAM
  hold_sel_t             hv_q;  // valid
  idx_t      [HoldN-1:0] hidx_q;
  word_t     [HoldN-1:0] hdata_q;
  // Read response
  logic                  rvalid_q;  // a read was done in the previous cycle
  logic                  byp_q;  // that read returns a buffer word
  hold_sel_t             byp_sel_q;  // ... this one (one-hot)

  // -----------------------------------------------------------------------------------------------
  // Request decode
  // -----------------------------------------------------------------------------------------------
  idx_t                  req_idx;
  logic                  req_rd;  // read
  logic                  req_full_wr;  // write of the whole word
  logic                  req_part_wr;  // partial write: read now, merge next cycle

  assign req_idx     = req_i.addr[IdxLsb+:IdxW];
  assign req_rd      = req_i.valid & ~req_i.we;
  assign req_full_wr = req_i.valid & req_i.we & (&req_i.be);
  assign req_part_wr = req_i.valid & req_i.we & ~(&req_i.be);

  // Occupancy: buffer words plus the merge in progress, from registers
  logic [CntW-1:0] occ;

  always_comb begin
    occ = CntW'(merge_q);
    for (int unsigned k = 0; k < HoldN; k++) begin
      occ = occ + CntW'(hv_q[k]);
    end
  end

  assign busy_o = (occ != '0);

  // -----------------------------------------------------------------------------------------------
  // Merge: enabled bytes from the write, the others from the buffered word or the RAM word
  // -----------------------------------------------------------------------------------------------
  // The check bits of the RAM word are not read in this release.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [RamW-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  hold_sel_t            mrg_hit;  // buffer word of the merging write (at most one)
  word_t                mrg_base;  // word the partial write applies to
  word_t                merge_word;

  always_comb begin
    mrg_base = ram_rdata[DataW-1:0];
    for (int unsigned k = 0; k < HoldN; k++) begin
      mrg_hit[k] = hv_q[k] & (hidx_q[k] == mrg_idx_q);
      if (mrg_hit[k]) begin
        mrg_base = hdata_q[k];
      end
    end
    for (int unsigned k = 0; k < BeW; k++) begin
      merge_word[8*k+:8] = mrg_be_q[k] ? mrg_data_q[8*k+:8] : mrg_base[8*k+:8];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Where the merged word goes, and which buffer word is written back
  // -----------------------------------------------------------------------------------------------
  // With a request in the merge cycle the RAM port is taken: the merged word updates its buffer
  // word, or takes a free one (the arbiter keeps the merge and the buffer at most HoldN words,
  // so one is free). Without a request it is written now. A full write of the same word in the
  // merge cycle replaces it. A cycle with neither a request nor a merge writes back the lowest
  // buffer word.
  logic      mrg_drop;  // a full write of the merging word: the merged word is stale
  logic      mrg_wr;  // the merged word is written to the RAM now
  logic      mrg_keep;  // the merged word stays in the buffer
  hold_sel_t free_sel;  // lowest free buffer word (one-hot)
  hold_sel_t put_sel;  // buffer word that takes the merged word
  hold_sel_t wb_sel;  // buffer word written back now (one-hot)
  logic      wb_wr;  // a buffer word is written back now

  assign mrg_drop = merge_q & req_full_wr & (req_idx == mrg_idx_q);
  assign mrg_wr   = merge_q & ~req_i.valid;
  assign mrg_keep = merge_q & req_i.valid & ~mrg_drop;
  assign wb_wr    = ~merge_q & ~req_i.valid & (|hv_q);

  // Lowest set bit of v, one-hot (0 when v is 0)
  function automatic hold_sel_t lowest_one(hold_sel_t v);
    return v & (~v + hold_sel_t'(1));
  endfunction

  assign free_sel = lowest_one(~hv_q);
  assign wb_sel   = lowest_one(hv_q);
  assign put_sel  = (|mrg_hit) ? mrg_hit : free_sel;

  word_t wb_data;
  idx_t  wb_idx;

  always_comb begin
    wb_data = '0;
    wb_idx  = '0;
    for (int unsigned k = 0; k < HoldN; k++) begin
      if (wb_sel[k]) begin
        wb_data = hdata_q[k];
        wb_idx  = hidx_q[k];
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Buffer next state
  // -----------------------------------------------------------------------------------------------
  // Per word: taken by the kept merged word; dropped when written back, when the merged word
  // of the same index is written directly, or when a full write replaces it.
  hold_sel_t hv_d;
  hold_sel_t h_load;  // buffer word takes the merged word

  always_comb begin
    for (int unsigned k = 0; k < HoldN; k++) begin
      h_load[k] = mrg_keep & put_sel[k];
      hv_d[k]   = hv_q[k];
      if (wb_wr && wb_sel[k]) begin
        hv_d[k] = 1'b0;
      end
      if ((mrg_wr || mrg_drop) && mrg_hit[k]) begin
        hv_d[k] = 1'b0;
      end
      if (req_full_wr && hv_q[k] && (hidx_q[k] == req_idx)) begin
        hv_d[k] = 1'b0;
      end
      if (h_load[k]) begin
        hv_d[k] = 1'b1;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // RAM port
  // -----------------------------------------------------------------------------------------------
  logic             ram_req;
  logic             ram_we;
  idx_t             ram_addr;
  logic  [RamW-1:0] ram_wdata;
  word_t            ram_wword;

  // A request always wins the port; the merge and the buffer use cycles without one.
  assign ram_req   = req_i.valid | mrg_wr | wb_wr;
  assign ram_we    = mrg_wr | wb_wr | req_full_wr;
  assign ram_addr  = mrg_wr ? mrg_idx_q : (wb_wr ? wb_idx : req_idx);
  assign ram_wword = mrg_wr ? merge_word : (wb_wr ? wb_data : req_i.wdata);
  assign ram_wdata = {CheckW'(0), ram_wword};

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
  // Read bypass: a read of a word in the buffer, or of the word merging in this cycle (which is
  // in the buffer from the next cycle, since the read takes the RAM port), returns that word
  // -----------------------------------------------------------------------------------------------
  hold_sel_t rd_hit;

  always_comb begin
    for (int unsigned k = 0; k < HoldN; k++) begin
      rd_hit[k] = (hv_q[k] & (hidx_q[k] == req_idx) & ~(merge_q & (mrg_idx_q == req_idx))) |
                  (merge_q & (mrg_idx_q == req_idx) & put_sel[k]);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Registers
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q  <= 1'b0;
      hv_q     <= '0;
      rvalid_q <= 1'b0;
      byp_q    <= 1'b0;
    end else begin
      merge_q  <= req_part_wr;
      hv_q     <= hv_d;
      rvalid_q <= req_rd;
      byp_q    <= req_rd & (|rd_hit);
    end
  end

  // Partial write in merge: captured when the bank accepts it
  always_ff @(posedge clk_i) begin
    if (req_part_wr) begin
      mrg_idx_q  <= req_idx;
      mrg_be_q   <= req_i.be;
      mrg_data_q <= req_i.wdata;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_rd) begin
      byp_sel_q <= rd_hit;
    end
  end

  for (genvar k = 0; k < HoldN; k++) begin : g_hold
    always_ff @(posedge clk_i) begin
      if (h_load[k]) begin
        hidx_q[k]  <= mrg_idx_q;
        hdata_q[k] <= merge_word;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Read response
  // -----------------------------------------------------------------------------------------------
  word_t byp_word;

  always_comb begin
    byp_word = '0;
    for (int unsigned k = 0; k < HoldN; k++) begin
      if (byp_sel_q[k]) begin
        byp_word = hdata_q[k];
      end
    end
    rsp_o        = '0;
    rsp_o.rvalid = rvalid_q;
    rsp_o.rdata  = byp_q ? byp_word : ram_rdata[DataW-1:0];
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // No partial write is presented while the buffer has no room for its merged word.
  a_full_no_part :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (occ >= CntW'(HoldN)) |-> !req_part_wr)
  else $error("od_tcm_bank: partial write presented with the write-back buffer full");

  // A merged word that stays finds a buffer word.
  a_keep_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mrg_keep |-> $onehot(put_sel))
  else $error("od_tcm_bank: merged word without a free buffer word");

  // Every index is buffered at most once.
  for (genvar i = 0; i < HoldN; i++) begin : g_sva_uniq
    for (genvar j = i + 1; j < HoldN; j++) begin : g_pair
      a_hold_unique :
      assert property (
        @(posedge clk_i) disable iff (!rst_ni)
        !(hv_q[i] && hv_q[j] && (hidx_q[i] == hidx_q[j]))
      )
      else $error("od_tcm_bank: one word buffered twice");
    end
  end

  // A read returns at most one buffer word.
  a_bypass_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_hit))
  else $error("od_tcm_bank: read of a word buffered twice");

  // The offset lies inside the TCM region.
  a_addr_range :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    req_i.valid |-> (32'(req_i.addr) < tcm_bytes(
      Cfg, Tcm
  )))
  else $error("od_tcm_bank: offset beyond the TCM size");

  // A partial write enters the merge in the next cycle.
  a_part_merge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_part_wr |=> merge_q)
  else $error("od_tcm_bank: partial write did not enter the merge");

  // Control inputs are known.
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      req_i.valid
  ) && (!req_i.valid || !$isunknown(
      {req_i.we, req_i.addr, req_i.be}
  )))
  else $error("od_tcm_bank: unknown request control");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
