// od_lb_tb_types_pkg: configuration and types of the loop-buffer unit testbench.
// The shipped configuration is chosen at build time: +define+OD_LB_SENSOR selects sensor-hub,
// otherwise npu-control. Sizes are derived here the way the loop-buffer page derives them, so
// the model and the stimulus never read a constant from the design.
package od_lb_tb_types_pkg;

`ifdef OD_LB_SENSOR
  localparam od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_SENSOR_HUB;
  localparam string CfgName = "sensor";
`else
  localparam od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL;
  localparam string CfgName = "npu";
`endif

  localparam int unsigned NumLookup = 7;  // F1 candidates, as od_fetch connects them
  localparam int unsigned Lines = Cfg.lb_lines;
  localparam int unsigned Ways = Cfg.lb_ways;
  localparam int unsigned Sets = Lines / Ways;
  localparam int unsigned IdxW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned IdxPW = (IdxW > 0) ? IdxW : 1;
  localparam int unsigned WayPW = (WayW > 0) ? WayW : 1;
  localparam int unsigned ItcmW = $clog2(Cfg.itcm_bytes);
  localparam int unsigned TagW = ItcmW - 3 - IdxW;
  localparam int unsigned ItcmLines = Cfg.itcm_bytes / 8;

  typedef bit [31:3] line_t;  // fetch line address
  typedef bit [31:1] parcel_t;  // halfword address (loop start, last parcel)
  typedef bit [63:0] data_t;

  // Every input of od_loop_buffer for one cycle
  typedef struct packed {
    bit                           rst_n;
    bit                           test_en;
    line_t [NumLookup-1:0]        cand;
    bit [NumLookup-1:0]           sel;
    line_t                        line;
    bit                           fire;
    bit                           kill;
    bit                           fault;
    data_t                        wdata;
    bit [1:0]                     arm;
    parcel_t [1:0]                start;
    parcel_t [1:0]                last;
    bit                           lock_mode;
    bit                           unlock_all;
    bit                           inval_all;
    bit                           dbg_req;
    bit [IdxPW-1:0]               dbg_set;
    bit [WayPW-1:0]               dbg_way;
    bit                           cm_valid;  // commit of a line (slot 0; slot 1 tied off)
    line_t                        cm_line;
  } od_lb_in_t;

  // Expected outputs of one cycle. The debug fields are only compared when dbg_have (a response
  // was registered since reset); line and data only when dbg_known as well (the line was
  // allocated since reset, so its tag and data are defined).
  typedef struct packed {
    bit    lk_hit;
    bit    evt_hit;
    bit    f2_hit;
    data_t f2_rdata;
    bit    dbg_valid;
    bit    dbg_have;
    bit    dbg_known;
    line_t dbg_line;
    bit    dbg_v;
    bit    dbg_e;
    bit    dbg_l;
    data_t dbg_data;
  } od_lb_exp_t;

  // Decisions of the F2 stage in one cycle (the loop-buffer page, "F2 decisions")
  typedef struct packed {
    int unsigned s2;
    bit          in2;
    bit          hold;
    bit          use_;
    bit          miss;
    bit [31:0]   repl;
    bit [31:0]   inv;
    int unsigned victim;
    bit          alloc;
  } od_lb_f2_t;

  // Result of the F1 lookup of one address
  typedef struct packed {
    bit          hit;
    int unsigned way;
    bit          bypass;     // hit through the line being allocated
    bit          masked;     // a valid tag match on the way the allocation overwrites
    bit          alias_tag;  // not an ITCM line, but set and tag match a valid line
    int unsigned nmatch;    // valid tag nmatch after the victim mask (at most one)
  } od_lb_look_t;

  // One fetch of a program path (program mode)
  typedef enum bit [2:0] {
    K_PLAIN,      // straight code
    K_NEST,       // body line of a hardware-loop nest
    K_WLOCK,      // while-loop body, the pass run with lock mode on
    K_WRERUN,     // while-loop body, a later pass
    K_WOTHER      // code run between the locked pass and the reruns
  } od_lb_kind_e;

  // Control write applied before a line is fetched (bits of one odlbctl write)
  typedef bit [3:0] od_lb_ctl_t;
  localparam od_lb_ctl_t CTL_NONE = 4'b0000;
  localparam od_lb_ctl_t CTL_INVAL = 4'b0001;  // invalidate all
  localparam od_lb_ctl_t CTL_UNLOCK = 4'b0010;  // unlock all
  localparam od_lb_ctl_t CTL_LOCK_OFF = 4'b0100;  // lock mode written with 0
  localparam od_lb_ctl_t CTL_LOCK_ON = 4'b1100;  // lock mode written with 1
  localparam int unsigned CTL_B_INVAL = 0;
  localparam int unsigned CTL_B_UNLOCK = 1;
  localparam int unsigned CTL_B_LOCKSET = 2;
  localparam int unsigned CTL_B_LOCKVAL = 3;

  typedef struct packed {
    line_t           line;
    bit [1:0]        arm;    // hwl_arm_i while this line is in F2
    parcel_t [1:0]   start;
    parcel_t [1:0]   last;
    od_lb_kind_e     kind;
    od_lb_ctl_t      ctl;    // applied before this line is fetched
    bit [31:0]       seg;    // nest or while-segment number
    bit [15:0]       pass;   // pass of the loop this line belongs to (1 = first)
    bit [15:0]       npass;  // passes of that loop
  } od_lb_item_t;

  // One cycle of a directed sequence: its inputs and the values the loop-buffer page states for
  // it, worked out by hand (checked in addition to the model)
  typedef struct packed {
    od_lb_in_t  in;
    bit         chk_hit;   // lk_hit_o must be exp_hit
    bit         exp_hit;
    bit         chk_f2;    // f2_hit_o must be exp_f2
    bit         exp_f2;
    bit         chk_rsp;   // the debug response of this cycle
    bit         exp_v;
    bit         exp_e;
    bit         exp_l;
    line_t      exp_line;
    bit [7:0]   scen;      // scenario number, for messages
  } od_lb_step_t;

endpackage
