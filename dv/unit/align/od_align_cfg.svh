// od_align_cfg: the knobs of one named seed of the align testbench. Probabilities are in units
// of 1/1000 per event (per line, per instruction or per cycle as named). by_name() holds the
// fixed list of named seeds; run.sh runs every name of names().
class od_align_cfg;
  string       name;
  bit [63:0]   seed;
  int unsigned cycles        = 20000;
  int unsigned p_line        = 800;  // per cycle: the fetch side writes a line when it may
  int unsigned p_rvc         = 500;  // per instruction: 16-bit (else 32-bit)
  int unsigned p_illegal     = 100;  // per 16-bit instruction: drawn from the illegal encodings
  int unsigned p_taken       = 150;  // per line: predicted taken at an instruction end
  int unsigned p_taken_first = 0;    // per taken line: taken at a 32-bit first parcel instead
  int unsigned p_loop_end    = 200;  // per taken line: carries loop-end marks
  int unsigned p_split       = 30;   // per line: truncated, the rest written again (refetch)
  int unsigned p_fault       = 30;   // per line: instruction access fault (zero data)
  int unsigned p_flush       = 20;   // per cycle: redirect
  int unsigned p_reset       = 0;    // per cycle: reset pulse under traffic
  int unsigned p_stall       = 250;  // per cycle: decode consumes nothing
  int unsigned p_partial     = 300;  // per cycle: decode consumes fewer than offered
  int unsigned segment       = 0;    // throughput seeds: cycles between forced redirects
  bit          thru          = 1'b0; // check two instructions per cycle after warm-up
  bit          need_events   = 1'b1; // the seed must have produced every listed event

  static function void names(ref string list[$]);
    list = '{"mix_a", "mix_b", "rvc_heavy", "wide_heavy", "taken_dense", "flush_dense",
             "fault_dense", "stall_dense", "line_starved", "inconsistent", "reset_traffic",
             "thru32", "thrumix"};
  endfunction

  static function od_align_cfg by_name(string name);
    od_align_cfg c;
    c      = new();
    c.name = name;
    c.seed = od_align_rng::hash({"od_align/", name});
    case (name)
      "mix_a": begin
      end
      "mix_b": begin
        c.p_line    = 650;
        c.p_rvc     = 400;
        c.p_taken   = 250;
        c.p_stall   = 150;
        c.p_flush   = 10;
        c.p_fault   = 50;
        c.p_split   = 60;
      end
      "rvc_heavy": begin
        c.p_rvc     = 900;
        c.p_illegal = 200;
      end
      "wide_heavy": begin
        c.p_rvc     = 120;
        c.p_taken   = 200;
      end
      "taken_dense": begin
        c.p_taken    = 600;
        c.p_loop_end = 400;
      end
      "flush_dense": begin
        c.p_flush = 120;
        c.p_line  = 900;
      end
      "fault_dense": begin
        c.p_fault = 250;
        c.p_rvc   = 250;
        c.p_taken = 200;
      end
      "stall_dense": begin
        c.p_stall   = 700;
        c.p_line    = 950;
      end
      "line_starved": begin
        c.p_line    = 250;
        c.p_stall   = 50;
        c.p_partial = 100;
      end
      "inconsistent": begin
        c.p_taken       = 300;
        c.p_taken_first = 400;
        c.p_split       = 200;
      end
      "reset_traffic": begin
        c.p_reset = 8;
        c.p_flush = 10;
      end
      "thru32", "thrumix": begin
        c.cycles        = 8000;
        c.p_line        = 1000;
        c.p_rvc         = (name == "thru32") ? 0 : 500;
        c.p_illegal     = 0;
        c.p_taken       = 0;
        c.p_split       = 0;
        c.p_fault       = 0;
        c.p_flush       = 0;
        c.p_stall       = 0;
        c.p_partial     = 0;
        c.segment       = 400;
        c.thru          = 1'b1;
        c.need_events   = 1'b0;
      end
      default: return null;
    endcase
    return c;
  endfunction
endclass
