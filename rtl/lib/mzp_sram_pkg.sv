// SRAM macro selection

package mzp_sram_pkg;

  // Arrays up to this size stay in flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
  } mzp_sram_shape_t;

  localparam int unsigned NUM_1P_SHAPES = 18;
  localparam int unsigned NUM_2P_SHAPES = 10;

  // Single-port shapes and their areas in square microns
  function automatic mzp_sram_shape_t shape_1p(int unsigned index);
    case (index)
      0: return '{depth: 64, width: 64};
      1: return '{depth: 256, width: 8};
      2: return '{depth: 256, width: 16};
      3: return '{depth: 256, width: 32};
      4: return '{depth: 256, width: 48};
      5: return '{depth: 256, width: 64};
      6: return '{depth: 512, width: 8};
      7: return '{depth: 512, width: 16};
      8: return '{depth: 512, width: 32};
      9: return '{depth: 512, width: 64};
      10: return '{depth: 1024, width: 8};
      11: return '{depth: 1024, width: 16};
      12: return '{depth: 1024, width: 32};
      13: return '{depth: 1024, width: 64};
      14: return '{depth: 2048, width: 64};
      15: return '{depth: 4096, width: 8};
      16: return '{depth: 4096, width: 16};
      default: return '{depth: 8192, width: 32};
    endcase
  endfunction

  function automatic int unsigned area_1p(int unsigned index);
    case (index)
      0: return 50489;
      1: return 17547;
      2: return 28127;
      3: return 49489;
      4: return 70850;
      5: return 93181;
      6: return 26138;
      7: return 45309;
      8: return 79720;
      9: return 150102;
      10: return 49419;
      11: return 79674;
      12: return 140183;
      13: return 263946;
      14: return 491634;
      15: return 146413;
      16: return 257609;
      default: return 939915;
    endcase
  endfunction

  // Two-port shapes and their areas in square microns
  function automatic mzp_sram_shape_t shape_2p(int unsigned index);
    case (index)
      0: return '{depth: 64, width: 22};
      1: return '{depth: 64, width: 32};
      2: return '{depth: 256, width: 8};
      3: return '{depth: 256, width: 16};
      4: return '{depth: 256, width: 32};
      5: return '{depth: 512, width: 8};
      6: return '{depth: 512, width: 16};
      7: return '{depth: 512, width: 32};
      8: return '{depth: 1024, width: 16};
      default: return '{depth: 1024, width: 32};
    endcase
  endfunction

  function automatic int unsigned area_2p(int unsigned index);
    case (index)
      0: return 39384;
      1: return 52621;
      2: return 38148;
      3: return 57521;
      4: return 96267;
      5: return 57397;
      6: return 88482;
      7: return 150650;
      8: return 155154;
      default: return 264167;
    endcase
  endfunction

  function automatic longint unsigned tile_count(int unsigned depth, int unsigned width,
                                                 mzp_sram_shape_t shape);
    longint unsigned rows;
    longint unsigned columns;
    rows = (64'(depth) + 64'(shape.depth) - 1) / 64'(shape.depth);
    columns = (64'(width) + 64'(shape.width) - 1) / 64'(shape.width);
    return rows * columns;
  endfunction

  // Pick the shape whose tiling has the least macro area
  function automatic mzp_sram_shape_t pick_1p(int unsigned depth, int unsigned width);
    mzp_sram_shape_t best;
    longint unsigned best_area;
    longint unsigned area;
    best = shape_1p(0);
    best_area = tile_count(depth, width, best) * area_1p(0);
    for (int unsigned i = 1; i < NUM_1P_SHAPES; i++) begin
      area = tile_count(depth, width, shape_1p(i)) * area_1p(i);
      if (area < best_area) begin
        best = shape_1p(i);
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic mzp_sram_shape_t pick_2p(int unsigned depth, int unsigned width);
    mzp_sram_shape_t best;
    longint unsigned best_area;
    longint unsigned area;
    best = shape_2p(0);
    best_area = tile_count(depth, width, best) * area_2p(0);
    for (int unsigned i = 1; i < NUM_2P_SHAPES; i++) begin
      area = tile_count(depth, width, shape_2p(i)) * area_2p(i);
      if (area < best_area) begin
        best = shape_2p(i);
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic bit use_flops(int unsigned depth, int unsigned width);
    return depth * width <= FLOP_MAX_BITS;
  endfunction

endpackage
