// Core read path as the stores see it

module hnl_core_read_probe
  import hnl_pkg::*;
  import hnl_core_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Issued calls
    input  logic           i_call_valid,
    input  hnl_read_call_t i_call,
    output logic           o_call_ready,

    // Permutation rows
    output logic            [NUM_SLOTS-1:0] o_perm_rd_valid,
    output logic            [  GROUP_W-1:0] o_perm_rd_row,
    input  hnl_perm_group_t [NUM_SLOTS-1:0] i_perm_rd_data,

    // Store reads, the address of a bank only while one of its reads is enabled
    output logic [BANKS-1:0]                  o_sys_rd_en,
    output logic [BANKS-1:0]                  o_e1_rd_en,
    output logic [BANKS-1:0]                  o_e2_rd_en,
    output logic [BANKS-1:0][WORD_ADDR_W-1:0] o_rd_addr,
    input  logic [BANKS-1:0][ SYS_WORD_W-1:0] i_sys_rd_data,
    input  logic [BANKS-1:0][ EXT_WORD_W-1:0] i_e1_rd_data,
    input  logic [BANKS-1:0][ EXT_WORD_W-1:0] i_e2_rd_data,

    // Engine input beats
    output logic        o_in_valid,
    output hnl_eng_in_t o_in,
    input  logic        i_in_ready,

    // Write addresses for the write path
    output logic           o_tag_valid,
    output hnl_write_tag_t o_tag,
    input  logic           i_tag_pop
);

  logic [BANKS-1:0][WORD_ADDR_W-1:0] rd_addr;

  hnl_core_read u_read (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_call_valid   (i_call_valid),
      .i_call         (i_call),
      .o_call_ready   (o_call_ready),
      .o_perm_rd_valid(o_perm_rd_valid),
      .o_perm_rd_row  (o_perm_rd_row),
      .i_perm_rd_data (i_perm_rd_data),
      .o_sys_rd_en    (o_sys_rd_en),
      .o_e1_rd_en     (o_e1_rd_en),
      .o_e2_rd_en     (o_e2_rd_en),
      .o_rd_addr      (rd_addr),
      .i_sys_rd_data  (i_sys_rd_data),
      .i_e1_rd_data   (i_e1_rd_data),
      .i_e2_rd_data   (i_e2_rd_data),
      .o_in_valid     (o_in_valid),
      .o_in           (o_in),
      .i_in_ready     (i_in_ready),
      .o_tag_valid    (o_tag_valid),
      .o_tag          (o_tag),
      .i_tag_pop      (i_tag_pop)
  );

  // Show a bank's address only under its read enables, as the RAM ports take it
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      o_rd_addr[bank] = '0;
      if (o_sys_rd_en[bank] || o_e1_rd_en[bank] || o_e2_rd_en[bank]) begin
        o_rd_addr[bank] = rd_addr[bank];
      end
    end
  end

endmodule
