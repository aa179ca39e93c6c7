// Row history ring

module hnl_engine_ring
  import hnl_engine_pkg::*;
#(
    parameter int WIDTH = 8
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_write,
    input  logic                            i_first,
    input  logic [    WIDTH-1:0]            i_row,
    output logic [HIST_ROWS-1:0][WIDTH-1:0] o_slots
);

  localparam logic [HIST_ROWS-1:0] FIRST_SLOT = HIST_ROWS'(1);

  logic [HIST_ROWS-1:0][WIDTH-1:0] slots_r;
  logic [HIST_ROWS-1:0] write_slot_r;
  logic [HIST_ROWS-1:0] write_slot;

  // Restart the pointer at slot 0 with every call, so the readers' selects depend on the
  // delay alone. The other call's rows are read only for steps before this call's start,
  // which the readers mask as known zeros.
  assign write_slot = i_first ? FIRST_SLOT : write_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_slot_r <= FIRST_SLOT;
    end else if (i_write) begin
      write_slot_r <= ring_advance(write_slot);
    end
  end

  // Write one slot a row
  for (genvar slot = 0; slot < HIST_ROWS; slot++) begin : g_slot
    always_ff @(posedge i_clk) begin
      if (i_write && write_slot[slot]) begin
        slots_r[slot] <= i_row;
      end
    end
  end

  assign o_slots = slots_r;

  // Assertions
  a_pointer_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(write_slot_r))
  else $error("%m: write pointer %b is not one-hot", write_slot_r);

  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_write
  ) && (!i_write || !$isunknown(
      i_first
  )))
  else $error("%m: write control is X");

endmodule
