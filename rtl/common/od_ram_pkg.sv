// od_ram_pkg: elaboration-time arithmetic shared by the RAM wrappers (od_ram_1p, od_ram_1r1w)
// for tiling an array onto ASAP7 macros. Function: constant functions only; no logic.
package od_ram_pkg;

  localparam int unsigned HaloNm = 2000;  // placement halo on each side of a macro, nm

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // Footprint in nm^2, halo included, of a depth x width array tiled onto macros of
  // mdepth x mwidth words with an x_nm x y_nm outline (64-bit arithmetic, elaboration only).
  function automatic longint unsigned tile_area(int unsigned depth, int unsigned width,
                                                int unsigned mdepth, int unsigned mwidth,
                                                int unsigned x_nm, int unsigned y_nm);
    return 64'(ceil_div(depth, mdepth)) * 64'(ceil_div(width, mwidth)) *
        (64'(x_nm) + 64'(2 * HaloNm)) * (64'(y_nm) + 64'(2 * HaloNm));
  endfunction

endpackage
