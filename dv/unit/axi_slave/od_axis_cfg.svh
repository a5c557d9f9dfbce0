// od_axis_cfg: the named tests of the AXI-slave testbench and their knobs. Probabilities are per
// mille. Random tests mix every burst type, size, length, strobe pattern, ID and error with
// back-pressure on every channel while the core-class ports take bank cycles. Performance tests
// stream back-to-back bursts and compare the measured rate with the targets of the slave page.
class od_axis_cfg;
  typedef enum int unsigned {
    CoreOff,   // no request
    CoreAlt,   // one word every cycle, consecutive words (alternating banks)
    CoreOne,   // one word every cycle, always bank 0
    CoreRand   // a word in p_core of the cycles, random bank
  } core_mode_e;

  string       name;
  int unsigned cycles      = 50000;  // traffic cycles (then the master drains)
  // Burst generation
  int unsigned p_gen       = 300;  // a new burst in a cycle
  int unsigned p_write     = 500;
  int unsigned max_fl      = 8;  // bursts the master keeps in flight per direction
  int unsigned p_wrap      = 150;
  int unsigned p_fixed     = 100;
  int unsigned p_badburst  = 5;  // reserved burst type
  int unsigned p_narrow    = 300;  // size below 64 bits
  int unsigned p_badsize   = 5;  // size above 64 bits
  int unsigned p_badlen    = 10;  // WRAP or FIXED of an illegal length
  int unsigned p_long      = 50;  // INCR of up to 256 beats
  int unsigned p_oor       = 20;  // address outside the TCMs
  int unsigned p_cross     = 10;  // INCR placed to cross a 4 KB page or a TCM end
  int unsigned p_unaligned = 150;  // unaligned INCR or FIXED start
  int unsigned p_badalign  = 10;  // unaligned WRAP start
  int unsigned p_excl      = 30;  // exclusive access
  int unsigned p_full_strb = 700;  // every strobe of the beat's lanes
  int unsigned p_strb_out  = 20;  // strobes also outside the beat's lanes (ignored)
  int unsigned w_tcm[3]    = '{1, 1, 1};  // weights of ITCM, X, Y
  int unsigned win         = 384;  // hot bytes at each end of a TCM
  int unsigned p_anywhere  = 100;  // address anywhere in the TCM
  bit [3:0]    id_mask     = 4'hF;
  int unsigned p_raw       = 50;  // read back a write's footprint as soon as its B arrives
  // Channel timing
  int unsigned p_aw_valid  = 700;
  int unsigned p_w_valid   = 700;
  int unsigned p_ar_valid  = 700;
  int unsigned p_b_ready   = 700;
  int unsigned p_r_ready   = 700;
  // Core-class traffic
  core_mode_e  x_mode      = CoreRand;
  core_mode_e  y_mode      = CoreAlt;
  int unsigned p_core      = 500;
  int unsigned p_fetch     = 300;  // ITCM fetch line request
  // Reset pulses under traffic: one every reset_gap cycles on average (0: none)
  int unsigned reset_gap   = 0;
  // Performance: back-to-back INCR 64-bit bursts of perf_len + 1 beats into TCM perf_tcm
  bit          perf_wr     = 1'b0;
  bit          perf_rd     = 1'b0;
  int unsigned perf_len    = 15;
  int unsigned perf_tcm    = 2;
  int unsigned warmup      = 500;
  real         min_bpc     = 0.0;  // beats per cycle of each measured direction
  real         min_sum_bpc = 0.0;  // beats per cycle of both directions together
  real         max_lost    = 1.0;  // core cycles lost to forced slots, fraction of wanted

  static function void names(ref string n[$]);
    n = '{
        "rand_mixed",
        "rand_narrow",
        "rand_errors",
        "rand_backpressure",
        "rand_fast",
        "rand_same_id",
        "rand_two_ids",
        "rand_core_heavy",
        "rand_long",
        "rand_itcm",
        "rand_no_core",
        "rand_reset",
        "rand_raw",
        "perf_fir_wr",
        "perf_fir_wr256",
        "perf_fir_rd",
        "perf_fir_rw",
        "perf_free_wr",
        "perf_free_rd",
        "perf_free_itcm_wr",
        "perf_free_itcm_rd",
        "perf_starve_wr",
        "perf_starve_rd"
    };
  endfunction

  function void perf_common();
    p_aw_valid = 1000;
    p_w_valid  = 1000;
    p_ar_valid = 1000;
    p_b_ready  = 1000;
    p_r_ready  = 1000;
    x_mode     = CoreOff;
    p_fetch    = 0;
    cycles     = 6000;
  endfunction

  static function od_axis_cfg by_name(string name);
    od_axis_cfg c;
    string      n[$];
    bit         found;
    names(n);
    found = 1'b0;
    foreach (n[i]) found |= (n[i] == name);
    if (!found) return null;
    c      = new();
    c.name = name;
    case (name)
      "rand_narrow": begin
        c.p_narrow    = 800;
        c.p_full_strb = 400;
        c.p_wrap      = 250;
        c.p_fixed     = 250;
        c.p_unaligned = 400;
      end
      "rand_errors": begin
        c.p_oor      = 150;
        c.p_badburst = 50;
        c.p_badsize  = 50;
        c.p_badlen   = 100;
        c.p_cross    = 100;
        c.p_badalign = 100;
      end
      "rand_backpressure": begin
        c.p_aw_valid = 300;
        c.p_w_valid  = 300;
        c.p_ar_valid = 300;
        c.p_b_ready  = 100;
        c.p_r_ready  = 100;
      end
      "rand_fast": begin
        c.p_gen      = 900;
        c.max_fl     = 12;
        c.p_aw_valid = 1000;
        c.p_w_valid  = 1000;
        c.p_ar_valid = 1000;
        c.p_b_ready  = 1000;
        c.p_r_ready  = 1000;
      end
      "rand_same_id": c.id_mask = 4'h0;
      "rand_two_ids": begin
        c.id_mask = 4'h1;
        c.p_gen   = 600;
      end
      "rand_core_heavy": begin
        c.x_mode  = CoreOne;
        c.y_mode  = CoreOne;
        c.p_fetch = 1000;
        c.p_gen   = 600;
      end
      "rand_long": begin
        c.p_long = 500;
        c.win    = 2048;
        c.p_gen  = 100;
      end
      "rand_itcm": begin
        c.w_tcm   = '{6, 1, 1};
        c.p_fetch = 800;
      end
      "rand_no_core": begin
        c.x_mode  = CoreOff;
        c.y_mode  = CoreOff;
        c.p_fetch = 0;
        c.p_gen   = 600;
      end
      "rand_raw": begin
        // Reads follow their write's B at once while the core keeps bank 0 busy, so the last
        // words of a burst wait in the write lanes: B must wait for their grants
        c.p_raw      = 900;
        c.x_mode     = CoreOne;
        c.y_mode     = CoreOne;
        c.p_ar_valid = 1000;
        c.p_gen      = 200;
      end
      "rand_reset": begin
        c.reset_gap = 2500;
        c.cycles    = 60000;
        c.p_gen     = 500;
      end
      "perf_fir_wr", "perf_fir_wr256", "perf_fir_rd", "perf_fir_rw": begin
        // The FIR reads one Y word per cycle on alternating banks; the slave gets the other bank
        c.perf_common();
        c.y_mode   = CoreAlt;
        c.perf_wr  = (name != "perf_fir_rd");
        c.perf_rd  = (name == "perf_fir_rd") || (name == "perf_fir_rw");
        c.perf_len = (name == "perf_fir_wr256") ? 255 : 15;
        c.min_bpc  = (name == "perf_fir_rw") ? 0.0 : 0.5;
        c.min_sum_bpc = (name == "perf_fir_rw") ? 0.5 : 0.0;
        c.max_lost = 0.10;
      end
      "perf_free_wr", "perf_free_rd", "perf_free_itcm_wr", "perf_free_itcm_rd": begin
        // Both banks free: one beat per cycle
        c.perf_common();
        c.y_mode   = CoreOff;
        c.perf_wr  = (name == "perf_free_wr") || (name == "perf_free_itcm_wr");
        c.perf_rd  = !c.perf_wr;
        c.perf_tcm = (name == "perf_free_itcm_wr" || name == "perf_free_itcm_rd") ? 0 : 2;
        c.min_bpc  = 0.95;
      end
      "perf_starve_wr", "perf_starve_rd": begin
        // The core takes bank 0 of the Y DTCM every cycle: the slave lives on forced slots there
        c.perf_common();
        c.y_mode   = CoreOne;
        c.perf_wr  = (name == "perf_starve_wr");
        c.perf_rd  = !c.perf_wr;
        c.max_lost = 0.10;
        // A refused slave request is served by its eleventh cycle (one bank-0 word per beat)
        c.min_bpc  = 0.09;
      end
      default: ;
    endcase
    return c;
  endfunction
endclass
