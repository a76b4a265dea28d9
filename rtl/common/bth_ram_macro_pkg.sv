// SRAM macro shapes and tiling

package bth_ram_macro_pkg;

  typedef enum logic {
    RAM_SINGLE_PORT,
    RAM_TWO_PORT
  } ram_kind_e;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } shape_t;

  localparam int unsigned SP_SHAPES = 18;
  localparam int unsigned TP_SHAPES = 10;

  // One-port macro shapes, area in square micrometres from the LEF outlines
  function automatic shape_t sp_shape(int unsigned index);
    case (index)
      0: return '{depth: 64, width: 64, area: 50489};
      1: return '{depth: 256, width: 8, area: 17547};
      2: return '{depth: 256, width: 16, area: 28127};
      3: return '{depth: 256, width: 32, area: 49488};
      4: return '{depth: 256, width: 48, area: 70850};
      5: return '{depth: 256, width: 64, area: 93180};
      6: return '{depth: 512, width: 8, area: 26138};
      7: return '{depth: 512, width: 16, area: 45309};
      8: return '{depth: 512, width: 32, area: 79720};
      9: return '{depth: 512, width: 64, area: 150102};
      10: return '{depth: 1024, width: 8, area: 49419};
      11: return '{depth: 1024, width: 16, area: 79674};
      12: return '{depth: 1024, width: 32, area: 140183};
      13: return '{depth: 1024, width: 64, area: 263946};
      14: return '{depth: 2048, width: 64, area: 491634};
      15: return '{depth: 4096, width: 8, area: 146413};
      16: return '{depth: 4096, width: 16, area: 257608};
      default: return '{depth: 8192, width: 32, area: 939915};
    endcase
  endfunction

  // Two-port macro shapes, area in square micrometres from the LEF outlines
  function automatic shape_t tp_shape(int unsigned index);
    case (index)
      0: return '{depth: 64, width: 22, area: 39384};
      1: return '{depth: 64, width: 32, area: 52621};
      2: return '{depth: 256, width: 8, area: 38148};
      3: return '{depth: 256, width: 16, area: 57521};
      4: return '{depth: 256, width: 32, area: 96267};
      5: return '{depth: 512, width: 8, area: 57397};
      6: return '{depth: 512, width: 16, area: 88482};
      7: return '{depth: 512, width: 32, area: 150650};
      8: return '{depth: 1024, width: 16, area: 155154};
      default: return '{depth: 1024, width: 32, area: 264167};
    endcase
  endfunction

  function automatic shape_t shape_of(ram_kind_e kind, int unsigned index);
    return (kind == RAM_TWO_PORT) ? tp_shape(index) : sp_shape(index);
  endfunction

  function automatic int unsigned tiling_area(ram_kind_e kind, int unsigned index,
                                              int unsigned depth, int unsigned width);
    shape_t shape;
    shape = shape_of(kind, index);
    return ((depth + shape.depth - 1) / shape.depth) * ((width + shape.width - 1) / shape.width) *
        shape.area;
  endfunction

  // Pick the tiling of least total area, the first shape on a tie
  function automatic int unsigned best_shape(ram_kind_e kind, int unsigned depth,
                                             int unsigned width);
    int unsigned shapes;
    int unsigned best;
    shapes = (kind == RAM_TWO_PORT) ? TP_SHAPES : SP_SHAPES;
    best = 0;
    for (int unsigned index = 1; index < shapes; index++) begin
      if (tiling_area(kind, index, depth, width) < tiling_area(kind, best, depth, width)) begin
        best = index;
      end
    end
    return best;
  endfunction

endpackage
