// od_tcm_cfg: the knobs of one named seed of the TCM testbench. Probabilities are per mille per
// cycle unless named otherwise. by_name() holds the fixed list; names() lists the seeds that
// apply to the variant under test (run.sh runs all of them).
class od_tcm_cfg;
  string       name;
  bit [63:0]   seed;
  int unsigned cycles       = 20000;
  int unsigned p_core       = 400;   // core read presented (DTCM: when core_gnt_o allows it)
  bit          core_fir     = 1'b0;  // core reads consecutive words (alternating banks)
  bit          core_one_bank = 1'b0;  // core reads bank 0 only (one bank taken every cycle)
  int unsigned p_fetch      = 0;     // ITCM fetch request
  bit          fetch_seq    = 1'b0;  // fetch walks consecutive lines
  int unsigned p_store      = 150;   // a store enters the store buffer
  int unsigned p_store_full = 300;   // per store: all byte enables
  int unsigned p_beat       = 150;   // the AXI slave takes a beat
  int unsigned p_slv_write  = 500;   // per beat: write
  int unsigned p_slv_part   = 300;   // per written word: partial strobes
  int unsigned p_slv_narrow = 200;   // per beat: one word only (DTCM)
  int unsigned p_slv_delay  = 100;   // per cycle: the slave holds back its next request
  int unsigned p_dbg        = 30;    // debug request
  int unsigned p_dbg_write  = 500;   // per debug request: write
  int unsigned p_dbg_part   = 600;   // per debug write: partial
  int unsigned window_max   = 0;     // most forced cycles allowed in limit + 1 (0: not checked)
  int unsigned p_limit      = 0;     // limit write
  int unsigned p_ext_force  = 0;     // another arbiter's starve_o
  int unsigned p_reset      = 0;     // reset pulse under traffic
  int unsigned p_hot        = 850;   // per address: from the small set of hot words
  bit          free_bank    = 1'b0;  // directed: the slave must get every bank the core leaves

  static function void names(ref string list[$]);
    if (IsItcm) begin
      list = '{"itcm_mixed", "itcm_fetch_stream", "itcm_partial", "itcm_starve", "itcm_limits",
               "itcm_free_bank", "itcm_reset"};
    end else begin
      list = '{"mixed", "core_heavy", "drain_full", "partial_rmw", "limits", "ext_force",
               "free_bank_wr", "free_bank_rd", "reset_traffic", "no_core", "pw_stream",
               "pw_contest"};
    end
  endfunction

  static function od_tcm_cfg by_name(string name);
    od_tcm_cfg c;
    c      = new();
    c.name = name;
    c.seed = od_tcm_rng::hash({"od_tcm/", Variant, "/", name});
    case (name)
      "mixed", "itcm_mixed": begin
        c.p_fetch = IsItcm ? 400 : 0;
      end
      "core_heavy": begin
        c.p_core = 950;
        c.p_beat = 400;
        c.p_dbg  = 60;
      end
      "drain_full": begin
        c.p_store = 700;
        c.p_core  = 700;
        c.p_beat  = 300;
      end
      "partial_rmw", "itcm_partial": begin
        c.p_store_full = 100;
        c.p_slv_part   = 800;
        c.p_slv_write  = 700;
        c.p_core       = 600;
        c.p_fetch      = IsItcm ? 500 : 0;
        c.p_hot        = 980;
        c.p_dbg        = 80;
      end
      "limits", "itcm_limits": begin
        c.p_limit = 4;
        c.p_core  = 900;
        c.p_fetch = IsItcm ? 900 : 0;
        c.p_beat  = 400;
      end
      "ext_force": begin
        c.p_ext_force = 40;
        c.p_limit     = 2;
        c.p_core      = 800;
        c.p_beat      = 400;
      end
      "free_bank_wr", "free_bank_rd", "itcm_free_bank": begin
        c.cycles      = 6000;
        c.p_core      = IsItcm ? 0 : 1000;
        c.core_fir    = 1'b1;
        c.p_fetch     = IsItcm ? 1000 : 0;
        c.fetch_seq   = 1'b1;
        c.p_store     = 0;
        c.p_dbg       = 0;
        c.p_beat      = 1000;
        c.p_slv_write = (name == "free_bank_rd") ? 0 : 1000;
        c.p_slv_part  = 0;
        c.p_slv_narrow = 0;
        c.p_slv_delay = 0;
        c.free_bank   = 1'b1;
      end
      "reset_traffic", "itcm_reset": begin
        c.p_reset     = 6;
        c.p_store     = 400;
        c.p_store_full = 200;
        c.p_slv_part  = 600;
        c.p_fetch     = IsItcm ? 400 : 0;
        c.p_limit     = 2;
      end
      // The core reads bank 0 in every cycle and the slave streams partial writes into it (the
      // slave alone: at most two forced cycles in limit + 1), or debug partial writes contend
      // at the same bank (at most four)
      "pw_stream", "pw_contest": begin
        c.p_core        = 1000;
        c.core_one_bank = 1'b1;
        c.p_store       = 0;
        c.p_beat        = 1000;
        c.p_slv_write   = 1000;
        c.p_slv_part    = 1000;
        c.p_slv_narrow  = 1000;
        c.p_slv_delay   = 0;
        c.p_dbg         = (name == "pw_contest") ? 1000 : 0;
        c.p_dbg_write   = 1000;
        c.p_dbg_part    = 1000;
        c.window_max    = (name == "pw_contest") ? 4 : 2;
      end
      "no_core": begin
        c.p_core  = 0;
        c.p_store = 400;
        c.p_beat  = 400;
        c.p_dbg   = 300;
      end
      "itcm_fetch_stream": begin
        c.p_fetch   = 950;
        c.fetch_seq = 1'b1;
        c.p_core    = 150;
        c.p_beat    = 300;
      end
      "itcm_starve": begin
        c.p_fetch = 1000;
        c.p_core  = 300;
        c.p_beat  = 500;
        c.p_store = 300;
      end
      default: return null;
    endcase
    return c;
  endfunction
endclass
