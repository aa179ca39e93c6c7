// Two-port RAM checker

module ram_1r1w_check #(
    parameter string NAME = "ram_1r1w",
    parameter int DEPTH = 32,
    parameter int WIDTH = 16,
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
  localparam int COLLISIONS = 8;

  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] wr_mask;

  hnl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_wr_mask(wr_mask)
  );

  // Reference contents and the word the read port should show
  logic [WIDTH-1:0] shadow[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  bit expected_x;

  `include "ram_check_common.svh"

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  // Apply one cycle of accesses and check the read port after the edge
  task automatic access (bit do_read, logic [ADDR_W-1:0] read_addr, bit do_write,
                         logic [ADDR_W-1:0] write_addr, logic [WIDTH-1:0] data,
                         logic [WIDTH-1:0] mask);
    logic [WIDTH-1:0] read_word;
    bit collision;

    rd_en = do_read;
    rd_addr = read_addr;
    wr_en = do_write;
    wr_addr = write_addr;
    wr_data = data;
    wr_mask = mask;
    read_word = shadow[read_addr];
    collision = do_read && do_write && (read_addr == write_addr);
    if (do_write) begin
      shadow[write_addr] = (shadow[write_addr] & ~mask) | (data & mask);
    end

    @(posedge i_clk);
    #1;
    expected = read_word;
    expected_known = do_read && !collision;
    expected_x = !do_read || collision;
    rd_en = 1'b0;
    wr_en = 1'b0;

    if (expected_x && i_four_state) begin
      o_checks++;
      if (rd_data !== 'x) begin
        $display("ERROR: %s: %0s gave %h, expected all X", NAME,
                 do_read ? "read of a word while written" : "cycle without a read", rd_data);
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

  task automatic idle();
    access (1'b0, '0, 1'b0, '0, '0, '0);
  endtask

  initial begin
    logic [ADDR_W-1:0] read_addr;
    logic [ADDR_W-1:0] write_addr;
    logic [WIDTH-1:0] mask;
    logic [ADDR_W-1:0] collided[COLLISIONS];

    o_done = 1'b0;
    o_checks = 0;
    o_errors = 0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    expected_known = 1'b0;
    expected_x = 1'b0;
    @(posedge i_clk);
    #1;

    // Fill every word while reading the one written before
    for (int addr = 0; addr < DEPTH; addr++) begin
      access (addr > 0, ADDR_W'(addr - 1), 1'b1, ADDR_W'(addr), random_word(), '1);
    end
    $display("%s: filled %0d words", NAME, DEPTH);

    // Read back with idle cycles between, which must leave the read port X or held
    for (int addr = 0; addr < DEPTH; addr++) begin
      access (1'b1, ADDR_W'(addr), 1'b0, '0, '0, '0);
      if (addr % 3 == 0) begin
        idle();
      end
    end
    $display("%s: read back %0d words", NAME, DEPTH);

    // Random reads and masked writes to distinct words
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      read_addr  = random_addr();
      write_addr = random_addr();
      case ($urandom_range(
          3
      ))
        0: mask = '1;
        1: mask = '0;
        default: mask = random_word();
      endcase
      if (read_addr == write_addr) begin
        read_addr = (32'(read_addr) == DEPTH - 1) ? '0 : read_addr + 1'b1;
      end
      access ($urandom_range(1) == 1, read_addr, $urandom_range(1) == 1, write_addr, random_word(),
              mask);
    end
    $display("%s: %0d random cycles done", NAME, RANDOM_CYCLES);

    // Read words while they are written, with the wrapper's check of it off
    $assertoff(0, u_dut.a_no_read_of_written_word);
    for (int collision = 0; collision < COLLISIONS; collision++) begin
      collided[collision] = random_addr();
      access (1'b1, collided[collision], 1'b1, collided[collision], random_word(), random_word());
      idle();
    end
    $asserton(0, u_dut.a_no_read_of_written_word);
    if (!i_four_state) begin
      $display("%s: two-state simulator, so the X of a read during its write is not visible", NAME);
    end

    // The writes must have landed all the same
    for (int collision = 0; collision < COLLISIONS; collision++) begin
      access (1'b1, collided[collision], 1'b0, '0, '0, '0);
    end
    $display("%s: %0d reads during writes done", NAME, COLLISIONS);

    o_done = 1'b1;
  end

endmodule
