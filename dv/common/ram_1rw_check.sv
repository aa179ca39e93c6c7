// Single-port RAM checker

module ram_1rw_check #(
    parameter string NAME = "ram_1rw",
    parameter int DEPTH = 16,
    parameter int WIDTH = 8,
    parameter int RANDOM_CYCLES = 2000,
    parameter bit EXPECT_MACROS = 1'b0,
    parameter int EXPECT_ROWS = 1,
    parameter int EXPECT_COLUMNS = 1
) (
    input  logic i_clk,
    input  logic i_four_state,
    output logic o_done,
    output int   o_checks,
    output int   o_errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] rd_data;

  hnl_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_en     (en),
      .i_we     (we),
      .i_addr   (addr),
      .i_wr_data(wr_data),
      .o_rd_data(rd_data)
  );

  // Reference contents and the word the read port should show
  logic [WIDTH-1:0] shadow[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;

  `include "ram_check_common.svh"

  // Apply one cycle and check the read port after the edge
  task automatic access (bit enable, bit write, logic [ADDR_W-1:0] address, logic [WIDTH-1:0] data);
    en = enable;
    we = write;
    addr = address;
    wr_data = data;
    expected = shadow[address];
    expected_known = enable && !write;
    if (enable && write) begin
      shadow[address] = data;
    end

    @(posedge i_clk);
    #1;
    en = 1'b0;
    we = 1'b0;

    if (!expected_known && i_four_state) begin
      o_checks++;
      if (rd_data !== 'x) begin
        $display("ERROR: %s: cycle without a read gave %h, expected all X", NAME, rd_data);
        o_errors++;
      end
    end else if (expected_known) begin
      o_checks++;
      if (rd_data !== expected) begin
        $display("ERROR: %s: read data %h, expected %h", NAME, rd_data, expected);
        o_errors++;
      end
    end
  endtask

  initial begin
    o_done = 1'b0;
    o_checks = 0;
    o_errors = 0;
    en = 1'b0;
    we = 1'b0;
    expected_known = 1'b0;
    @(posedge i_clk);
    #1;

    // Fill every word
    for (int address = 0; address < DEPTH; address++) begin
      access (1'b1, 1'b1, ADDR_W'(address), random_word());
    end
    $display("%s: filled %0d words", NAME, DEPTH);

    // Read back with idle and write cycles between, which must leave the read port X
    for (int address = 0; address < DEPTH; address++) begin
      access (1'b1, 1'b0, ADDR_W'(address), '0);
      case (address % 3)
        0: access (1'b0, 1'b0, '0, '0);
        1: access (1'b1, 1'b1, ADDR_W'(address), shadow[address]);
        default: ;
      endcase
    end
    $display("%s: read back %0d words", NAME, DEPTH);

    // Random reads, writes and idle cycles
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      access ($urandom_range(3) != 0, $urandom_range(1) == 1, ADDR_W'($urandom_range(DEPTH - 1)),
              random_word());
    end
    $display("%s: %0d random cycles done", NAME, RANDOM_CYCLES);

    o_done = 1'b1;
  end

endmodule
