package kyl_ram_pkg;

  localparam int unsigned RAM_FLOP_LIMIT = 4096;
  localparam int unsigned RAM_MAX_TILES = 256;

  typedef enum logic {
    RAM_ONE_PORT,
    RAM_TWO_PORT
  } ram_kind_e;

  localparam int unsigned NUM_MACROS_1P = 15;
  localparam int unsigned NUM_MACROS_2P = 3;

  function automatic int unsigned macro_count(ram_kind_e kind);
    return (kind == RAM_TWO_PORT) ? NUM_MACROS_2P : NUM_MACROS_1P;
  endfunction

  // one-port macros
  function automatic int unsigned macro_1p_width(int unsigned index);
    case (index)
      0: return 256;
      1: return 256;
      2: return 39;
      3: return 32;
      4: return 34;
      5: return 64;
      6: return 21;
      7: return 25;
      8: return 28;
      9: return 128;
      10: return 64;
      11: return 46;
      12: return 8;
      13: return 20;
      default: return 22;
    endcase
  endfunction

  function automatic int unsigned macro_1p_depth(int unsigned index);
    case (index)
      0: return 256;
      1: return 64;
      2: return 2048;
      3: return 256;
      4: return 256;
      5: return 128;
      6: return 64;
      7: return 64;
      8: return 64;
      9: return 256;
      10: return 256;
      11: return 32;
      12: return 512;
      13: return 64;
      default: return 64;
    endcase
  endfunction

  // footprint with the 2 um placement halo, in 0.001 um2
  function automatic longint unsigned macro_1p_area(int unsigned index);
    case (index)
      0: return 3278000;  // fakeram7_256x256
      1: return 1892300;  // fakeram7_64x256
      2: return 4150698;  // fakeram7_2048x39
      3: return 568560;  // fakeram7_256x32
      4: return 594780;  // fakeram7_256x34
      5: return 530432;  // fakeram7_128x64
      6: return 144552;  // fakeram7_64x21
      7: return 171100;  // fakeram7_64x25
      8: return 186300;  // fakeram7_64x28
      9: return 1823360;  // fakeram_256x128
      10: return 953120;  // fakeram_256x64
      11: return 153216;  // fakeram_32x46
      12: return 376280;  // fakeram_512x8
      13: return 141664;  // fakeram_64x20
      default: return 150328;  // fakeram_64x22
    endcase
  endfunction

  // register files
  function automatic int unsigned macro_2p_width(int unsigned index);
    case (index)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned macro_2p_depth(int unsigned index);
    case (index)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic longint unsigned macro_2p_area(int unsigned index);
    case (index)
      0: return 464736;  // fakeregfile_128x64
      1: return 395520;  // fakeregfile_64x64
      default: return 209664;  // fakeregfile_32x46
    endcase
  endfunction

  function automatic int unsigned macro_width(ram_kind_e kind, int unsigned index);
    return (kind == RAM_TWO_PORT) ? macro_2p_width(index) : macro_1p_width(index);
  endfunction

  function automatic int unsigned macro_depth(ram_kind_e kind, int unsigned index);
    return (kind == RAM_TWO_PORT) ? macro_2p_depth(index) : macro_1p_depth(index);
  endfunction

  function automatic longint unsigned macro_area(ram_kind_e kind, int unsigned index);
    return (kind == RAM_TWO_PORT) ? macro_2p_area(index) : macro_1p_area(index);
  endfunction

  function automatic int unsigned tile_count(ram_kind_e kind, int unsigned index,
                                             int unsigned width, int unsigned depth);
    return ((width + macro_width(kind, index) - 1) / macro_width(kind, index)) *
        ((depth + macro_depth(kind, index) - 1) / macro_depth(kind, index));
  endfunction

  // least total macro area, the first listed on a tie
  function automatic int unsigned best_macro(ram_kind_e kind, int unsigned width,
                                             int unsigned depth);
    longint unsigned best_area;
    longint unsigned area;
    int unsigned best;
    best      = 0;
    best_area = longint'(tile_count(kind, 0, width, depth)) * macro_area(kind, 0);
    for (int unsigned index = 1; index < macro_count(kind); index++) begin
      area = longint'(tile_count(kind, index, width, depth)) * macro_area(kind, index);
      if (area < best_area) begin
        best      = index;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
