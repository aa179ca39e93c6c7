// Macro shapes and tiling

package hnl_ram_pkg;

  // Arrays up to this size stay in registers
  localparam int REGISTER_BITS_MAX = 4096;

  typedef struct packed {
    int depth;
    int width;
    int footprint;
  } hnl_ram_shape_t;

  localparam int SHAPES_MAX = 9;

  typedef hnl_ram_shape_t hnl_ram_shape_table_t[SHAPES_MAX];

  // Register file shapes, 1R1W with a bit mask
  localparam int REGFILE_128X64 = 0;
  localparam int REGFILE_64X64 = 1;
  localparam int REGFILE_32X46 = 2;
  localparam int REGFILE_SHAPES = 3;

  // SRAM shapes, one port without a mask
  localparam int SRAM_64X21 = 0;
  localparam int SRAM_64X25 = 1;
  localparam int SRAM_64X28 = 2;
  localparam int SRAM_64X256 = 3;
  localparam int SRAM_128X64 = 4;
  localparam int SRAM_256X32 = 5;
  localparam int SRAM_256X34 = 6;
  localparam int SRAM_256X256 = 7;
  localparam int SRAM_2048X39 = 8;
  localparam int SRAM_SHAPES = 9;

  // Footprints are in hundredths of a square micron and include the 10 um
  // halo that the layout keeps on every side of a macro (MACRO_PLACE_HALO),
  // so they must follow that setting. Entries follow the shape indices above.
  localparam hnl_ram_shape_table_t REGFILE_SHAPE_TABLE = '{
      '{depth: 128, width: 64, footprint: 152010},
      '{depth: 64, width: 64, footprint: 136128},
      '{depth: 32, width: 46, footprint: 95974},
      '{depth: 1, width: 1, footprint: 0},
      '{depth: 1, width: 1, footprint: 0},
      '{depth: 1, width: 1, footprint: 0},
      '{depth: 1, width: 1, footprint: 0},
      '{depth: 1, width: 1, footprint: 0},
      '{depth: 1, width: 1, footprint: 0}
  };

  localparam hnl_ram_shape_table_t SRAM_SHAPE_TABLE = '{
      '{depth: 64, width: 21, footprint: 79591},
      '{depth: 64, width: 25, footprint: 86086},
      '{depth: 64, width: 28, footprint: 90038},
      '{depth: 64, width: 256, footprint: 355710},
      '{depth: 128, width: 64, footprint: 152755},
      '{depth: 256, width: 32, footprint: 175832},
      '{depth: 256, width: 34, footprint: 179366},
      '{depth: 256, width: 256, footprint: 553800},
      '{depth: 2048, width: 39, footprint: 752558}
  };

  function automatic int tiles(int size, int tile);
    return (size + tile - 1) / tile;
  endfunction

  function automatic int macro_count(int depth, int width, int macro_depth, int macro_width);
    return tiles(depth, macro_depth) * tiles(width, macro_width);
  endfunction

  // Pick the shape of least footprint for a depth and width
  function automatic int best_shape(int depth, int width, hnl_ram_shape_table_t shape_table,
                                    int shapes);
    int best;
    int cost;
    int best_cost;
    best = 0;
    best_cost = 0;
    for (int shape = 0; shape < shapes; shape++) begin
      cost = macro_count(depth, width, shape_table[shape].depth, shape_table[shape].width) *
          shape_table[shape].footprint;
      if (shape == 0 || cost < best_cost) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
