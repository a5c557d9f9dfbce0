// od_mac_pkg: types and helpers of the MAC unit (doc/mac.rst).
// Function: the E1 request struct od_mac_req_t that od_core presents to od_mac, the operation
// encoding, the E1/E2 record registered inside od_mac, carry-save compressor functions and the
// request builder mac_req_from_instr(). No logic.
// Arithmetic width: every MAC sum is exact in MAC_SUM_W = ACC_W + 1 = 41 bits (|acc| <= 2^39,
// |product sum| <= 2^32), so carry-save rows are built modulo 2^41.
package od_mac_pkg;

  import od_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned MAC_SUM_W = ACC_W + 1;  // exact accumulate width
  localparam int unsigned MAC_LANES = 2;  // accumulate lanes (E2 adders, W values, read ports)
  localparam int unsigned MAC_MUL_LANES = 4;  // 16 x 16 multiplier lanes of E1
  localparam int unsigned MAC_LANE_W = 16;  // lane width
  localparam int unsigned MAC_BYTE_W = 8;  // byte lane width (dot products)
  localparam int unsigned MAC_SH_W = 5;  // extract shift field

  typedef logic [MAC_SUM_W-1:0] mac_sum_t;

  // A value in carry-save form: value = sum + carry (modulo 2^MAC_SUM_W)
  typedef struct packed {
    mac_sum_t sum;
    mac_sum_t carry;
  } od_mac_cs_t;

  // ---------------------------------------------------------------------------------------------
  // Operation encoding: MAC group {0, op4}; extracts {100, f2}; accumulator moves {11, sub[2:0]}
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [4:0] {
    MOP_MACD   = 5'h00,
    MOP_MSUD   = 5'h01,
    MOP_MULD   = 5'h02,
    MOP_MACS   = 5'h03,
    MOP_MSUS   = 5'h04,
    MOP_MULS   = 5'h05,
    MOP_MACXS  = 5'h06,
    MOP_MACL   = 5'h07,
    MOP_DOTSS  = 5'h08,
    MOP_DOTUU  = 5'h09,
    MOP_DOTSU  = 5'h0A,
    MOP_CMAC   = 5'h0B,  // CMAC, CMACJ: acc_d = {p, c}
    MOP_CMSU   = 5'h0C,  // CMSU, CMSUJ
    MOP_CMUL   = 5'h0D,  // CMUL, CMULJ
    MOP_EXTR   = 5'h10,
    MOP_EXTRH  = 5'h11,
    MOP_EXTRP  = 5'h12,
    MOP_ACCRL  = 5'h18,
    MOP_ACCRH  = 5'h19,
    MOP_ACCWL  = 5'h1A,
    MOP_ACCWH  = 5'h1B,
    MOP_ACCCLR = 5'h1C,
    MOP_ACCMV  = 5'h1D
  } od_mac_op_e;

  // Extract rounding (instruction bits [18:17]); 11 is reserved and never presented
  typedef enum logic [1:0] {
    MRND_TRUNC = 2'b00,
    MRND_TWOS  = 2'b01,
    MRND_CONV  = 2'b10
  } od_mac_rnd_e;

  // ---------------------------------------------------------------------------------------------
  // E1 request (od_core to od_mac), presented while the instruction is in E1
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;  // slot 1 in E1 holds a MAC-class instruction
    od_mac_op_e          op;     // operation
    logic                frac;   // fractional (Q15) products
    acc_idx_t            acc_d;  // destination accumulator [8:7] (complex MAC: {p, c})
    acc_idx_t            acc_s;  // source accumulator [16:15]
    logic [MAC_SH_W-1:0] sh;     // extract shift [24:20]
    logic [1:0]          rnd;    // extract rounding [18:17]
    logic                sat;    // extract saturation [19]
    word_t               rs1;    // x[rs1] after forwarding
    word_t               rs2;    // x[rs2] after forwarding
  } od_mac_req_t;

  // ---------------------------------------------------------------------------------------------
  // E1/E2 record (internal to od_mac): everything E2 needs, decoded in E1
  // ---------------------------------------------------------------------------------------------
  // Accumulator operand of the E2 add
  typedef enum logic [1:0] {
    OPND_ZERO = 2'd0,  // MULD, MULS, CMUL, ACCWL, ACCCLR
    OPND_FULL = 2'd1,  // MAC, ACCMV
    OPND_LOW  = 2'd2   // ACCWH: {8'b0, acc[31:0]}
  } od_mac_opnd_e;

  // GPR result of the E2 instruction
  typedef enum logic [2:0] {
    RES_NONE  = 3'd0,
    RES_EXTR  = 3'd1,
    RES_EXTRH = 3'd2,
    RES_EXTRP = 3'd3,
    RES_ACCRL = 3'd4,
    RES_ACCRH = 3'd5
  } od_mac_res_e;

  typedef struct packed {
    od_mac_cs_t [MAC_LANES-1:0] rows;  // per lane: the value added to the accumulator operand
    logic [MAC_LANES-1:0]       vpre;  // per lane: a product used by the lane saturated
    od_mac_opnd_e               opnd;  // accumulator operand mode (both lanes)
    acc_idx_t                   src;   // read index of port 0 (port 1 reads src | 1)
    acc_idx_t                   dst;   // write index of lane 0 (lane 1 writes dst | 1)
    logic [MAC_LANES-1:0]       we;    // lane writes an accumulator
    od_mac_res_e                res;   // GPR result kind
    logic [MAC_SH_W-1:0]        sh;    // extract shift
    logic [1:0]                 rnd;   // extract rounding
    logic                       sat;   // extract saturation
  } od_mac_e2_t;

  // ---------------------------------------------------------------------------------------------
  // Carry-save compressors on whole rows (modulo 2^MAC_SUM_W)
  // ---------------------------------------------------------------------------------------------
  function automatic od_mac_cs_t csa3(mac_sum_t a, mac_sum_t b, mac_sum_t c);
    od_mac_cs_t r;
    r.sum   = a ^ b ^ c;
    r.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return r;
  endfunction

  // 4:2 compressor of two carry-save pairs (two 3:2 levels)
  function automatic od_mac_cs_t csa42(od_mac_cs_t x, od_mac_cs_t y);
    od_mac_cs_t t;
    t = csa3(x.sum, x.carry, y.sum);
    return csa3(t.sum, t.carry, y.carry);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Request builder: fields of a 32-bit MAC-class instruction (custom-3, f3 = 110 or 111) and the
  // forwarded operands. Legality is checked by decode.
  // ---------------------------------------------------------------------------------------------
  // The builder takes the whole instruction word and uses its MAC fields only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic od_mac_req_t mac_req_from_instr(logic valid, logic [31:0] instr, word_t rs1,
                                                     word_t rs2);
    od_mac_req_t r;
    logic        mac_group;
    mac_group = (instr[14:12] == od_isa_pkg::C3_MAC);
    r.valid   = valid;
    if (mac_group) begin
      r.op = od_mac_op_e'({1'b0, instr[25], instr[11:9]});
    end else if (instr[26:25] != od_isa_pkg::ACC_MOV) begin
      r.op = od_mac_op_e'({3'b100, instr[26:25]});
    end else begin
      r.op = od_mac_op_e'({2'b11, instr[22:20]});
    end
    r.frac  = mac_group & instr[26];
    r.acc_d = instr[8:7];
    r.acc_s = instr[16:15];
    r.sh    = instr[24:20];
    r.rnd   = instr[18:17];
    r.sat   = instr[19];
    r.rs1   = rs1;
    r.rs2   = rs2;
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
