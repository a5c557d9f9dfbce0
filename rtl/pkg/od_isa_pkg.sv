// od_isa_pkg: instruction encodings of RV32IMFC as used here and of the Omaha-DSP extension in
// the custom opcode space, plus the CSR numbers. The normative description is doc/isa.rst.
// Function: shared constants and field extractors only; no logic.
// Extension layout: [6:0] opcode, [11:7] rd, [14:12] funct3, [19:15] rs1, [24:20] rs2,
// [26:25] funct2, [31:27] predicate. Formats that reuse fields are listed in doc/isa.rst.
package od_isa_pkg;

  // ---------------------------------------------------------------------------------------------
  // Major opcodes
  // ---------------------------------------------------------------------------------------------
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_CUSTOM0 = 7'b0001011;  // SIMD ALU
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_CUSTOM1 = 7'b0101011;  // dual X/Y load
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_MADD = 7'b1000011;
  localparam logic [6:0] OPC_MSUB = 7'b1000111;
  localparam logic [6:0] OPC_NMSUB = 7'b1001011;
  localparam logic [6:0] OPC_NMADD = 7'b1001111;
  localparam logic [6:0] OPC_OP_FP = 7'b1010011;
  localparam logic [6:0] OPC_CUSTOM2 = 7'b1011011;  // address-register loads and stores
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;
  localparam logic [6:0] OPC_CUSTOM3 = 7'b1111011;  // control, branch file, loops, MAC

  // ---------------------------------------------------------------------------------------------
  // Predicate field [31:27] of every extension instruction
  //   pred[4] = 1: static flag f[pred[2:0]], pred[3] inverts
  //   pred[4] = 0: dynamic condition of the predicate register, pred[3] inverts
  // ---------------------------------------------------------------------------------------------
  localparam logic [4:0] PRED_ALWAYS = 5'b00000;

  typedef enum logic [2:0] {
    DCOND_ALWAYS = 3'd0,  // with pred[3] = 1: reserved (illegal)
    DCOND_Z      = 3'd1,  // predicate register is zero
    DCOND_S      = 3'd2,  // predicate register is negative
    DCOND_V      = 3'd3,  // last write of the predicate register saturated
    DCOND_P      = 3'd4   // predicate register is positive (not zero, not negative)
  } od_dcond_e;  // 5 to 7 reserved (illegal)

  function automatic logic [4:0] f_pred(logic [31:0] i);
    return i[31:27];
  endfunction
  function automatic logic [2:0] f_funct3(logic [31:0] i);
    return i[14:12];
  endfunction
  function automatic logic [1:0] f_funct2(logic [31:0] i);
    return i[26:25];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // CUSTOM-0: SIMD ALU (either slot)
  // ---------------------------------------------------------------------------------------------
  localparam logic [2:0] C0_ARITH16 = 3'b000;  // f2: ADD16 SUB16 ADDS16 SUBS16
  localparam logic [2:0] C0_ARITH8 = 3'b001;  // f2: ADD8 SUB8 ADDS8 SUBS8
  localparam logic [2:0] C0_MINMAX = 3'b010;  // f2: MIN16 MAX16 MIN8 MAX8
  localparam logic [2:0] C0_PACKSH = 3'b011;  // f2: PKLL16 PKHH16 SRAR16 SRAR
  localparam logic [2:0] C0_BITFLD = 3'b100;  // f2: BFEXT BFEXTU BFINS (3 reserved)
  localparam logic [2:0] C0_UNARY = 3'b101;  // f2 = 0, rs2 field selects C0U_*; f2 != 0: BF16
  localparam logic [2:0] C0_SHIFTI = 3'b110;  // f2: SLLI16 SRAI16 SRARI16 SRARI
  localparam logic [2:0] C0_CLIPQ = 3'b111;  // f2: CLIPI CLIPUI QNT8 QNT16

  localparam logic [4:0] C0U_ABS16 = 5'd0;
  localparam logic [4:0] C0U_ABS8 = 5'd1;
  localparam logic [4:0] C0U_ABS = 5'd2;
  localparam logic [4:0] C0U_CLS = 5'd3;
  localparam logic [4:0] C0U_CLS16 = 5'd4;
  localparam logic [4:0] C0U_UNPKL8 = 5'd5;
  localparam logic [4:0] C0U_UNPKH8 = 5'd6;
  localparam logic [4:0] C0U_UNPKL8U = 5'd7;
  localparam logic [4:0] C0U_UNPKH8U = 5'd8;
  localparam logic [4:0] C0U_SWAP16 = 5'd9;

  // BF16 operations: f3 = C0_UNARY, f2 != 0 (FP class, slot 1, present when Cfg.bf16_en)
  localparam logic [1:0] C0B_BFDOT = 2'b01;  // fd = fd + a.hi * b.hi + a.lo * b.lo
  localparam logic [1:0] C0B_BFCVT_BS = 2'b10;  // BFCVT.BF16.S rd = {bf16(f[rs2]), bf16(f[rs1])}
  localparam logic [1:0] C0B_BFCVT_SB = 2'b11;  // BFCVT.S.BF16 fd = f32(x[rs1] half [24:20])

  // ---------------------------------------------------------------------------------------------
  // CUSTOM-1: dual X/Y load (slot 0)
  //   [11:7] rd_x, [14:12] ar_x, [17:15] ar_y, [19:18] 00, [24:20] rd_y, [26:25] 00
  // ---------------------------------------------------------------------------------------------
  function automatic logic [2:0] f_dl_arx(logic [31:0] i);
    return i[14:12];
  endfunction
  function automatic logic [2:0] f_dl_ary(logic [31:0] i);
    return i[17:15];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // CUSTOM-2: address-register loads (funct3 = RV load width) and stores
  //   load : [11:7] rd,   [17:15] ar, mode = {[25],[19:18]}, off = sext({[26],[24:20]})
  //   store: [24:20] rs2, [17:15] ar, mode = {[25],[19:18]}, off = sext({[26],[11:7]})
  //   GPR-indexed mode: index register in the offset field ([24:20] load, [11:7] store)
  // ---------------------------------------------------------------------------------------------
  localparam logic [2:0] C2_LB = 3'b000;
  localparam logic [2:0] C2_LH = 3'b001;
  localparam logic [2:0] C2_LW = 3'b010;
  localparam logic [2:0] C2_SB = 3'b011;
  localparam logic [2:0] C2_LBU = 3'b100;
  localparam logic [2:0] C2_LHU = 3'b101;
  localparam logic [2:0] C2_SH = 3'b110;
  localparam logic [2:0] C2_SW = 3'b111;

  typedef enum logic [2:0] {
    AM_POSTM = 3'b000,  // access at a, then a <- upd(a, m)
    AM_POSTI = 3'b001,  // access at a, then a <- upd(a, off * size)
    AM_PREM  = 3'b010,  // a <- upd(a, m), access at the new a
    AM_PREI  = 3'b011,  // a <- upd(a, off * size), access at the new a
    AM_IDXR  = 3'b100,  // access at a + x[idx], no update
    AM_IDXI  = 3'b101   // access at a + off * size, no update
  } od_amode_e;  // 110, 111 reserved

  function automatic logic [2:0] f_ar_mode(logic [31:0] i);
    return {i[25], i[19:18]};
  endfunction
  function automatic logic [2:0] f_ar_idx(logic [31:0] i);
    return i[17:15];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // CUSTOM-3: control and MAC
  // ---------------------------------------------------------------------------------------------
  localparam logic [2:0] C3_CMP = 3'b000;  // [9:7] fd, op4 = {[26:25],[11:10]}
  localparam logic [2:0] C3_FLOG = 3'b001;  // [9:7] fd, [17:15] fs1, [22:20] fs2
  localparam logic [2:0] C3_BRF = 3'b010;  // [11:7] rt, off = sext({[26:15],1'b0})
  localparam logic [2:0] C3_LPSETUP = 3'b011;  // [7] lid, rs1 count, end = {[26:20],[11:8],0}
  localparam logic [2:0] C3_LPSETUPI = 3'b100;  // [7] lid, [24:15] count, end = {[26:25],[11:8],0}
  localparam logic [2:0] C3_ARCTL = 3'b101;  // f2: ARWR ARRD ARADDI LBCTL
  localparam logic [2:0] C3_MAC = 3'b110;  // [8:7] acc, op4 = {[25],[11:9]}, [26] frac
  localparam logic [2:0] C3_ACC = 3'b111;  // f2: EXTR EXTRH EXTRP ACCMOV

  // compare op4 = {[26:25],[11:10]}
  localparam logic [3:0] CMP_EQ = 4'b0000;
  localparam logic [3:0] CMP_NE = 4'b0001;
  localparam logic [3:0] CMP_LT = 4'b0010;
  localparam logic [3:0] CMP_GE = 4'b0011;
  localparam logic [3:0] CMP_LTU = 4'b0100;
  localparam logic [3:0] CMP_GEU = 4'b0101;
  localparam logic [3:0] CMP_EQI = 4'b1000;  // immediate forms: rs2 field is simm5
  localparam logic [3:0] CMP_NEI = 4'b1001;
  localparam logic [3:0] CMP_LTI = 4'b1010;
  localparam logic [3:0] CMP_GEI = 4'b1011;
  localparam logic [3:0] CMP_LTUI = 4'b1100;
  localparam logic [3:0] CMP_GEUI = 4'b1101;

  // flag logic op3 = {[25],[11:10]}, [26] = 0
  localparam logic [2:0] FL_AND = 3'd0;
  localparam logic [2:0] FL_OR = 3'd1;
  localparam logic [2:0] FL_XOR = 3'd2;
  localparam logic [2:0] FL_ANDN = 3'd3;
  localparam logic [2:0] FL_ORN = 3'd4;
  localparam logic [2:0] FL_SET = 3'd5;
  localparam logic [2:0] FL_CLR = 3'd6;
  localparam logic [2:0] FL_MOV = 3'd7;

  // address-register control, funct2
  localparam logic [1:0] ARC_WR = 2'b00;  // [9:7] ar, [11:10] sel, rs1 source
  localparam logic [1:0] ARC_RD = 2'b01;  // [11:7] rd, [17:15] ar, [19:18] sel
  localparam logic [1:0] ARC_ADDI = 2'b10;  // [9:7] ar, a <- upd(a, sext([24:15]))
  localparam logic [1:0] ARC_LBCTL = 2'b11;  // [21:20] LB_*

  localparam logic [1:0] ARSEL_A = 2'b00;  // address (pointer)
  localparam logic [1:0] ARSEL_M = 2'b01;  // modifier
  localparam logic [1:0] ARSEL_B = 2'b10;  // modulo base
  localparam logic [1:0] ARSEL_L = 2'b11;  // modulo length (0: linear)

  localparam logic [1:0] LB_LOCK_OFF = 2'b00;
  localparam logic [1:0] LB_LOCK_ON = 2'b01;
  localparam logic [1:0] LB_UNLOCK = 2'b10;
  localparam logic [1:0] LB_INVAL = 2'b11;

  // MAC op4 = {[25],[11:9]}
  localparam logic [3:0] MAC_MACD = 4'd0;
  localparam logic [3:0] MAC_MSUD = 4'd1;
  localparam logic [3:0] MAC_MULD = 4'd2;
  localparam logic [3:0] MAC_MACS = 4'd3;
  localparam logic [3:0] MAC_MSUS = 4'd4;
  localparam logic [3:0] MAC_MULS = 4'd5;
  localparam logic [3:0] MAC_MACXS = 4'd6;
  localparam logic [3:0] MAC_MACL = 4'd7;
  localparam logic [3:0] MAC_DOTSS = 4'd8;
  localparam logic [3:0] MAC_DOTUU = 4'd9;
  localparam logic [3:0] MAC_DOTSU = 4'd10;
  // complex MAC (Cfg.cmac_en): [8] pair p (acc[2p] real, acc[2p+1] imaginary), [7] conjugate
  localparam logic [3:0] MAC_CMAC = 4'd11;  // CMAC, CMACJ
  localparam logic [3:0] MAC_CMSU = 4'd12;  // CMSU, CMSUJ
  localparam logic [3:0] MAC_CMUL = 4'd13;  // CMUL, CMULJ

  // accumulator group, funct2
  localparam logic [1:0] ACC_EXTR = 2'b00;  // rd, [16:15] acc, [18:17] rnd, [19] sat, sh
  localparam logic [1:0] ACC_EXTRH = 2'b01;
  localparam logic [1:0] ACC_EXTRP = 2'b10;
  localparam logic [1:0] ACC_MOV = 2'b11;  // [24:20] ACCM_*

  localparam logic [4:0] ACCM_RL = 5'd0;  // rd = acc[s][31:0]
  localparam logic [4:0] ACCM_RH = 5'd1;  // rd = sext(acc[s][39:32])
  localparam logic [4:0] ACCM_WL = 5'd2;  // acc[d] = sext40(rs1)
  localparam logic [4:0] ACCM_WH = 5'd3;  // acc[d][39:32] = rs1[7:0]
  localparam logic [4:0] ACCM_CLR = 5'd4;  // acc[d] = 0
  localparam logic [4:0] ACCM_MV = 5'd5;  // acc[d] = acc[s]

  localparam logic [1:0] RND_TRUNC = 2'b00;
  localparam logic [1:0] RND_TWOS = 2'b01;  // add half, truncate (round half up)
  localparam logic [1:0] RND_CONV = 2'b10;  // round half to even
                                            // 11 reserved

  // ---------------------------------------------------------------------------------------------
  // CSR numbers
  // ---------------------------------------------------------------------------------------------
  // standard machine and user CSRs used here
  localparam logic [11:0] CSR_FFLAGS = 12'h001;
  localparam logic [11:0] CSR_FRM = 12'h002;
  localparam logic [11:0] CSR_FCSR = 12'h003;
  localparam logic [11:0] CSR_CYCLE = 12'hC00;
  localparam logic [11:0] CSR_TIME = 12'hC01;
  localparam logic [11:0] CSR_INSTRET = 12'hC02;
  localparam logic [11:0] CSR_HPMCOUNTER3 = 12'hC03;
  localparam logic [11:0] CSR_CYCLEH = 12'hC80;
  localparam logic [11:0] CSR_TIMEH = 12'hC81;
  localparam logic [11:0] CSR_INSTRETH = 12'hC82;
  localparam logic [11:0] CSR_HPMCOUNTER3H = 12'hC83;
  localparam logic [11:0] CSR_MSTATUS = 12'h300;
  localparam logic [11:0] CSR_MISA = 12'h301;
  localparam logic [11:0] CSR_MIE = 12'h304;
  localparam logic [11:0] CSR_MTVEC = 12'h305;
  localparam logic [11:0] CSR_MCOUNTEREN = 12'h306;
  localparam logic [11:0] CSR_MSTATUSH = 12'h310;
  localparam logic [11:0] CSR_MCOUNTINHIBIT = 12'h320;
  localparam logic [11:0] CSR_MSCRATCH = 12'h340;
  localparam logic [11:0] CSR_MEPC = 12'h341;
  localparam logic [11:0] CSR_MCAUSE = 12'h342;
  localparam logic [11:0] CSR_MTVAL = 12'h343;
  localparam logic [11:0] CSR_MIP = 12'h344;
  localparam logic [11:0] CSR_PMPCFG0 = 12'h3A0;
  localparam logic [11:0] CSR_PMPADDR0 = 12'h3B0;
  localparam logic [11:0] CSR_MCYCLE = 12'hB00;
  localparam logic [11:0] CSR_MINSTRET = 12'hB02;
  localparam logic [11:0] CSR_MHPMCOUNTER3 = 12'hB03;
  localparam logic [11:0] CSR_MCYCLEH = 12'hB80;
  localparam logic [11:0] CSR_MINSTRETH = 12'hB82;
  localparam logic [11:0] CSR_MHPMCOUNTER3H = 12'hB83;
  localparam logic [11:0] CSR_MHPMEVENT3 = 12'h323;
  localparam logic [11:0] CSR_MVENDORID = 12'hF11;
  localparam logic [11:0] CSR_MARCHID = 12'hF12;
  localparam logic [11:0] CSR_MIMPID = 12'hF13;
  localparam logic [11:0] CSR_MHARTID = 12'hF14;
  localparam logic [11:0] CSR_MCONFIGPTR = 12'hF15;

  // event counters: mhpmcounter3 + HPM_* (events are fixed; mhpmevent3..9 read as their index)
  localparam int unsigned HPM_ITCM_READ = 0;  // mhpmcounter3
  localparam int unsigned HPM_LB_HIT = 1;  // mhpmcounter4
  localparam int unsigned HPM_DUAL_ISSUE = 2;  // mhpmcounter5
  localparam int unsigned HPM_MISPREDICT = 3;  // mhpmcounter6
  localparam int unsigned HPM_BANK_CONFL = 4;  // mhpmcounter7
  localparam int unsigned HPM_STOLEN_SLOT = 5;  // mhpmcounter8
  localparam int unsigned HPM_INTERLOCK = 6;  // mhpmcounter9
  localparam int unsigned HPM_IC_HIT = 7;  // mhpmcounter10: instruction cache hit
  localparam int unsigned HPM_IC_MISS = 8;  // mhpmcounter11: demand burst issued
  localparam int unsigned HPM_IC_MISS_CYCLE = 9;  // mhpmcounter12: head waits for a fill beat
  localparam int unsigned HPM_IC_PREFETCH = 10;  // mhpmcounter13: prefetch burst issued
  localparam int unsigned NUM_HPM = 11;

  // custom user read/write CSRs (DSP programmer's state)
  localparam logic [11:0] CSR_ODFLAGS = 12'h800;  // [7:0] static flags, [11:8] acc V flags
  localparam logic [11:0] CSR_ODGPRSAT = 12'h801;  // bit i: V flag of x[i] (bit 0 reads 0)
  localparam logic [11:0] CSR_LP0START = 12'h802;
  localparam logic [11:0] CSR_LP0END = 12'h803;
  localparam logic [11:0] CSR_LP0COUNT = 12'h804;
  localparam logic [11:0] CSR_LP1START = 12'h805;
  localparam logic [11:0] CSR_LP1END = 12'h806;
  localparam logic [11:0] CSR_LP1COUNT = 12'h807;
  localparam logic [11:0] CSR_ODARMODE = 12'h808;  // [7:0] bit-reversed update per AR
  localparam logic [11:0] CSR_ODLBCTL = 12'h809;  // [0] lock mode; write [1] unlock, [2] inval
  localparam int unsigned ODLBCTL_LOCK = 0;  // odlbctl bit: lock mode
  localparam int unsigned ODLBCTL_UNLOCK = 1;  // odlbctl bit (write): unlock every line
  localparam int unsigned ODLBCTL_INVAL = 2;  // odlbctl bit (write): invalidate every line
  localparam logic [11:0] CSR_AR_A0 = 12'h810;  // a0..a7
  localparam logic [11:0] CSR_AR_M0 = 12'h818;  // m0..m7
  localparam logic [11:0] CSR_AR_B0 = 12'h820;  // b0..b7
  localparam logic [11:0] CSR_AR_L0 = 12'h828;  // l0..l7
  localparam logic [11:0] CSR_ACC0L = 12'h830;  // acc i low at 0x830 + 2i, high at 0x831 + 2i

  // custom machine read/write CSRs
  localparam logic [11:0] CSR_ODCFG = 12'h7C0;  // [0] static branch prediction
  localparam logic [11:0] CSR_ODLEVEL = 12'h7C1;  // current interrupt level (trap unit)
  localparam logic [11:0] CSR_ODTHRESH = 12'h7C2;  // interrupt threshold (trap unit)
  localparam logic [11:0] CSR_ODSSCTL = 12'h7C3;  // shadow-stack status and commands
  localparam logic [11:0] CSR_ODVTAB = 12'h7C4;  // vector-table base (ITCM, 512-byte aligned)
  localparam logic [11:0] CSR_ODSSIDX = 12'h7C5;  // shadow-stack window word index
  localparam logic [11:0] CSR_ODSSDATA = 12'h7C6;  // shadow-stack window data
  localparam logic [11:0] CSR_ODICCTL = 12'h7C8;  // instruction cache control (doc/icache.rst)
  localparam logic [11:0] CSR_ODICINVA = 12'h7C9;  // write: invalidate all unlocked lines
  localparam logic [11:0] CSR_ODICINVL = 12'h7CA;  // write: invalidate the line of an address
  localparam logic [11:0] CSR_ODICPF = 12'h7CB;  // write: prefetch the line of an address
  localparam logic [11:0] CSR_ODICNCB = 12'h7CC;  // non-cacheable window base, enable
  localparam logic [11:0] CSR_ODICNCM = 12'h7CD;  // non-cacheable window mask

  // odssctl fields (doc/trap.rst, Shadow stack)
  localparam int unsigned SSCTL_COUNT = 0;  // [3:0] hardware entries in use (read only)
  localparam int unsigned SSCTL_DEPTH = 4;  // [7:4] hardware depth (read only)
  localparam int unsigned SSCTL_SPILLED = 8;  // [15:8] entries spilled to software (read only)
  localparam int unsigned SSCTL_EXC = 16;  // [16] in an exception handler (read/write)
  localparam int unsigned SSCTL_SPILL = 24;  // [24] write 1: drop the oldest entry, spilled + 1
  localparam int unsigned SSCTL_FILL = 25;  // [25] write 1: staging becomes the oldest entry
  // Shadow-stack entry words as seen through odssidx/odssdata
  localparam int unsigned SS_WORDS = 21;
  localparam logic [4:0] SSW_RET_PC = 5'd0;  // return PC
  localparam logic [4:0] SSW_MEPC = 5'd1;  // mepc before the entry
  localparam logic [4:0] SSW_MCAUSE = 5'd2;  // mcause before the entry
  localparam logic [4:0] SSW_STATUS = 5'd3;  // see SSS_* below
  localparam logic [4:0] SSW_LP0START = 5'd4;  // lp0start, lp0end, lp0count, lp1start, ...
  localparam logic [4:0] SSW_GPR_V = 5'd10;  // v flags of x1..x31
  localparam logic [4:0] SSW_GPR_Z = 5'd11;  // z flags
  localparam logic [4:0] SSW_GPR_S = 5'd12;  // s flags
  localparam logic [4:0] SSW_ACC0L = 5'd13;  // acc i low at 13 + 2i, high [7:0] at 14 + 2i
  // fields of the status word
  localparam int unsigned SSS_ID = 0;  // [6:0] source ID of the entry
  localparam int unsigned SSS_LEVEL = 8;  // [11:8] odlevel before the entry
  localparam int unsigned SSS_PRIV = 12;  // [13:12] privilege before the entry
  localparam int unsigned SSS_MPIE = 14;  // [14] mstatus.MPIE before the entry
  localparam int unsigned SSS_MPP = 15;  // [16:15] mstatus.MPP before the entry
  localparam int unsigned SSS_EXC = 17;  // [17] odssctl.EXC before the entry
  localparam int unsigned SSS_LOCK = 18;  // [18] loop-buffer lock mode
  localparam int unsigned SSS_ACCV = 20;  // [23:20] accumulator V flags
  localparam int unsigned SSS_SFLAGS = 24;  // [31:24] static flags

  // mcause of an interrupt: bit 31 set, code = IRQ_CAUSE_BASE + source ID (7-bit code field)
  localparam int unsigned IRQ_CAUSE_BASE = 16;

  // ---------------------------------------------------------------------------------------------
  // Exception causes (mcause, interrupt bit clear)
  // ---------------------------------------------------------------------------------------------
  localparam logic [5:0] EXC_INSTR_MISALIGNED = 6'd0;
  localparam logic [5:0] EXC_INSTR_ACCESS = 6'd1;
  localparam logic [5:0] EXC_ILLEGAL = 6'd2;
  localparam logic [5:0] EXC_BREAKPOINT = 6'd3;
  localparam logic [5:0] EXC_LOAD_MISALIGNED = 6'd4;
  localparam logic [5:0] EXC_LOAD_ACCESS = 6'd5;
  localparam logic [5:0] EXC_STORE_MISALIGNED = 6'd6;
  localparam logic [5:0] EXC_STORE_ACCESS = 6'd7;
  localparam logic [5:0] EXC_ECALL_U = 6'd8;
  localparam logic [5:0] EXC_ECALL_M = 6'd11;
  localparam logic [5:0] EXC_SS_OVERFLOW = 6'd24;  // shadow-stack overflow (trap unit)
  localparam logic [5:0] EXC_SS_UNDERFLOW = 6'd25;  // shadow-stack underflow (trap unit)

endpackage
