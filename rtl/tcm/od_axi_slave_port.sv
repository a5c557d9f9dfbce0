// od_axi_slave_port: the AXI slave's requester ports at the two banks of one TCM.
// Function: per bank b, the head of read lane b and the head of write lane b are candidates when
// they address this TCM. One of them is presented on req_o[b]; when both want the bank they
// alternate, one grant each (own_wr_q). A presented request keeps being presented, unchanged,
// until granted: the choice is a function of registers only and changes only after a grant.
// The grant pops the presented lane head. Read data of the bank (rsp_i[b], the cycle after a
// read grant) is passed to read lane b as a 64-bit lane word (a DTCM word in bits 31:0), with
// its uncorrectable-ECC flag; a bank's err without rvalid (the merge of a partial write granted
// to this port in the previous cycle found an uncorrectable word) goes to write lane b.
// Handshakes: req_o[b].valid with gnt_i[b] in the same cycle (od_tcm_arb); gnt_i is late in the
// cycle and only advances registered state (lane FIFO pointers, own_wr_q, B counts).
// Latency: none (combinational from the lane FIFO heads); read data one cycle after the grant.
module od_axi_slave_port
  import od_tcm_pkg::*;
  import od_axi_slave_pkg::*;
#(
    parameter  od_pkg::od_cfg_t     Cfg   = od_pkg::OD_CFG_NPU_CONTROL,
    parameter  od_tcm_pkg::od_tcm_e Tcm   = od_tcm_pkg::TCM_XDTCM,
    parameter  type                 req_t = od_tcm_pkg::od_dtcm_req_t,
    parameter  type                 rsp_t = od_tcm_pkg::od_dtcm_rsp_t,
    localparam int unsigned         NB    = od_tcm_pkg::TCM_NUM_BANKS
) (
    // Clock and reset
    input  logic                clk_i,        // clock
    input  logic                rst_ni,       // asynchronous reset, active low
    // Read lanes (heads of the read request FIFOs)
    input  logic       [NB-1:0] rd_valid_i,   // lane b holds a request
    input  rd_word_t   [NB-1:0] rd_word_i,    // its request
    output logic       [NB-1:0] rd_pop_o,     // granted at this TCM
    output logic       [NB-1:0] rd_rvalid_o,  // read data of lane b from this TCM
    output beat_data_t [NB-1:0] rd_rdata_o,   // the data (zero without rd_rvalid_o)
    output logic       [NB-1:0] rd_rerr_o,    // the data has an uncorrectable ECC word
    // Write lanes (heads of the write word FIFOs)
    input  logic       [NB-1:0] wr_valid_i,   // lane b holds a word
    input  wr_word_t   [NB-1:0] wr_word_i,    // its word
    output logic       [NB-1:0] wr_pop_o,     // granted at this TCM
    output logic       [NB-1:0] wr_err_o,     // the partial word granted last cycle was dropped
    // Slave ports of this TCM's od_tcm_arb
    output req_t       [NB-1:0] req_o,        // request of bank b
    input  logic       [NB-1:0] gnt_i,        // accepted
    input  rsp_t       [NB-1:0] rsp_i         // read data, the cycle after the grant
);

  // -----------------------------------------------------------------------------------------------
  // Geometry and parameter checks
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned DataW = tcm_data_w(Tcm);
  localparam int unsigned BeW = DataW / 8;
  localparam tcm_addr_t OffMask = tcm_addr_t'(tcm_bytes(Cfg, Tcm) - 1);

  if (NB != 2) begin : g_check_nb
    $error("od_axi_slave_port: two banks per TCM");
  end
  if ($bits(req_t) != 2 + TCM_AW + BeW + DataW) begin : g_check_req
    $error("od_axi_slave_port: req_t does not match the bank word width");
  end
  if ($bits(rsp_t) != 1 + DataW + DataW / ECC_DATA_W) begin : g_check_rsp
    $error("od_axi_slave_port: rsp_t does not match the bank word width");
  end
  if (DataW > BEAT_W) begin : g_check_w
    $error("od_axi_slave_port: bank word wider than the AXI beat");
  end

  typedef logic [BeW-1:0] be_t;
  typedef logic [DataW-1:0] data_t;

  // -----------------------------------------------------------------------------------------------
  // Choice per bank: registered lane heads and own_wr_q only
  // -----------------------------------------------------------------------------------------------
  logic [NB-1:0] own_wr_q;  // with both wanting the bank, the write lane is presented
  logic [NB-1:0] own_wr_d;
  logic [NB-1:0] rd_want;
  logic [NB-1:0] wr_want;
  logic [NB-1:0] sel_rd;
  logic [NB-1:0] sel_wr;

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      rd_want[b] = rd_valid_i[b] & (rd_word_i[b].tcm == Tcm);
      wr_want[b] = wr_valid_i[b] & (wr_word_i[b].tcm == Tcm);
      sel_wr[b]  = wr_want[b] & (~rd_want[b] | own_wr_q[b]);
      sel_rd[b]  = rd_want[b] & ~sel_wr[b];
    end
  end

  // After a grant the other lane has the bank next; an ungranted request keeps it.
  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      own_wr_d[b] = own_wr_q[b];
      if (sel_rd[b] || sel_wr[b]) begin
        own_wr_d[b] = gnt_i[b] ? sel_rd[b] : sel_wr[b];
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Bank requests
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      req_o[b]       = '0;
      req_o[b].valid = sel_rd[b] | sel_wr[b];
      req_o[b].we    = sel_wr[b];
      req_o[b].addr  = (sel_wr[b] ? wr_word_i[b].addr : rd_word_i[b].addr) & OffMask;
      if (sel_wr[b]) begin
        req_o[b].be    = be_t'(wr_word_i[b].be);
        req_o[b].wdata = data_t'(wr_word_i[b].data);
      end
    end
  end

  assign rd_pop_o = sel_rd & gnt_i;
  assign wr_pop_o = sel_wr & gnt_i;

  // -----------------------------------------------------------------------------------------------
  // Read data to the lanes
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      rd_rvalid_o[b] = rsp_i[b].rvalid;
      rd_rdata_o[b]  = rsp_i[b].rvalid ? beat_data_t'(rsp_i[b].rdata) : '0;
      rd_rerr_o[b]   = rsp_i[b].rvalid & (rsp_i[b].err != '0);
      wr_err_o[b]    = ~rsp_i[b].rvalid & (rsp_i[b].err != '0);
    end
  end

  // A DTCM word uses the low half of the lane word's data and enables
  logic unused_word;
  assign unused_word = ^{wr_word_i[0].data, wr_word_i[1].data, wr_word_i[0].be, wr_word_i[1].be,
                         wr_word_i[0].tag, wr_word_i[1].tag};

  // -----------------------------------------------------------------------------------------------
  // Registers
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_wr_q <= '0;
    end else begin
      own_wr_q <= own_wr_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam bit IsItcm = (Tcm == TCM_ITCM);
  localparam int unsigned BankBit = tcm_bank_bit(Tcm);

  // disable iff samples the asynchronous reset for the assertions only
  /* verilator lint_off SYNCASYNCNET */
  for (genvar b = 0; b < NB; b++) begin : g_sva_bank
    a_sel_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({sel_rd[b], sel_wr[b]}))
    else $error("od_axi_slave_port: read and write lane both presented at bank %0d", b);

    // The arbiter's rule for slave ports: held, unchanged, until granted
    a_req_hold :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      req_o[b].valid && !gnt_i[b] |=> req_o[b].valid && $stable(
        req_o[b]
    ))
    else $error("od_axi_slave_port: request of bank %0d changed before its grant", b);

    a_req_bank :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      req_o[b].valid |-> req_o[b].addr[BankBit] == 1'(b)
    )
    else $error("od_axi_slave_port: request of lane %0d for the other bank", b);

    a_gnt_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i[b] |-> req_o[b].valid)
    else $error("od_axi_slave_port: grant without a request at bank %0d", b);

    // A partial write is a read-modify-write in the bank; a full one a single write
    if (!IsItcm) begin : g_dtcm_be
      a_wr_be_dtcm :
      assert property (
        @(posedge clk_i) disable iff (!rst_ni)
        sel_wr[b] |-> (wr_word_i[b].be[BEAT_BYTES-1:BeW] == '0) && (wr_word_i[b].be != '0)
      )
      else $error("od_axi_slave_port: DTCM write word with enables outside its word");
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
