// ASAP7 memory macros and the choice of macro for a RAM shape
package tpz_ram_macro_pkg;

  // Largest array kept in flops. Only the synthesis view of the wrappers reads it.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned FlopBitsMax = 4096;
  /* verilator lint_on UNUSEDPARAM */

  // Keep-out ring that macro placement leaves around every macro, in nm
  localparam longint unsigned HaloNm = 2000;

  // The first five have one port, the regfiles one read and one write port
  typedef enum int unsigned {
    Fakeram256x256,
    Fakeram64x256,
    Fakeram2048x39,
    Fakeram256x32,
    Fakeram128x64,
    Regfile128x64,
    Regfile64x64,
    Regfile32x46
  } macro_e;

  localparam int unsigned NumMacros = 8;

  function automatic bit macro_two_port(macro_e macro);
    return macro inside {Regfile128x64, Regfile64x64, Regfile32x46};
  endfunction

  function automatic int unsigned macro_depth(macro_e macro);
    case (macro)
      Fakeram256x256, Fakeram256x32: return 256;
      Fakeram2048x39: return 2048;
      Fakeram128x64, Regfile128x64: return 128;
      Fakeram64x256, Regfile64x64: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(macro_e macro);
    case (macro)
      Fakeram256x256, Fakeram64x256: return 256;
      Fakeram2048x39: return 39;
      Fakeram256x32: return 32;
      Fakeram128x64, Regfile128x64, Regfile64x64: return 64;
      default: return 46;
    endcase
  endfunction

  // Outline from the LEF, in nm
  function automatic longint unsigned macro_size_x(macro_e macro);
    case (macro)
      Fakeram256x256, Fakeram64x256: return 33250;
      Fakeram2048x39: return 20330;
      Fakeram128x64: return 16720;
      Fakeram256x32, Regfile128x64, Regfile64x64: return 8360;
      default: return 6080;
    endcase
  endfunction

  function automatic longint unsigned macro_size_y(macro_e macro);
    case (macro)
      Fakeram256x256: return 84000;
      Fakeram64x256: return 46800;
      Fakeram2048x39: return 166600;
      Fakeram256x32: return 42000;
      Fakeram128x64: return 21600;
      Regfile128x64: return 33600;
      Regfile64x64: return 28000;
      default: return 16800;
    endcase
  endfunction

  // Tile counts
  function automatic int unsigned tile_rows(macro_e macro, int unsigned depth);
    return (depth + macro_depth(macro) - 1) / macro_depth(macro);
  endfunction

  function automatic int unsigned tile_columns(macro_e macro, int unsigned width);
    return (width + macro_width(macro) - 1) / macro_width(macro);
  endfunction

  // We rank tilings by placed area with the halo included. Bare macro area is
  // nearly proportional to bits here, so without the halo the smallest macro
  // would win every shape and leave hundreds of macros to place.
  function automatic longint unsigned footprint(macro_e macro, int unsigned depth,
                                                int unsigned width);
    longint unsigned tiles;
    tiles = longint'(tile_rows(macro, depth)) * longint'(tile_columns(macro, width));
    return tiles * (macro_size_x(macro) + 2 * HaloNm) * (macro_size_y(macro) + 2 * HaloNm);
  endfunction

  // Ties go to the earlier macro in the list
  function automatic macro_e pick_macro(bit two_port, int unsigned depth, int unsigned width);
    macro_e best;
    macro_e candidate;
    longint unsigned best_area;
    longint unsigned area;
    best = two_port ? Regfile128x64 : Fakeram256x256;
    best_area = footprint(best, depth, width);
    for (int i = 0; i < NumMacros; i++) begin
      candidate = macro_e'(i);
      area = footprint(candidate, depth, width);
      if (macro_two_port(candidate) == two_port && area < best_area) begin
        best = candidate;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
