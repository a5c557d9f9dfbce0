// od_dbg_tb_cfg_pkg: configuration and program encoding of the debug-unit testbench, shared by
// the interfaces, the models and the test classes. The configuration follows the build define
// OD_CFG_SENSOR (sensor-hub) or defaults to npu-control.
package od_dbg_tb_cfg_pkg;

  import od_pkg::*;

`ifdef OD_CFG_SENSOR
  localparam od_cfg_t CFG = OD_CFG_SENSOR_HUB;
`else
  localparam od_cfg_t CFG = OD_CFG_NPU_CONTROL;
`endif

  localparam int unsigned NUM_BP = CFG.num_breakpoints;
  localparam int unsigned NUM_WP = CFG.num_watchpoints;
  localparam int unsigned NUM_WP_P = (NUM_WP > 0) ? NUM_WP : 1;
  localparam int unsigned LB_LINES = CFG.lb_lines;
  localparam int unsigned LB_WAYS = CFG.lb_ways;
  localparam int unsigned LB_SETS = LB_LINES / LB_WAYS;
  localparam int unsigned LB_IDX_W = $clog2(LB_SETS);
  localparam int unsigned LB_IDX_PW = (LB_IDX_W > 0) ? LB_IDX_W : 1;
  localparam int unsigned LB_WAY_W = $clog2(LB_WAYS);
  localparam int unsigned LB_WAY_PW = (LB_WAY_W > 0) ? LB_WAY_W : 1;
  localparam int unsigned ITCM_LINES = CFG.itcm_bytes / 8;
  localparam int unsigned XDTCM_WORDS = CFG.xdtcm_bytes / 4;
  localparam int unsigned YDTCM_WORDS = CFG.ydtcm_bytes / 4;

  // Program window of the core model: one entry per halfword from PROG_BASE
  localparam logic [31:0] PROG_BASE = 32'h0000_1000;
  localparam int unsigned PROG_HW = 512;
  localparam logic [31:0] BOOT_PC = PROG_BASE;

  typedef enum int {
    K_ALU     = 0,  // sequential
    K_JUMP    = 1,  // taken jump, predicted by fetch
    K_LOOPEND = 2,  // last instruction of the hardware loop
    K_LOAD    = 3,  // load of addr, size
    K_STORE   = 4,  // store to addr, size
    K_DUAL    = 5,  // dual load of addr and addr_y (words)
    K_TRAP    = 6,  // traps at W; the handler is at target
    K_BRMISS  = 7   // branch fetched as not taken, taken to target in E1
  } kind_e;

  // One program entry (kind_e in kind)
  typedef struct packed {
    logic [3:0]  kind;
    logic [2:0]  len;     // 2 or 4 bytes
    logic [31:0] target;  // jump, trap handler or branch target
    logic [31:0] addr;    // access address
    logic [31:0] addr_y;  // Y address of the dual load
    logic [1:0]  size;    // access size, log2 bytes
  } prog_t;

  // CSR numbers the core model implements; [11:10] = 11 are read-only
  function automatic bit csr_impl(logic [11:0] n);
    return (n == 12'h300) || (n == 12'h340) || (n == 12'h341) || (n == 12'h7C0) ||
           (n[11:4] == 8'h80) || (n == 12'h8FF) || (n == 12'hF11) || (n == 12'hF14);
  endfunction

  // Value of a CSR of the core model after time zero
  function automatic logic [31:0] csr_init(logic [11:0] n);
    return {20'hC5A00, n} ^ 32'h0F0F_0000;
  endfunction

  // Content of the TCM models after time zero (tcm: 0 ITCM, 1 X DTCM, 2 Y DTCM; i: bank word)
  function automatic logic [63:0] tcm_init_word(int unsigned tcm, int unsigned i);
    logic [31:0] h;
    h = (32'(i) + 32'(tcm) * 32'h0100_0000) * 32'h9E37_79B1;
    return {h ^ 32'hA5A5_0F0F, h};
  endfunction

  // BIU model: addresses with [31:16] = BIU_ERR_HI answer with a bus error
  localparam logic [15:0] BIU_ERR_HI = 16'h9000;

  // Initial content of the BIU model memory (a word of a word address)
  function automatic logic [31:0] biu_init_word(logic [31:0] addr);
    return (addr & 32'hFFFF_FFFC) * 32'h9E37_79B1 ^ 32'h5A5A_5A5A;
  endfunction

endpackage
