// Block status cover points

module hnl_block_cover
  import hnl_pkg::*;
  import hnl_core_pkg::*;
(
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic           [NUM_SLOTS-1:0] i_block_valid,
    input hnl_out_block_t [NUM_SLOTS-1:0] i_block,
    input logic           [NUM_SLOTS-1:0] o_block_ready
);

  hnl_out_block_t taken;
  logic take;

  // Oldest slot first, as the output unit serves at most one a cycle
  always_comb begin
    take = 1'b0;
    taken = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (i_block_valid[s] && o_block_ready[s]) begin
        take = 1'b1;
        taken = i_block[s];
      end
    end
  end

  // Stop reason and sweeps of every finished target block. The block is passed to
  // sample(), because Verilator reads a covergroup's module signals from one
  // instance only, and the top level has one instance per core.
  covergroup block_status_cg with function sample (hnl_out_block_t block);
    stop_reason: coverpoint block.stop {
      bins all_sweeps = {BLK_STOP_ALL_SWEEPS};
      bins crc_pass = {BLK_STOP_CRC};
      bins no_change = {BLK_STOP_NO_CHANGE};
    }
    sweeps: coverpoint block.sweeps {bins one = {1}; bins most = {IH_MAX};}
    crc: coverpoint block.crc_len {
      bins none = {0}; bins crc16 = {16}; bins crc24 = {24}; bins crc32 = {32};
    }
  endgroup

  block_status_cg block_status = new();

  always @(posedge i_clk) begin
    if (i_rst_n && take) begin
      block_status.sample(taken);
    end
  end

endmodule

bind hnl_core_output hnl_block_cover u_block_cover (.*);
