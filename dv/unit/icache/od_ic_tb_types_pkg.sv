// od_ic_tb_types_pkg: configuration and types of the instruction-cache unit testbench.
// +define+OD_IC_SENSOR selects sensor-hub, otherwise npu-control. Every size is derived here
// from doc/icache.rst (Organization and address split), never read from the design.
package od_ic_tb_types_pkg;

`ifdef OD_IC_SENSOR
  localparam od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_SENSOR_HUB;
  localparam string CfgName = "sensor";
`else
  localparam od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL;
  localparam string CfgName = "npu";
`endif

  localparam int unsigned Ways = 2;
  localparam int unsigned Sets = Cfg.icache_bytes / (Ways * 32);
  localparam int unsigned IdxW = $clog2(Sets);
  localparam int unsigned TagW = 27 - IdxW;
  localparam int unsigned NumLfb = 2;
  localparam int unsigned Outst = Cfg.axim_rd_outstanding;

  typedef bit [31:3] fl_t;  // fetch line address
  typedef bit [31:5] ln_t;  // cache line address
  typedef bit [63:0] data_t;
  typedef bit [TagW-1:0] tag_t;
  typedef bit [IdxW-1:0] set_t;

  // Machine CSRs (doc/icache.rst, Register and CSR map)
  localparam bit [11:0] CSR_ICCTL = 12'h7C8;
  localparam bit [11:0] CSR_ICINVA = 12'h7C9;
  localparam bit [11:0] CSR_ICINVL = 12'h7CA;
  localparam bit [11:0] CSR_ICPF = 12'h7CB;
  localparam bit [11:0] CSR_ICNCB = 12'h7CC;
  localparam bit [11:0] CSR_ICNCM = 12'h7CD;
  localparam bit [31:0] ICCTL_RESET = 32'h34;
  // odicctl fields
  localparam int unsigned CTL_EN = 0;
  localparam int unsigned CTL_PFEN = 1;
  localparam int unsigned CTL_PCHK = 2;
  localparam int unsigned CTL_ALLOC = 4;  // [5:4]
  localparam int unsigned CTL_LOCK = 8;  // [9:8]
  localparam int unsigned CTL_PFBUSY = 16;
  localparam int unsigned CTL_FILLBUSY = 17;

  // Core-local registers (offsets from Cfg.periph_base)
  localparam bit [31:0] REG_ICINFO = 32'h3200;
  localparam bit [31:0] REG_ICPERRCNT = 32'h3204;
  localparam bit [31:0] REG_ICPREC = 32'h3208;
  localparam bit [31:0] REG_ICPRECADDR = 32'h320C;
  localparam bit [31:0] REG_ICINJ = 32'h3210;

  // Event bits of evt_o, in the order of the event table
  localparam int unsigned EVT_HIT = 0;
  localparam int unsigned EVT_MISS = 1;
  localparam int unsigned EVT_MCYC = 2;
  localparam int unsigned EVT_PF = 3;

  // Where the model expects a part of a response to come from
  typedef enum int {
    SRC_HIT,   // the arrays, way .way
    SRC_FILL,  // a fill buffer (a miss of this request, or a live buffer)
    SRC_BYP,   // a bypass single read
    SRC_ANY    // stress mode: not predicted, checked against the memory image
  } src_e;

  typedef struct {
    src_e src;
    int   way;
  } part_t;

  // A fill request the model expects (serial mode), in order
  typedef enum int {
    FK_DEMAND,
    FK_PF,
    FK_EITHER,  // demand miss or next-line prefetch (same address either way)
    FK_SINGLE
  } fkind_e;

  typedef struct {
    fl_t         addr;
    bit          burst;
    fkind_e      kind;
    int unsigned req;  // the prediction (request) it belongs to
    bit          opt;  // a single read of a killed request: withdrawn or taken
  } xfill_t;

  // One accepted request in the scoreboard
  typedef struct {
    fl_t         addr;
    bit          pair;
    int unsigned acc;       // cycle of acceptance
    part_t       part[2];
    int          lat;       // expected response cycle - acc; -1: not checked
    bit          timed;     // lat is a bound to check exactly
  } entry_t;
endpackage
