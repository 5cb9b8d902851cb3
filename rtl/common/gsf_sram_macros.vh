// ============================================================================
// gsf_sram_macros.vh
// SG13G2 SRAM macro list and tile choice
// ============================================================================

// Included inside gsf_sram_1p and gsf_sram_2p. A macro is named by its index
// in these tables. The tile choice takes the macro that gives the smallest
// total macro area (square micrometres, from the LEF outlines), then the
// fewest macros.

// ----------------------------------------------------------------------------
// Single-port macros
// ----------------------------------------------------------------------------
localparam SRAM_1P_COUNT = 17;

function integer sram_1p_depth;
  input integer select;
  begin
    case (select)
      0:       sram_1p_depth = 64;
      1, 2, 3, 4, 5: sram_1p_depth = 256;
      6, 7, 8, 9: sram_1p_depth = 512;
      10, 11, 12, 13: sram_1p_depth = 1024;
      14:      sram_1p_depth = 2048;
      default: sram_1p_depth = 4096;
    endcase
  end
endfunction

function integer sram_1p_width;
  input integer select;
  begin
    case (select)
      0, 5, 9, 13, 14: sram_1p_width = 64;
      1, 6, 10, 15: sram_1p_width = 8;
      2, 7, 11, 16: sram_1p_width = 16;
      4:       sram_1p_width = 48;
      default: sram_1p_width = 32;
    endcase
  end
endfunction

function integer sram_1p_area;
  input integer select;
  begin
    case (select)
      0: sram_1p_area = 50489;  // 64x64
      1: sram_1p_area = 17547;  // 256x8
      2: sram_1p_area = 28127;  // 256x16
      3: sram_1p_area = 49488;  // 256x32
      4: sram_1p_area = 70850;  // 256x48
      5: sram_1p_area = 93181;  // 256x64
      6: sram_1p_area = 26138;  // 512x8
      7: sram_1p_area = 45309;  // 512x16
      8: sram_1p_area = 79720;  // 512x32
      9: sram_1p_area = 150102;  // 512x64
      10: sram_1p_area = 49419;  // 1024x8
      11: sram_1p_area = 79674;  // 1024x16
      12: sram_1p_area = 140183;  // 1024x32
      13: sram_1p_area = 263946;  // 1024x64
      14: sram_1p_area = 491634;  // 2048x64
      15: sram_1p_area = 146413;  // 4096x8
      default: sram_1p_area = 257609;  // 4096x16
    endcase
  end
endfunction

// ----------------------------------------------------------------------------
// Two-port macros
// ----------------------------------------------------------------------------
localparam SRAM_2P_COUNT = 8;

function integer sram_2p_depth;
  input integer select;
  begin
    case (select)
      0, 1, 2: sram_2p_depth = 256;
      3, 4, 5: sram_2p_depth = 512;
      default: sram_2p_depth = 1024;
    endcase
  end
endfunction

function integer sram_2p_width;
  input integer select;
  begin
    case (select)
      0, 3:    sram_2p_width = 8;
      1, 4, 6: sram_2p_width = 16;
      default: sram_2p_width = 32;
    endcase
  end
endfunction

function integer sram_2p_area;
  input integer select;
  begin
    case (select)
      0: sram_2p_area = 38148;  // 256x8
      1: sram_2p_area = 57521;  // 256x16
      2: sram_2p_area = 96267;  // 256x32
      3: sram_2p_area = 57397;  // 512x8
      4: sram_2p_area = 88482;  // 512x16
      5: sram_2p_area = 150650;  // 512x32
      6: sram_2p_area = 155154;  // 1024x16
      default: sram_2p_area = 264167;  // 1024x32
    endcase
  end
endfunction

// ----------------------------------------------------------------------------
// Tile choice
// ----------------------------------------------------------------------------
function integer sram_tile_count;
  input integer depth;
  input integer width;
  input integer macro_depth;
  input integer macro_width;
  begin
    sram_tile_count = ((depth + macro_depth - 1) / macro_depth) *
        ((width + macro_width - 1) / macro_width);
  end
endfunction

function integer sram_select;
  input integer two_port;
  input integer depth;
  input integer width;
  integer candidate;
  integer count;
  integer macro_depth;
  integer macro_width;
  integer area;
  integer tiles;
  integer best_area;
  integer best_tiles;
  begin
    sram_select = 0;
    best_area   = 0;
    best_tiles  = 0;
    count       = two_port != 0 ? SRAM_2P_COUNT : SRAM_1P_COUNT;
    for (candidate = 0; candidate < count; candidate = candidate + 1) begin
      macro_depth = two_port != 0 ? sram_2p_depth(candidate) : sram_1p_depth(candidate);
      macro_width = two_port != 0 ? sram_2p_width(candidate) : sram_1p_width(candidate);
      tiles = sram_tile_count(depth, width, macro_depth, macro_width);
      area = tiles * (two_port != 0 ? sram_2p_area(candidate) : sram_1p_area(candidate));
      if (candidate == 0 || area < best_area || (area == best_area && tiles < best_tiles)) begin
        sram_select = candidate;
        best_area   = area;
        best_tiles  = tiles;
      end
    end
  end
endfunction
