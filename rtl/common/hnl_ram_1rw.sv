// Single-port RAM wrapper

module hnl_ram_1rw
  import hnl_ram_pkg::*;
#(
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

`ifdef HNL_ASIC_MACROS
  localparam bit MACROS_AVAILABLE = 1'b1;
`else
  localparam bit MACROS_AVAILABLE = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_AVAILABLE && (DEPTH * WIDTH > REGISTER_BITS_MAX);

  if (USE_MACROS) begin : g_macro
    localparam int SHAPE = best_shape(DEPTH, WIDTH, SRAM_SHAPE_TABLE, SRAM_SHAPES);
    localparam int MACRO_DEPTH = SRAM_SHAPE_TABLE[SHAPE].depth;
    localparam int MACRO_WIDTH = SRAM_SHAPE_TABLE[SHAPE].width;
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
`ifndef SYNTHESIS
        // Pass on the X of a row index that no read has set yet
        if ($isunknown(rd_row_r)) begin
          o_rd_data = 'x;
        end
`endif
      end
    end else begin : g_single_row
      assign en_rows   = i_en;
      assign o_rd_data = rd_data_padded[0][WIDTH-1:0];
    end

    // Place the macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (SHAPE == SRAM_64X21) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk(i_clk),
              .ce_in(en_rows[row]),
              .we_in(i_we),
              .addr_in(addr_local),
              .wd_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == SRAM_64X25) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk(i_clk),
              .ce_in(en_rows[row]),
              .we_in(i_we),
              .addr_in(addr_local),
              .wd_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == SRAM_64X28) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk(i_clk),
              .ce_in(en_rows[row]),
              .we_in(i_we),
              .addr_in(addr_local),
              .wd_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == SRAM_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk(i_clk),
              .ce_in(en_rows[row]),
              .we_in(i_we),
              .addr_in(addr_local),
              .wd_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == SRAM_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk(i_clk),
              .ce_in(en_rows[row]),
              .we_in(i_we),
              .addr_in(addr_local),
              .wd_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == SRAM_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk(i_clk),
              .ce_in(en_rows[row]),
              .we_in(i_we),
              .addr_in(addr_local),
              .wd_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == SRAM_256X34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk(i_clk),
              .ce_in(en_rows[row]),
              .we_in(i_we),
              .addr_in(addr_local),
              .wd_in(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == SRAM_256X256) begin : g_256x256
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

    // Write whole words
    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        memory_r[i_addr] <= i_wr_data;
      end
    end

    // Read one cycle after the request
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rd_data_r <= '0;
        if (32'(i_addr) < DEPTH) begin
          rd_data_r <= memory_r[i_addr];
        end
      end
`ifndef SYNTHESIS
      // Return X after a cycle without a read, as the macros do, so that no
      // user can rely on the data being held.
      if (!(i_en && !i_we)) begin
        rd_data_r <= 'x;
      end
`endif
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
