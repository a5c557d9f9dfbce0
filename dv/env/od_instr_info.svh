// od_instr_info: decodes a retired instruction (raw bits, RVC or not) into the attributes the
// coverage model and the commit log need: instruction class, GPRs read and written, memory
// width, address-register mode and predicate kind. Written from doc/isa.rst and the RISC-V
// base encodings; it classifies, it does not check legality (the scoreboard does that through
// the reference model).
class od_instr_info;

  typedef enum int {
    IC_ALU, IC_MUL, IC_DIV, IC_LOAD, IC_STORE, IC_BRANCH, IC_JAL, IC_JALR, IC_CSR, IC_SYSTEM,
    IC_FENCE, IC_SIMD, IC_CMP, IC_FLOG, IC_BRF, IC_LPSETUP, IC_ARCTL, IC_LBCTL, IC_ARLOAD,
    IC_ARSTORE, IC_DLOAD, IC_MAC, IC_ACC, IC_FP, IC_FPMEM, IC_OTHER
  } iclass_e;

  typedef enum int {PK_NONE, PK_STATIC, PK_DYNAMIC} pred_kind_e;

  typedef enum int {SLOT_ANY, SLOT_0, SLOT_1} slot_req_e;

  bit [31:0]  raw;
  bit         rvc;
  iclass_e    iclass;
  bit         rs1_used;
  bit         rs2_used;
  bit [4:0]   rs1;
  bit [4:0]   rs2;
  bit         rd_used;
  bit [4:0]   rd;
  bit         serializing;
  bit [4:0]   pred;       // extension predicate field
  pred_kind_e pred_kind;
  int         amode;      // AR addressing mode, -1 when none
  int         ar;         // address register of an AR access, -1 when none
  int         ar_y;       // second address register of the dual load
  bit [11:0]  csr;        // CSR number of a CSR access

  function new(bit [31:0] raw_i, bit rvc_i);
    raw = raw_i;
    rvc = rvc_i;
    iclass = IC_OTHER;
    amode = -1;
    ar = -1;
    ar_y = -1;
    pred_kind = PK_NONE;
    if (rvc) decode_rvc(raw[15:0]);
    else decode32(raw);
  endfunction

  // Slot the class needs (doc/isa.rst, instruction classes and slots)
  function slot_req_e slot_req();
    case (iclass)
      IC_ALU, IC_SIMD, IC_CMP, IC_FLOG: return SLOT_ANY;
      IC_MUL, IC_DIV, IC_MAC, IC_ACC, IC_FP: return SLOT_1;
      default: return SLOT_0;
    endcase
  endfunction

  function string class_name();
    return iclass.name();
  endfunction

  function bit is_mem();
    return iclass inside {IC_LOAD, IC_STORE, IC_ARLOAD, IC_ARSTORE, IC_DLOAD, IC_FPMEM};
  endfunction

  function bit is_long_latency();
    // producers whose result is available from the end of E2 (one interlock cycle when the
    // consumer is in the very next bundle)
    return iclass inside {IC_LOAD, IC_ARLOAD, IC_DLOAD, IC_MUL, IC_ACC} ||
           (iclass == IC_ARCTL && raw[26:25] == 2'b01);
  endfunction

  local function void set_rs1(bit [4:0] r);
    rs1_used = 1'b1;
    rs1 = r;
  endfunction
  local function void set_rs2(bit [4:0] r);
    rs2_used = 1'b1;
    rs2 = r;
  endfunction
  local function void set_rd(bit [4:0] r);
    rd_used = (r != 5'd0);
    rd = r;
  endfunction

  local function void set_pred();
    pred = raw[31:27];
    if (pred == 5'd0) pred_kind = PK_NONE;
    else if (pred[4]) pred_kind = PK_STATIC;
    else pred_kind = PK_DYNAMIC;
  endfunction

  local function void decode32(bit [31:0] i);
    bit [6:0] opc;
    bit [2:0] f3;
    opc = i[6:0];
    f3 = i[14:12];
    case (opc)
      7'b0110111, 7'b0010111: begin
        iclass = IC_ALU;
        set_rd(i[11:7]);
      end
      7'b0010011: begin
        iclass = IC_ALU;
        set_rd(i[11:7]);
        set_rs1(i[19:15]);
      end
      7'b0110011: begin
        iclass = (i[25] == 1'b1) ? ((f3[2]) ? IC_DIV : IC_MUL) : IC_ALU;
        set_rd(i[11:7]);
        set_rs1(i[19:15]);
        set_rs2(i[24:20]);
      end
      7'b0000011: begin
        iclass = IC_LOAD;
        set_rd(i[11:7]);
        set_rs1(i[19:15]);
      end
      7'b0100011: begin
        iclass = IC_STORE;
        set_rs1(i[19:15]);
        set_rs2(i[24:20]);
      end
      7'b0000111, 7'b0100111: begin
        iclass = IC_FPMEM;
        set_rs1(i[19:15]);
      end
      7'b1100011: begin
        iclass = IC_BRANCH;
        set_rs1(i[19:15]);
        set_rs2(i[24:20]);
      end
      7'b1101111: begin
        iclass = IC_JAL;
        set_rd(i[11:7]);
      end
      7'b1100111: begin
        iclass = IC_JALR;
        set_rd(i[11:7]);
        set_rs1(i[19:15]);
      end
      7'b0001111: begin
        iclass = IC_FENCE;
        serializing = 1'b1;
      end
      7'b1110011: begin
        serializing = 1'b1;
        if (f3 == 3'b000) iclass = IC_SYSTEM;
        else begin
          iclass = IC_CSR;
          csr = i[31:20];
          set_rd(i[11:7]);
          if (!f3[2]) set_rs1(i[19:15]);
        end
      end
      7'b1010011: begin
        iclass = IC_FP;
        // GPR source: FCVT.S.W(U), FMV.W.X; GPR destination: compares, FCLASS, FMV.X.W,
        // FCVT.W(U).S
        if (i[31:27] inside {5'b11010, 5'b11110}) set_rs1(i[19:15]);
        if (i[31:27] inside {5'b10100, 5'b11000, 5'b11100}) set_rd(i[11:7]);
      end
      7'b1000011, 7'b1000111, 7'b1001011, 7'b1001111: iclass = IC_FP;
      7'b0001011: begin
        iclass = IC_SIMD;
        set_rd(i[11:7]);
        set_rs1(i[19:15]);
        if (f3 <= 3'b100) set_rs2(i[24:20]);
        set_pred();
      end
      7'b0101011: begin
        iclass = IC_DLOAD;
        set_rd(i[11:7]);
        ar = int'(i[14:12]);
        ar_y = int'(i[17:15]);
        set_rs2(5'd0);
        rs2_used = 1'b0;
        set_pred();
      end
      7'b1011011: begin
        amode = int'({i[25], i[19:18]});
        ar = int'(i[17:15]);
        if (f3 inside {3'b011, 3'b110, 3'b111}) begin
          iclass = IC_ARSTORE;
          set_rs2(i[24:20]);
          if (amode == 4) set_rs1(i[11:7]);
          set_pred();
        end else begin
          iclass = IC_ARLOAD;
          set_rd(i[11:7]);
          if (amode == 4) set_rs1(i[24:20]);
          set_pred();
        end
      end
      7'b1111011: decode_custom3(i);
      default: iclass = IC_OTHER;
    endcase
  endfunction

  local function void decode_custom3(bit [31:0] i);
    case (i[14:12])
      3'b000: begin
        iclass = IC_CMP;
        set_rs1(i[19:15]);
        if (!i[26]) set_rs2(i[24:20]);
        set_pred();
      end
      3'b001: begin
        iclass = IC_FLOG;
        set_pred();
      end
      3'b010: begin
        iclass = IC_BRF;
        // the predicate register rt is read for dynamic conditions
        if (i[31:27] != 5'd0 && !i[31]) set_rs1(i[11:7]);
        set_pred();
      end
      3'b011, 3'b100: begin
        iclass = IC_LPSETUP;
        serializing = 1'b1;
        if (i[14:12] == 3'b011) set_rs1(i[19:15]);
        set_pred();
      end
      3'b101: begin
        case (i[26:25])
          2'b00: begin
            iclass = IC_ARCTL;
            set_rs1(i[19:15]);
            ar = int'(i[9:7]);
          end
          2'b01: begin
            iclass = IC_ARCTL;
            set_rd(i[11:7]);
            ar = int'(i[17:15]);
          end
          2'b10: begin
            iclass = IC_ARCTL;
            ar = int'(i[9:7]);
          end
          default: begin
            iclass = IC_LBCTL;
            serializing = 1'b1;
          end
        endcase
        set_pred();
      end
      3'b110: begin
        iclass = IC_MAC;
        set_rs1(i[19:15]);
        set_rs2(i[24:20]);
        set_pred();
      end
      default: begin
        iclass = IC_ACC;
        if (i[26:25] != 2'b11 || i[24:20] <= 5'd1) set_rd(i[11:7]);
        else if (i[24:20] inside {5'd2, 5'd3}) set_rs1(i[19:15]);
        set_pred();
      end
    endcase
  endfunction

  local function void decode_rvc(bit [15:0] c);
    bit [4:0] rdp;
    bit [4:0] rs2p;
    rdp = {2'b01, c[4:2]};
    rs2p = {2'b01, c[4:2]};
    case ({c[1:0], c[15:13]})
      5'b00_000: begin  // c.addi4spn
        iclass = IC_ALU;
        set_rd(rdp);
        set_rs1(5'd2);
      end
      5'b00_010: begin  // c.lw
        iclass = IC_LOAD;
        set_rd(rdp);
        set_rs1({2'b01, c[9:7]});
      end
      5'b00_011, 5'b00_111: begin  // c.flw, c.fsw
        iclass = IC_FPMEM;
        set_rs1({2'b01, c[9:7]});
      end
      5'b10_011, 5'b10_111: begin  // c.flwsp, c.fswsp
        iclass = IC_FPMEM;
        set_rs1(5'd2);
      end
      5'b00_110: begin  // c.sw
        iclass = IC_STORE;
        set_rs1({2'b01, c[9:7]});
        set_rs2(rs2p);
      end
      5'b01_000: begin  // c.addi, c.nop
        iclass = IC_ALU;
        set_rd(c[11:7]);
        set_rs1(c[11:7]);
      end
      5'b01_001: begin  // c.jal
        iclass = IC_JAL;
        set_rd(5'd1);
      end
      5'b01_010: begin  // c.li
        iclass = IC_ALU;
        set_rd(c[11:7]);
      end
      5'b01_011: begin  // c.addi16sp, c.lui
        iclass = IC_ALU;
        set_rd(c[11:7]);
        if (c[11:7] == 5'd2) set_rs1(5'd2);
      end
      5'b01_100: begin  // c.srli, c.srai, c.andi, c.sub, c.xor, c.or, c.and
        iclass = IC_ALU;
        set_rd({2'b01, c[9:7]});
        set_rs1({2'b01, c[9:7]});
        if (c[11:10] == 2'b11) set_rs2(rs2p);
      end
      5'b01_101: iclass = IC_JAL;  // c.j
      5'b01_110, 5'b01_111: begin  // c.beqz, c.bnez
        iclass = IC_BRANCH;
        set_rs1({2'b01, c[9:7]});
      end
      5'b10_000: begin  // c.slli
        iclass = IC_ALU;
        set_rd(c[11:7]);
        set_rs1(c[11:7]);
      end
      5'b10_010: begin  // c.lwsp
        iclass = IC_LOAD;
        set_rd(c[11:7]);
        set_rs1(5'd2);
      end
      5'b10_100: begin
        if (!c[12]) begin
          if (c[6:2] == 5'd0) begin  // c.jr
            iclass = IC_JALR;
            set_rs1(c[11:7]);
          end else begin  // c.mv
            iclass = IC_ALU;
            set_rd(c[11:7]);
            set_rs2(c[6:2]);
          end
        end else begin
          if (c[6:2] == 5'd0 && c[11:7] == 5'd0) begin  // c.ebreak
            iclass = IC_SYSTEM;
            serializing = 1'b1;
          end else if (c[6:2] == 5'd0) begin  // c.jalr
            iclass = IC_JALR;
            set_rd(5'd1);
            set_rs1(c[11:7]);
          end else begin  // c.add
            iclass = IC_ALU;
            set_rd(c[11:7]);
            set_rs1(c[11:7]);
            set_rs2(c[6:2]);
          end
        end
      end
      5'b10_110: begin  // c.swsp
        iclass = IC_STORE;
        set_rs1(5'd2);
        set_rs2(c[6:2]);
      end
      default: iclass = IC_OTHER;
    endcase
  endfunction

  // True when this instruction reads GPR r
  function bit reads(bit [4:0] r);
    if (r == 5'd0) return 1'b0;
    if (rs1_used && rs1 == r) return 1'b1;
    if (rs2_used && rs2 == r) return 1'b1;
    // a dynamically predicated instruction reads the flags of its destination
    if (pred_kind == PK_DYNAMIC && rd_used && rd == r) return 1'b1;
    return 1'b0;
  endfunction

endclass
