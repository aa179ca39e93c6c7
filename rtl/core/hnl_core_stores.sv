// Channel and extrinsic stores of one core

module hnl_core_stores
  import hnl_pkg::*;
  import hnl_core_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_mem_en,

    // Call reads
    input  logic [BANKS-1:0]                  i_sys_rd_en,
    input  logic [BANKS-1:0]                  i_e1_rd_en,
    input  logic [BANKS-1:0]                  i_e2_rd_en,
    input  logic [BANKS-1:0][WORD_ADDR_W-1:0] i_rd_addr,
    output logic [BANKS-1:0][ SYS_WORD_W-1:0] o_sys_rd_data,
    output logic [BANKS-1:0][ EXT_WORD_W-1:0] o_e1_rd_data,
    output logic [BANKS-1:0][ EXT_WORD_W-1:0] o_e2_rd_data,

    // Front end channel rows
    input logic                              i_sys_wr_valid,
    input logic [STORE_ROW_W-1:0]            i_sys_wr_row,
    input logic [      LANES-1:0][LLR_W-1:0] i_sys_wr_llr,

    // Extrinsic writes and clears
    input logic [BANKS-1:0]                  i_e1_wr_en,
    input logic [BANKS-1:0][WORD_ADDR_W-1:0] i_e1_wr_addr,
    input logic [BANKS-1:0][ EXT_WORD_W-1:0] i_e1_wr_data,
    input logic [BANKS-1:0][ EXT_WORD_W-1:0] i_e1_wr_mask,
    input logic [BANKS-1:0]                  i_e2_wr_en,
    input logic [BANKS-1:0][WORD_ADDR_W-1:0] i_e2_wr_addr,
    input logic [BANKS-1:0][ EXT_WORD_W-1:0] i_e2_wr_data,
    input logic [BANKS-1:0][ EXT_WORD_W-1:0] i_e2_wr_mask
);

  logic [WORD_ADDR_W-1:0] sys_wr_addr;
  logic [ENTRY_W-1:0] sys_wr_entry;
  logic [SYS_WORD_W-1:0] sys_wr_mask;

  // Place a front end row at its entry of every bank word
  assign sys_wr_addr  = WORD_ADDR_W'(i_sys_wr_row >> ENTRY_W);
  assign sys_wr_entry = i_sys_wr_row[ENTRY_W-1:0];
  assign sys_wr_mask  = SYS_WORD_W'({LLR_W{1'b1}}) << (sys_wr_entry * LLR_W);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    hnl_ram_1r1w #(
        .DEPTH(STORE_WORDS),
        .WIDTH(SYS_WORD_W)
    ) u_sys (
        .i_clk(i_clk),
        .i_rd_en(i_sys_rd_en[bank] && i_mem_en),
        .i_rd_addr(i_rd_addr[bank]),
        .o_rd_data(o_sys_rd_data[bank]),
        .i_wr_en(i_sys_wr_valid && i_mem_en),
        .i_wr_addr(sys_wr_addr),
        .i_wr_data(SYS_WORD_W'(i_sys_wr_llr[bank]) << (sys_wr_entry * LLR_W)),
        .i_wr_mask(sys_wr_mask)
    );

    hnl_ram_1r1w #(
        .DEPTH(STORE_WORDS),
        .WIDTH(EXT_WORD_W)
    ) u_e1 (
        .i_clk(i_clk),
        .i_rd_en(i_e1_rd_en[bank] && i_mem_en),
        .i_rd_addr(i_rd_addr[bank]),
        .o_rd_data(o_e1_rd_data[bank]),
        .i_wr_en(i_e1_wr_en[bank] && i_mem_en),
        .i_wr_addr(i_e1_wr_addr[bank]),
        .i_wr_data(i_e1_wr_data[bank]),
        .i_wr_mask(i_e1_wr_mask[bank])
    );

    hnl_ram_1r1w #(
        .DEPTH(STORE_WORDS),
        .WIDTH(EXT_WORD_W)
    ) u_e2 (
        .i_clk(i_clk),
        .i_rd_en(i_e2_rd_en[bank] && i_mem_en),
        .i_rd_addr(i_rd_addr[bank]),
        .o_rd_data(o_e2_rd_data[bank]),
        .i_wr_en(i_e2_wr_en[bank] && i_mem_en),
        .i_wr_addr(i_e2_wr_addr[bank]),
        .i_wr_data(i_e2_wr_data[bank]),
        .i_wr_mask(i_e2_wr_mask[bank])
    );

    // Assertions
    a_sys_word_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_sys_rd_en[bank] && i_sys_wr_valid && (i_rd_addr[bank] == sys_wr_addr)))
    else $error("%m: SYS word %0d read while the front end writes it", sys_wr_addr);

    a_e1_word_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_e1_rd_en[bank] && i_e1_wr_en[bank] && (i_rd_addr[bank] == i_e1_wr_addr[bank])))
    else $error("%m: E1 word %0d read while written", i_e1_wr_addr[bank]);

    a_e2_word_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_e2_rd_en[bank] && i_e2_wr_en[bank] && (i_rd_addr[bank] == i_e2_wr_addr[bank])))
    else $error("%m: E2 word %0d read while written", i_e2_wr_addr[bank]);
  end

  // Assertions
  a_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_sys_rd_en | i_e1_rd_en | i_e2_rd_en | i_e1_wr_en | i_e2_wr_en) != '0)
      || i_sys_wr_valid |-> i_mem_en)
  else $error("%m: access while memories are disabled");

  a_sys_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sys_wr_valid |-> int'(i_sys_wr_row) < STORE_ROWS)
  else $error("%m: SYS row %0d past the store", i_sys_wr_row);

endmodule
