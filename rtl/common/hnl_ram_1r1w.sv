// Two-port RAM wrapper

module hnl_ram_1r1w
  import hnl_ram_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ WIDTH-1:0] i_wr_mask
);

`ifdef HNL_ASIC_MACROS
  localparam bit MACROS_AVAILABLE = 1'b1;
`else
  localparam bit MACROS_AVAILABLE = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_AVAILABLE && (DEPTH * WIDTH > REGISTER_BITS_MAX);

  if (USE_MACROS) begin : g_macro
    localparam int SHAPE = best_shape(DEPTH, WIDTH, REGFILE_SHAPE_TABLE, REGFILE_SHAPES);
    localparam int MACRO_DEPTH = REGFILE_SHAPE_TABLE[SHAPE].depth;
    localparam int MACRO_WIDTH = REGFILE_SHAPE_TABLE[SHAPE].width;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = tiles(DEPTH, MACRO_DEPTH);
    localparam int COLUMNS = tiles(WIDTH, MACRO_WIDTH);
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] rd_local;
    logic [MACRO_ADDR_W-1:0] wr_local;
    logic [PADDED_W-1:0] wr_data_padded;
    logic [PADDED_W-1:0] wr_mask_padded;
    logic [ROWS-1:0] rd_en_rows;
    logic [ROWS-1:0] wr_en_rows;
    logic [ROWS-1:0][PADDED_W-1:0] rd_data_padded;
    logic [WIDTH-1:0] macro_rd_data;

    // Split addresses and pad data to whole macros
    assign rd_local = MACRO_ADDR_W'(i_rd_addr);
    assign wr_local = MACRO_ADDR_W'(i_wr_addr);
    assign wr_data_padded = PADDED_W'(i_wr_data);
    assign wr_mask_padded = PADDED_W'(i_wr_mask);

    if (ROWS > 1) begin : g_rows
      localparam int ROW_W = ADDR_W - MACRO_ADDR_W;

      logic [ROW_W-1:0] rd_row;
      logic [ROW_W-1:0] wr_row;
      logic [ROW_W-1:0] rd_row_r;

      assign rd_row = i_rd_addr[ADDR_W-1:MACRO_ADDR_W];
      assign wr_row = i_wr_addr[ADDR_W-1:MACRO_ADDR_W];

      // Enable only the addressed row of macros
      for (genvar row = 0; row < ROWS; row++) begin : g_enable
        assign rd_en_rows[row] = i_rd_en && (rd_row == ROW_W'(row));
        assign wr_en_rows[row] = i_wr_en && (wr_row == ROW_W'(row));
      end

      // Remember which row answers the read
      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          rd_row_r <= rd_row;
        end
      end

      // Guard the row index, which can pass the last row of an odd depth
      always_comb begin
        macro_rd_data = '0;
        if (32'(rd_row_r) < ROWS) begin
          macro_rd_data = rd_data_padded[rd_row_r][WIDTH-1:0];
        end
`ifndef SYNTHESIS
        // Pass on the X of a row index that no read has set yet
        if ($isunknown(rd_row_r)) begin
          macro_rd_data = 'x;
        end
`endif
      end
    end else begin : g_single_row
      assign rd_en_rows = i_rd_en;
      assign wr_en_rows = i_wr_en;
      assign macro_rd_data = rd_data_padded[0][WIDTH-1:0];
    end

    assign o_rd_data = macro_rd_data;

    // Place the macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (SHAPE == REGFILE_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk(i_clk),
              .ren_in(rd_en_rows[row]),
              .raddr_in(rd_local),
              .rdata_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(i_clk),
              .wen_in(wr_en_rows[row]),
              .waddr_in(wr_local),
              .wdata_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in(wr_mask_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == REGFILE_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk(i_clk),
              .ren_in(rd_en_rows[row]),
              .raddr_in(rd_local),
              .rdata_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(i_clk),
              .wen_in(wr_en_rows[row]),
              .waddr_in(wr_local),
              .wdata_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in(wr_mask_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk(i_clk),
              .ren_in(rd_en_rows[row]),
              .raddr_in(rd_local),
              .rdata_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(i_clk),
              .wen_in(wr_en_rows[row]),
              .waddr_in(wr_local),
              .wdata_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in(wr_mask_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end else begin : g_registers
    logic [WIDTH-1:0] memory_r  [DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    // Write the masked bits
    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
          if (i_wr_mask[bit_index]) begin
            memory_r[i_wr_addr][bit_index] <= i_wr_data[bit_index];
          end
        end
      end
    end

    // Read one cycle after the request
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= '0;
        if (32'(i_rd_addr) < DEPTH) begin
          rd_data_r <= memory_r[i_rd_addr];
        end
`ifndef SYNTHESIS
        // Return X for a read of the word being written, as the macros do.
        if (i_wr_en && (i_wr_addr == i_rd_addr)) begin
          rd_data_r <= 'x;
        end
`endif
      end
`ifndef SYNTHESIS
      // Return X after a cycle without a read, as the macros do, so that no
      // user can rely on the data being held
      if (!i_rd_en) begin
        rd_data_r <= 'x;
      end
`endif
    end

    assign o_rd_data = rd_data_r;
  end

  // Assertions
`ifndef SYNTHESIS
  // Checks start at the second clock edge, because the first edge
  // samples control registers before a synchronous reset has loaded them.
  bit clock_started;

  initial clock_started = 1'b0;

  always @(posedge i_clk) clock_started <= 1'b1;

  a_enables_known :
  assert property (@(posedge i_clk) clock_started |-> !$isunknown({i_rd_en, i_wr_en}))
  else $error("%m: read or write enable is X");

  a_rd_addr_known :
  assert property (@(posedge i_clk) clock_started && i_rd_en |-> !$isunknown(i_rd_addr))
  else $error("%m: read address is X");

  a_wr_known :
  assert property (@(posedge i_clk) clock_started && i_wr_en |-> !$isunknown(
      {i_wr_addr, i_wr_mask}
  ))
  else $error("%m: write address or mask is X");

  a_rd_addr_range :
  assert property (@(posedge i_clk) clock_started && i_rd_en |-> int'(i_rd_addr) < DEPTH)
  else $error("%m: read address %0d is past depth %0d", i_rd_addr, DEPTH);

  a_wr_addr_range :
  assert property (@(posedge i_clk) clock_started && i_wr_en |-> int'(i_wr_addr) < DEPTH)
  else $error("%m: write address %0d is past depth %0d", i_wr_addr, DEPTH);

  a_no_read_of_written_word :
  assert property (@(posedge i_clk) clock_started && i_rd_en && i_wr_en |-> i_rd_addr != i_wr_addr)
  else $error("%m: read of word %0d while it is written", i_rd_addr);
`endif

endmodule
