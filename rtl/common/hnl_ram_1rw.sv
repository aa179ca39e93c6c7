// Single-port RAM wrapper

module hnl_ram_1rw #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

  localparam int REGISTER_BITS_MAX = 4096;
  localparam int NUM_SHAPES = 9;

`ifdef HNL_ASIC_MACROS
  localparam bit MACROS_AVAILABLE = 1'b1;
`else
  localparam bit MACROS_AVAILABLE = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_AVAILABLE && (DEPTH * WIDTH > REGISTER_BITS_MAX);

  // SRAM shapes
  function automatic int shape_depth(int shape);
    case (shape)
      0: return 64;
      1: return 64;
      2: return 64;
      3: return 64;
      4: return 128;
      5: return 256;
      6: return 256;
      7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int shape_width(int shape);
    case (shape)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      default: return 39;
    endcase
  endfunction

  // Footprints are in hundredths of a square micron and include the 2 um
  // placement halo on every side, so fewer large macros win over many small.
  function automatic int shape_footprint(int shape);
    case (shape)
      0: return 14455;
      1: return 17110;
      2: return 18630;
      3: return 189230;
      4: return 53043;
      5: return 56856;
      6: return 59478;
      7: return 327800;
      default: return 415070;
    endcase
  endfunction

  function automatic int tiles(int size, int tile);
    return (size + tile - 1) / tile;
  endfunction

  function automatic int best_shape(int depth, int width);
    int best;
    int cost;
    int best_cost;
    best = 0;
    best_cost = 0;
    for (int shape = 0; shape < NUM_SHAPES; shape++) begin
      cost = tiles(depth, shape_depth(shape)) * tiles(width, shape_width(shape)) *
          shape_footprint(shape);
      if (shape == 0 || cost < best_cost) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  if (USE_MACROS) begin : g_macro
    localparam int SHAPE = best_shape(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = shape_depth(SHAPE);
    localparam int MACRO_WIDTH = shape_width(SHAPE);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = tiles(DEPTH, MACRO_DEPTH);
    localparam int COLUMNS = tiles(WIDTH, MACRO_WIDTH);
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] addr_local;
    logic [PADDED_W-1:0] wr_data_padded;
    logic [ROWS-1:0] en_rows;
    logic [ROWS-1:0][PADDED_W-1:0] rd_data_padded;

    // Split the address and pad data to whole macros
    assign addr_local = MACRO_ADDR_W'(i_addr);
    assign wr_data_padded = PADDED_W'(i_wr_data);

    if (ROWS > 1) begin : g_rows
      localparam int ROW_W = ADDR_W - MACRO_ADDR_W;

      logic [ROW_W-1:0] row_sel;
      logic [ROW_W-1:0] rd_row_r;

      assign row_sel = i_addr[ADDR_W-1:MACRO_ADDR_W];

      // Enable only the addressed row of macros
      for (genvar row = 0; row < ROWS; row++) begin : g_enable
        assign en_rows[row] = i_en && (row_sel == ROW_W'(row));
      end

      // Remember which row answers the read
      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          rd_row_r <= row_sel;
        end
      end

      // Guard the row index, which can pass the last row of an odd depth
      always_comb begin
        o_rd_data = '0;
        if (32'(rd_row_r) < ROWS) begin
          o_rd_data = rd_data_padded[rd_row_r][WIDTH-1:0];
        end
      end
    end else begin : g_single_row
      assign en_rows   = i_en;
      assign o_rd_data = rd_data_padded[0][WIDTH-1:0];
    end

    // Place the macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (SHAPE == 0) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk(i_clk),
              .ce_in(en_rows[row]),
              .we_in(i_we),
              .addr_in(addr_local),
              .wd_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == 1) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk(i_clk),
              .ce_in(en_rows[row]),
              .we_in(i_we),
              .addr_in(addr_local),
              .wd_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == 2) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk(i_clk),
              .ce_in(en_rows[row]),
              .we_in(i_we),
              .addr_in(addr_local),
              .wd_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == 3) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk(i_clk),
              .ce_in(en_rows[row]),
              .we_in(i_we),
              .addr_in(addr_local),
              .wd_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == 4) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk(i_clk),
              .ce_in(en_rows[row]),
              .we_in(i_we),
              .addr_in(addr_local),
              .wd_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == 5) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk(i_clk),
              .ce_in(en_rows[row]),
              .we_in(i_we),
              .addr_in(addr_local),
              .wd_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == 6) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk(i_clk),
              .ce_in(en_rows[row]),
              .we_in(i_we),
              .addr_in(addr_local),
              .wd_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == 7) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk(i_clk),
              .ce_in(en_rows[row]),
              .we_in(i_we),
              .addr_in(addr_local),
              .wd_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk(i_clk),
              .ce_in(en_rows[row]),
              .we_in(i_we),
              .addr_in(addr_local),
              .wd_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end else begin : g_registers
    logic [WIDTH-1:0] memory_r  [DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    // Write whole words, read one cycle later and hold otherwise
    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        memory_r[i_addr] <= i_wr_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rd_data_r <= '0;
        if (32'(i_addr) < DEPTH) begin
          rd_data_r <= memory_r[i_addr];
        end
      end
    end

    assign o_rd_data = rd_data_r;
  end

  // Assertions
`ifndef SYNTHESIS
  // Checks start at the second clock edge, because the first
  // edge samples control registers before a synchronous reset has loaded them.
  bit clock_started;

  initial clock_started = 1'b0;

  always @(posedge i_clk) clock_started <= 1'b1;

  a_enable_known :
  assert property (@(posedge i_clk) clock_started |-> !$isunknown(i_en))
  else $error("%m: enable is X");

  a_access_known :
  assert property (@(posedge i_clk) clock_started && i_en |-> !$isunknown({i_we, i_addr}))
  else $error("%m: write enable or address is X");

  a_addr_range :
  assert property (@(posedge i_clk) clock_started && i_en |-> int'(i_addr) < DEPTH)
  else $error("%m: address %0d is past depth %0d", i_addr, DEPTH);
`endif

endmodule
