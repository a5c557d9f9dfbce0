// od_tcm_tb_types_pkg: the variant under test of the TCM arbitration testbench, chosen at build
// time: OD_TB_ITCM (ITCM with the fetch port), OD_TB_YDTCM, else the X DTCM; OD_TB_SENSOR selects
// the sensor-hub configuration, else npu-control. Geometry comes from od_tcm_pkg.
package od_tcm_tb_types_pkg;
`ifdef OD_TB_SENSOR
  localparam od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_SENSOR_HUB;
`else
  localparam od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL;
`endif
`ifdef OD_TB_ITCM
  localparam od_tcm_pkg::od_tcm_e Tcm = od_tcm_pkg::TCM_ITCM;
  typedef od_tcm_pkg::od_itcm_req_t req_t;
  typedef od_tcm_pkg::od_itcm_rsp_t rsp_t;
`elsif OD_TB_YDTCM
  localparam od_tcm_pkg::od_tcm_e Tcm = od_tcm_pkg::TCM_YDTCM;
  typedef od_tcm_pkg::od_dtcm_req_t req_t;
  typedef od_tcm_pkg::od_dtcm_rsp_t rsp_t;
`else
  localparam od_tcm_pkg::od_tcm_e Tcm = od_tcm_pkg::TCM_XDTCM;
  typedef od_tcm_pkg::od_dtcm_req_t req_t;
  typedef od_tcm_pkg::od_dtcm_rsp_t rsp_t;
`endif
  localparam int unsigned NB       = od_tcm_pkg::TCM_NUM_BANKS;
  localparam int unsigned DW       = od_tcm_pkg::tcm_data_w(Tcm);    // bank word bits
  localparam int unsigned BEW      = DW / 8;                         // byte enables
  localparam int unsigned CW       = od_tcm_pkg::tcm_check_w(Tcm);   // reserved check bits
  localparam int unsigned BankBit  = od_tcm_pkg::tcm_bank_bit(Tcm);
  localparam int unsigned Words    = od_tcm_pkg::tcm_bank_words(Cfg, Tcm);
  localparam int unsigned IdxW     = $clog2(Words);
  localparam logic [31:0] Base     = od_tcm_pkg::tcm_base(Cfg, Tcm);
  localparam bit          IsItcm   = (Tcm == od_tcm_pkg::TCM_ITCM);
  localparam int unsigned SbDepth  = Cfg.sb_entries;
  localparam string       Variant  = IsItcm ? "itcm" : (Tcm == od_tcm_pkg::TCM_YDTCM) ? "ydtcm" :
                                     "xdtcm";

  typedef logic [DW-1:0]      word_t;
  typedef logic [BEW-1:0]     be_t;
  typedef logic [DW+CW-1:0]   ram_word_t;

  // RAM word of a data word with its check bits (the bench's encoder, od_tb_ecc_pkg), and the
  // data bits of a RAM word (doc/tcm.rst, ECC: RAM word layout)
  function automatic ram_word_t ram_encode(word_t d);
    if (IsItcm) return ram_word_t'(od_tb_ecc_pkg::tb_ecc_itcm_word(64'(d)));
    return ram_word_t'(od_tb_ecc_pkg::tb_ecc_dtcm_word(32'(d)));
  endfunction

  function automatic word_t ram_data(ram_word_t w);
    if (IsItcm) return word_t'(od_tb_ecc_pkg::tb_ecc_itcm_data(78'(w)));
    return word_t'(w);
  endfunction

  // Bank and RAM word index of a TCM byte offset
  function automatic int unsigned bank_of(od_tcm_pkg::tcm_addr_t a);
    return 32'(a[BankBit]);
  endfunction

  function automatic int unsigned idx_of(od_tcm_pkg::tcm_addr_t a);
    return 32'(a >> (BankBit + 1)) & (Words - 1);
  endfunction

  function automatic od_tcm_pkg::tcm_addr_t addr_of(int unsigned bank, int unsigned idx,
                                                    int unsigned low);
    return od_tcm_pkg::tcm_addr_t'((idx << (BankBit + 1)) | (bank << BankBit) | low);
  endfunction

  // TCM offset of a fetch line address
  function automatic od_tcm_pkg::tcm_addr_t fetch_offset(od_pkg::line_addr_t la);
    return od_tcm_pkg::tcm_addr_t'({la, 3'b000} - Base);
  endfunction

  function automatic word_t merge(word_t old, be_t be, word_t wdata);
    word_t r;
    r = old;
    for (int i = 0; i < BEW; i++) begin
      if (be[i]) r[8*i+:8] = wdata[8*i+:8];
    end
    return r;
  endfunction
endpackage
