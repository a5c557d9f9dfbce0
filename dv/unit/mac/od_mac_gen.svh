// od_mac_gen: stimulus of the MAC unit testbench, one cycle at a time: the E1 request (a
// MAC-class instruction with its operands, or the fields of whatever else slot 1 holds) and the
// pipeline controls, CSR bus, predicate index and shadow-stack inputs.
// The controls obey what the MAC unit page says od_core guarantees: the stages advance in
// lockstep (a held W holds E2, a held E2 holds E1, except that the loose knob lets E1 advance
// into an empty E2 that is held), commit only with w_adv, kill_e2 only with kill_e1, a W
// instruction that leaves without commit comes with kill_e2, CSR writes of the unit's numbers
// and restores only while E2 and W are empty and not in reset. A held E1 keeps its request;
// a killed or advanced one is replaced.
// Directed modes queue instruction streams: the grid (each MAC operation, both modes, a corner
// operand pair, an accumulator near 0, the upper or the lower 40-bit limit) and the extract
// sweep (each extract, shift, rounding and saturation on boundary values). Each cell is set up
// with ACCWL and ACCWH of the accumulators it reads.
class od_mac_gen;
  local od_mac_cfg   cfg;
  local od_mac_rng   rng;
  local od_mac_instr cur;          // the request in E1
  local od_mac_ctl_t last;         // the controls of the previous cycle
  local bit          have_last;
  local int unsigned next_id;
  local bit [1:0]    last_acc;     // accumulator of the previous instruction
  local int unsigned busy_left;    // burst phases
  local int unsigned idle_left;
  local int unsigned rst_left;     // cycles left of a reset pulse
  local od_mac_instr queue[$];     // directed stream
  int unsigned       grid_cells;   // number of cells of the directed stream
  int unsigned       sweep_cells;

  localparam int unsigned NumGridWords = 10;

  function new(od_mac_cfg cfg, od_mac_rng rng);
    this.cfg    = cfg;
    this.rng    = rng;
    cur         = null;
    have_last   = 1'b0;
    next_id     = 1;
    last_acc    = 2'd0;
    busy_left   = 0;
    idle_left   = 0;
    rst_left    = 0;
    grid_cells  = 0;
    sweep_cells = 0;
    if (cfg.mode == od_mac_cfg::MODE_GRID) build_grid();
    if (cfg.mode == od_mac_cfg::MODE_SWEEP) build_sweep();
  endfunction

  // The directed stream is exhausted and E1 holds nothing more of it
  function bit done();
    return cfg.mode != od_mac_cfg::MODE_RANDOM && queue.size() == 0 &&
           (cur == null || !cur.valid);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Operand values
  // ---------------------------------------------------------------------------------------------
  function bit [15:0] corner16();
    bit [15:0] c[9];
    c = '{16'h0000, 16'h0001, 16'hFFFF, 16'h7FFF, 16'h8000, 16'h8001, 16'h7FFE, 16'h4000,
          16'hC000};
    return c[rng.below(9)];
  endfunction

  function bit [15:0] half16();
    return rng.chance(cfg.p_corner) ? corner16() : rng.next()[15:0];
  endfunction

  function bit [31:0] word();
    bit [31:0] c[6];
    c = '{32'h8000_0000, 32'h7FFF_FFFF, 32'hFFFF_FFFF, 32'h0000_0000, 32'h8000_8000,
          32'h7FFF_7FFF};
    if (rng.chance(cfg.p_corner / 4)) return c[rng.below(6)];
    return {half16(), half16()};
  endfunction

  // A 40-bit value: near the limits with p_big, else small, random or a corner
  function bit [39:0] acc_value();
    bit [63:0] r;
    r = rng.next64();
    if (rng.chance(cfg.p_big)) begin
      case (rng.below(4))
        0: return 40'h7F_FFFF_FFFF - 40'(r[31:0] >> rng.below(32));
        1: return 40'h80_0000_0000 + 40'(r[31:0] >> rng.below(32));
        2: return 40'h7F_FFFF_FFFF - 40'(r[7:0]);
        default: return 40'h80_0000_0000 + 40'(r[7:0]);
      endcase
    end
    case (rng.below(4))
      0: return 40'($signed(r[31:0]));
      1: return 40'($signed(r[15:0]));
      2: return r[39:0];
      default: return {{8{r[31]}}, word()};
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Instructions
  // ---------------------------------------------------------------------------------------------
  function od_mac_instr make(od_mac_kind_e k, bit frac, bit [1:0] d, bit [1:0] s, bit [4:0] sh,
                             bit [1:0] rnd, bit sat, bit [31:0] rs1, bit [31:0] rs2);
    od_mac_instr i;
    i          = new();
    i.valid    = 1'b1;
    i.raw      = od_mac_instr::encode(k, frac, d, s, sh, rnd, sat, rng.next());
    i.rs1      = rs1;
    i.rs2      = rs2;
    i.pred_off = rng.chance(cfg.p_pred_off);
    return i;
  endfunction

  // What slot 1 holds when it is not a MAC-class instruction: any bits
  function od_mac_instr make_other();
    od_mac_instr i;
    i       = new();
    i.valid = 1'b0;
    i.raw   = rng.next();
    if (rng.chance(500)) i.raw[6:0] = 7'b1111011;
    i.rs1      = rng.next();
    i.rs2      = rng.next();
    i.pred_off = rng.next()[0];
    return i;
  endfunction

  function od_mac_instr rand_instr();
    od_mac_kind_e k;
    int unsigned  w;
    bit [1:0]     a;
    bit [1:0]     s;
    bit           frac;
    bit [31:0]    rs1;
    w = rng.below(cfg.w_mac + cfg.w_ext + cfg.w_mov);
    if (w < cfg.w_mac) begin
      k = od_mac_kind_e'(rng.below(11));
    end else if (w < cfg.w_mac + cfg.w_ext) begin
      k = od_mac_kind_e'(int'(K_EXTR) + rng.below(3));
    end else begin
      k = od_mac_kind_e'(int'(K_ACCRL) + rng.below(6));
    end
    a = rng.chance(cfg.p_same_acc) ? last_acc : 2'(rng.below(4));
    s = rng.chance(cfg.p_same_acc) ? last_acc : 2'(rng.below(4));
    if (k inside {K_MACD, K_MSUD, K_MULD}) a[0] = 1'b0;
    if (k == K_EXTRP) s[0] = 1'b0;
    frac = (k <= K_MACL) && rng.chance(cfg.p_frac);
    rs1  = word();
    if (k == K_ACCWL) begin
      rs1 = acc_value()[31:0];
    end else if (k == K_ACCWH) begin
      rs1 = {rng.next()[23:0], acc_value()[39:32]};
    end
    if (k inside {K_EXTR, K_EXTRH, K_EXTRP, K_ACCRL, K_ACCRH, K_ACCMV}) begin
      last_acc = s;
    end else begin
      last_acc = a;
    end
    return make(k, frac, a, s, 5'(rng.below(32)), 2'(rng.below(3)), rng.next()[0], rs1, word());
  endfunction

  // ACCWL and ACCWH that set accumulator d to v
  function void push_set(bit [1:0] d, bit [39:0] v);
    od_mac_instr i;
    i = make(K_ACCWL, 1'b0, d, 2'(rng.below(4)), 5'd0, 2'd0, 1'b0, v[31:0], rng.next());
    queue.push_back(i);
    i = make(K_ACCWH, 1'b0, d, 2'(rng.below(4)), 5'd0, 2'd0, 1'b0, {rng.next()[23:0], v[39:32]},
             rng.next());
    queue.push_back(i);
  endfunction

  // Grid cell: kind (11) x frac (2) x rs1 (NumGridWords) x rs2 (NumGridWords) x acc class (3)
  function bit [31:0] grid_word(int unsigned j);
    bit [31:0] c[NumGridWords-1];
    c = '{32'h0000_0000, 32'hFFFF_FFFF, 32'h7FFF_7FFF, 32'h8000_8000, 32'h8000_7FFF,
          32'h7FFF_8000, 32'h0001_8000, 32'h8000_0000, 32'h7FFF_FFFF};
    if (j < NumGridWords - 1) return c[j];
    return rng.next();
  endfunction

  function void build_grid();
    od_mac_instr i;
    bit [1:0]    a;
    bit [39:0]   v;
    int          tag;
    for (int k = 0; k < 11; k++) begin
      for (int f = 0; f < 2; f++) begin
        if (f == 1 && k >= int'(K_DOTSS)) continue;
        for (int x = 0; x < NumGridWords; x++) begin
          for (int y = 0; y < NumGridWords; y++) begin
            for (int c = 0; c < 3; c++) begin
              tag = (((k * 2 + f) * NumGridWords + x) * NumGridWords + y) * 3 + c;
              a   = 2'(rng.below(4));
              if (k <= int'(K_MULD)) a[0] = 1'b0;
              for (int l = 0; l < ((k <= int'(K_MULD)) ? 2 : 1); l++) begin
                case (c)
                  0: v = 40'($signed(rng.next()[23:0]));
                  1: v = 40'h7F_FFFF_FFFF - 40'(rng.next() >> rng.below(32));
                  default: v = 40'h80_0000_0000 + 40'(rng.next() >> rng.below(32));
                endcase
                push_set(a | 2'(l), v);
              end
              i = make(od_mac_kind_e'(k), f[0], a, 2'(rng.below(4)), 5'(rng.below(32)),
                       2'(rng.below(4)), rng.next()[0], grid_word(x), grid_word(y));
              i.tag = tag;
              queue.push_back(i);
              grid_cells++;
            end
          end
        end
      end
    end
  endfunction

  // A 40-bit value for an extract with shift sh, of class c: a rounding tie, next to a tie, on
  // a saturation bound of the 32- or 16-bit result, or a random or extreme value
  function bit [39:0] sweep_value(int unsigned sh, int unsigned c);
    longint base;
    longint half;
    longint b[8];
    longint t;
    half = (sh == 0) ? 0 : (longint'(1) <<< (sh - 1));
    base = longint'($signed(rng.next64()[39:0])) >>> sh;
    case (c)
      0: t = (base <<< sh) + half;
      1: t = (base <<< sh) + half + (rng.next()[0] ? 1 : -1);
      2: begin
        b = '{(longint'(1) <<< 31) - 1, longint'(1) <<< 31, -(longint'(1) <<< 31),
              -(longint'(1) <<< 31) - 1, (longint'(1) <<< 15) - 1, longint'(1) <<< 15,
              -(longint'(1) <<< 15), -(longint'(1) <<< 15) - 1};
        t = (b[rng.below(8)] <<< sh);
        case (rng.below(3))
          0: t = t + half;
          1: t = t + longint'(rng.next64() & ((longint'(1) <<< sh) - 1));
          default: ;
        endcase
      end
      default: begin
        case (rng.below(6))
          0: t = (longint'(1) <<< 39) - 1;
          1: t = -(longint'(1) <<< 39);
          2: t = 0;
          3: t = -1;
          default: t = longint'($signed(rng.next64()[39:0]));
        endcase
      end
    endcase
    return t[39:0];
  endfunction

  // Sweep cell: kind (3) x sh (32) x rnd (3) x sat (2) x value class (4)
  function void build_sweep();
    od_mac_instr i;
    od_mac_kind_e k;
    bit [1:0]    s;
    int          tag;
    for (int ki = 0; ki < 3; ki++) begin
      for (int sh = 0; sh < 32; sh++) begin
        for (int rnd = 0; rnd < 3; rnd++) begin
          for (int sat = 0; sat < 2; sat++) begin
            for (int c = 0; c < 4; c++) begin
              tag = (((ki * 32 + sh) * 3 + rnd) * 2 + sat) * 4 + c;
              k   = od_mac_kind_e'(int'(K_EXTR) + ki);
              s   = 2'(rng.below(4));
              if (k == K_EXTRP) s[0] = 1'b0;
              push_set(s, sweep_value(sh, c));
              if (k == K_EXTRP) push_set(s | 2'd1, sweep_value(sh, (c + 1) % 4));
              i = make(k, 1'b0, 2'(rng.below(4)), s, 5'(sh), 2'(rnd), sat[0], rng.next(),
                       rng.next());
              i.tag = tag;
              queue.push_back(i);
              sweep_cells++;
            end
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------------------------
  function bit [11:0] csr_unit_addr();
    return 12'h830 + 12'(rng.below(8));
  endfunction

  function bit [11:0] csr_other_addr();
    bit [11:0] c[10];
    c = '{12'h801, 12'h802, 12'h82F, 12'h838, 12'h839, 12'h7C0, 12'h030, 12'h430, 12'h870,
          12'hB30};
    return c[rng.below(10)];
  endfunction

  function void next(input bit e2_valid, input bit w_valid, output od_mac_ctl_t c,
                     output od_mac_instr e1);
    bit new_slot;
    bit want;
    bit empty;
    // E1 content: a held request stays, an advanced or killed one is replaced
    new_slot = !have_last || cur == null || !last.rst_n || last.e1_adv || last.kill_e1;
    if (new_slot) begin
      want = 1'b1;
      if (cfg.burst) begin
        if (busy_left == 0 && idle_left == 0) begin
          busy_left = 20 + rng.below(180);
          idle_left = 2 + rng.below(8);
        end
        if (busy_left > 0) busy_left--;
        else begin
          idle_left--;
          want = 1'b0;
        end
      end
      if (want && rng.chance(cfg.p_valid)) begin
        if (cfg.mode == od_mac_cfg::MODE_RANDOM) begin
          cur = rand_instr();
        end else if (queue.size() > 0) begin
          cur = queue.pop_front();
        end else begin
          cur = make_other();
        end
      end else begin
        cur = make_other();
      end
      if (cur.valid) begin
        cur.id = next_id;
        next_id++;
      end
    end
    e1 = cur;
    c  = '0;
    // Inputs without protocol rules
    c.test_en   = (cfg.test_en == 2) ? rng.next()[0] : cfg.test_en[0];
    c.csr_re    = rng.next()[0];
    c.csr_raddr = rng.chance(600) ? csr_unit_addr() :
                  (rng.chance(300) ? 12'h800 : csr_other_addr());
    c.pr_idx    = 2'(rng.below(4));
    c.ss_v      = 4'(rng.below(16));
    for (int i = 0; i < 4; i++) c.ss_acc[i] = acc_value();
    // The late predicate of a held instruction is not registered: drive junk then
    c.pred_off  = rng.next()[0];
    // Reset pulses
    if (rst_left == 0 && rng.chance(cfg.p_reset)) rst_left = 1 + rng.below(3);
    if (rst_left > 0) begin
      rst_left--;
      c.rst_n   = 1'b0;
      c.e1_adv  = rng.next()[0];
      c.e2_adv  = c.e1_adv | rng.next()[0];
      c.w_adv   = c.e2_adv | rng.next()[0];
      c.commit  = c.w_adv & rng.next()[0];
      c.kill_e1 = rng.chance(100);
      last      = c;
      have_last = 1'b1;
      return;
    end
    c.rst_n = 1'b1;
    if (rng.chance(cfg.p_trap)) begin
      // trap at W: everything younger is discarded, W leaves without commit
      c.w_adv   = 1'b1;
      c.commit  = 1'b0;
      c.kill_e1 = 1'b1;
      c.kill_e2 = 1'b1;
      c.e2_adv  = rng.next()[0];
      c.e1_adv  = rng.next()[0];
    end else if (rng.chance(cfg.p_flush_cm)) begin
      // the W bundle commits and redirects: E1 and E2 are discarded
      c.w_adv   = 1'b1;
      c.commit  = 1'b1;
      c.kill_e1 = 1'b1;
      c.kill_e2 = 1'b1;
      c.e2_adv  = rng.next()[0];
      c.e1_adv  = rng.next()[0];
    end else begin
      c.w_adv  = 1'b1;
      c.e2_adv = 1'b1;
      c.e1_adv = 1'b1;
      if (rng.chance(cfg.p_stall_w)) begin
        c.w_adv  = 1'b0;
        c.e2_adv = 1'b0;
        c.e1_adv = 1'b0;
      end else if (rng.chance(cfg.p_stall_e2)) begin
        c.e2_adv = 1'b0;
        c.e1_adv = 1'b0;
      end else if (rng.chance(cfg.p_stall_e1)) begin
        c.e1_adv = 1'b0;
      end else if (!e2_valid && rng.chance(cfg.p_loose)) begin
        c.e2_adv = 1'b0;
        c.w_adv  = rng.next()[0];
      end
      c.kill_e1 = rng.chance(cfg.p_kill_e1);
      // a slot-1 non-MAC instruction in W may commit too
      c.commit  = c.w_adv && (w_valid || rng.next()[0]);
    end
    // CSR writes and restores on an empty unit
    empty = !e2_valid && !w_valid;
    if (empty && rng.chance(cfg.p_csr_w)) begin
      c.csr_we    = 1'b1;
      c.csr_waddr = rng.chance(800) ? csr_unit_addr() : 12'h800;
      if (c.csr_waddr[0] && rng.chance(500)) begin
        c.csr_wdata = {rng.next()[23:0], acc_value()[39:32]};
      end else begin
        c.csr_wdata = rng.chance(500) ? acc_value()[31:0] : rng.next();
      end
    end else if (rng.chance(cfg.p_csr_other)) begin
      c.csr_we    = 1'b1;
      c.csr_waddr = csr_other_addr();
      c.csr_wdata = rng.next();
    end else if (empty && rng.chance(cfg.p_ss)) begin
      c.ss_restore = 1'b1;
    end
    if (!c.csr_we) begin
      // write data and address without the strobe must be ignored
      c.csr_waddr = csr_unit_addr();
      c.csr_wdata = rng.next();
    end
    last      = c;
    have_last = 1'b1;
  endfunction
endclass
