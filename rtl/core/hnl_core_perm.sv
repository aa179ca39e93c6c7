// Permutation copies of both job slots

module hnl_core_perm
  import hnl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_mem_en,

    // Profile copy, one slot at a time
    input logic            [NUM_SLOTS-1:0]              i_wr_valid,
    input logic            [NUM_SLOTS-1:0][GROUP_W-1:0] i_wr_row,
    input hnl_perm_group_t [NUM_SLOTS-1:0]              i_wr_data,

    // Lower call reads, one slot at a time
    input  logic            [NUM_SLOTS-1:0] i_rd_valid,
    input  logic            [  GROUP_W-1:0] i_rd_row,
    output hnl_perm_group_t [NUM_SLOTS-1:0] o_rd_data
);

  localparam int SLOT_W = $clog2(NUM_SLOTS);
  localparam int PERM_ROW_W = $clog2(PERM_ROWS);
  localparam int ADDR_W = SLOT_W + PERM_ROW_W;

  logic [SLOT_W-1:0] wr_slot;
  logic [SLOT_W-1:0] rd_slot;
  logic [ADDR_W-1:0] wr_addr;
  logic [ADDR_W-1:0] rd_addr;
  hnl_perm_group_t wr_data;
  hnl_perm_group_t rd_data;

  // Pick the slot of each port
  always_comb begin
    wr_slot = '0;
    rd_slot = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (i_wr_valid[slot]) begin
        wr_slot = SLOT_W'(slot);
      end
      if (i_rd_valid[slot]) begin
        rd_slot = SLOT_W'(slot);
      end
    end
  end

  assign wr_addr = {wr_slot, PERM_ROW_W'(i_wr_row[wr_slot])};
  assign wr_data = i_wr_data[wr_slot];
  assign rd_addr = {rd_slot, PERM_ROW_W'(i_rd_row)};

  // Keep both copies in one 1R1W memory, so that one slot's copy can be
  // written while the other slot's lower call reads.
  hnl_ram_1r1w #(
      .DEPTH(NUM_SLOTS * PERM_ROWS),
      .WIDTH(LANES * PERM_W)
  ) u_ram (
      .i_clk(i_clk),
      .i_rd_en((i_rd_valid != '0) && i_mem_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en((i_wr_valid != '0) && i_mem_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_wr_mask('1)
  );

  // Return the row to every slot, each reads it only after its own request
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      o_rd_data[slot] = rd_data;
    end
  end

  // Assertions
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_wr_valid))
  else $error("%m: permutation copies of two slots written at once");

  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_rd_valid))
  else $error("%m: permutation rows of two slots read at once");

  a_copy_other_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_valid & i_rd_valid) != '0 |-> i_wr_row[wr_slot][PERM_ROW_W-1] != i_rd_row[PERM_ROW_W-1])
  else $error("%m: permutation half written while a lower call of its slot reads it");

  a_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_valid != '0) || (i_rd_valid != '0) |-> i_mem_en)
  else $error("%m: access while memories are disabled");

  a_write_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_valid != '0) |-> int'(i_wr_row[wr_slot]) < PERM_ROWS)
  else $error("%m: row %0d past the permutation", i_wr_row[wr_slot]);

  a_read_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_valid != '0) |-> int'(i_rd_row) < PERM_ROWS)
  else $error("%m: row %0d past the permutation", i_rd_row);

endmodule
