// od_mem_image: the program image of one test, read from the per-region files written by
// dv/sw/elf2img.py (PREFIX.itcm.hex, PREFIX.xdtcm.hex, PREFIX.ydtcm.hex, 32-bit words, '@'
// records relative to the region base). Words not in a file are zero. The same image is
// loaded into the design memories (backdoor) and into the reference model, so both start from
// identical memory contents over the whole of every TCM.
class od_mem_image;

  localparam int unsigned MAX_WORDS = 32768;   // 128 KB, the largest region od_cfg_check allows

  od_pkg::od_cfg_t cfg;
  bit [31:0]       itcm [MAX_WORDS];
  bit [31:0]       xdtcm[MAX_WORDS];
  bit [31:0]       ydtcm[MAX_WORDS];

  function new(od_pkg::od_cfg_t c);
    cfg = c;
  endfunction

  local function bit file_exists(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    $fclose(fd);
    return 1'b1;
  endfunction

  // Returns 0 and an explanation when a file is missing
  function bit load(string prefix, output string why);
    string f;
    foreach (itcm[i]) itcm[i] = 32'd0;
    foreach (xdtcm[i]) xdtcm[i] = 32'd0;
    foreach (ydtcm[i]) ydtcm[i] = 32'd0;
    f = {prefix, ".itcm.hex"};
    if (!file_exists(f)) begin
      why = {"missing image file ", f};
      return 1'b0;
    end
    $readmemh(f, itcm);
    f = {prefix, ".xdtcm.hex"};
    if (!file_exists(f)) begin
      why = {"missing image file ", f};
      return 1'b0;
    end
    $readmemh(f, xdtcm);
    f = {prefix, ".ydtcm.hex"};
    if (!file_exists(f)) begin
      why = {"missing image file ", f};
      return 1'b0;
    end
    $readmemh(f, ydtcm);
    return 1'b1;
  endfunction

  function int unsigned words(od_pkg::od_region_e r);
    case (r)
      od_pkg::REGION_ITCM: return cfg.itcm_bytes / 4;
      od_pkg::REGION_XDTCM: return cfg.xdtcm_bytes / 4;
      default: return cfg.ydtcm_bytes / 4;
    endcase
  endfunction

  function bit [31:0] base(od_pkg::od_region_e r);
    case (r)
      od_pkg::REGION_ITCM: return cfg.itcm_base;
      od_pkg::REGION_XDTCM: return cfg.xdtcm_base;
      default: return cfg.ydtcm_base;
    endcase
  endfunction

  function bit [31:0] word(od_pkg::od_region_e r, int unsigned idx);
    case (r)
      od_pkg::REGION_ITCM: return itcm[idx];
      od_pkg::REGION_XDTCM: return xdtcm[idx];
      default: return ydtcm[idx];
    endcase
  endfunction

  // Image word at a byte address inside a TCM (0 elsewhere)
  function bit [31:0] word_at(bit [31:0] addr);
    od_pkg::od_region_e r;
    r = od_pkg::addr_region(cfg, addr);
    if (!(r inside {od_pkg::REGION_ITCM, od_pkg::REGION_XDTCM, od_pkg::REGION_YDTCM}))
      return 32'd0;
    return word(r, (addr - base(r)) >> 2);
  endfunction

endclass
