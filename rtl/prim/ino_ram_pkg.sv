// ============================================================================
// ino_ram_pkg.sv : ASAP7 SRAM macro table and tiling choice
// ============================================================================

package ino_ram_pkg;

  // ==========================================================================
  // Mapping limit
  // ==========================================================================
  // Arrays up to this many bits stay in flops
  localparam int RAM_FLOP_MAX_BITS = 4096;

  // Output bits behind one set of triplicated read selects of a macro tiling
  localparam int SELECT_SLICE_W = 16;

  // Bits of a flop array word behind one copy of its write enable
  localparam int WRITE_SLICE_W = 16;

  // ==========================================================================
  // Macro table
  // ==========================================================================
  // Sizes in units of 10 nm from the platform LEF files
  localparam int RAM_MACROS = 9;

  typedef enum int {
    FAKERAM7_2048X39 = 0,
    FAKERAM7_256X256 = 1,
    FAKERAM7_64X256  = 2,
    FAKERAM7_256X34  = 3,
    FAKERAM7_256X32  = 4,
    FAKERAM7_128X64  = 5,
    FAKERAM7_64X28   = 6,
    FAKERAM7_64X25   = 7,
    FAKERAM7_64X21   = 8
  } ram_macro_e;

  typedef struct packed {
    int words;
    int width;
    int size_x;
    int size_y;
  } ram_macro_t;

  localparam ram_macro_t [RAM_MACROS-1:0] MACROS = '{
      FAKERAM7_64X21: '{words: 64, width: 21, size_x: 551, size_y: 1120},
      FAKERAM7_64X25: '{words: 64, width: 25, size_x: 1311, size_y: 600},
      FAKERAM7_64X28: '{words: 64, width: 28, size_x: 1463, size_y: 600},
      FAKERAM7_128X64: '{words: 128, width: 64, size_x: 1672, size_y: 2160},
      FAKERAM7_256X32: '{words: 256, width: 32, size_x: 836, size_y: 4200},
      FAKERAM7_256X34: '{words: 256, width: 34, size_x: 893, size_y: 4200},
      FAKERAM7_64X256: '{words: 64, width: 256, size_x: 3325, size_y: 4680},
      FAKERAM7_256X256: '{words: 256, width: 256, size_x: 3325, size_y: 8400},
      FAKERAM7_2048X39: '{words: 2048, width: 39, size_x: 2033, size_y: 16660}
  };

  // Placement halo on every side, 2 um
  localparam int RAM_HALO = 200;

  // ==========================================================================
  // Tiling
  // ==========================================================================
  function automatic int ram_ceil_div(input int num, input int den);
    return (num + den - 1) / den;
  endfunction

  function automatic longint ram_tiling_area(input int macro, input int words, input int width);
    longint tiles;
    longint tile_area;
    tiles = longint'(ram_ceil_div(words, MACROS[macro].words)) *
        longint'(ram_ceil_div(width, MACROS[macro].width));
    tile_area = (longint'(MACROS[macro].size_x) + longint'(2 * RAM_HALO))
                * (longint'(MACROS[macro].size_y) + longint'(2 * RAM_HALO));
    return tiles * tile_area;
  endfunction

  // Macro whose tiling, halo included, takes the least area
  function automatic int ram_macro_choice(input int words, input int width);
    int best;
    best = 0;
    for (int macro = 1; macro < RAM_MACROS; macro++) begin
      if (ram_tiling_area(macro, words, width) < ram_tiling_area(best, words, width)) begin
        best = macro;
      end
    end
    return best;
  endfunction

endpackage
