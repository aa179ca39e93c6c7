// Front-end load completion

module hnl_fe_done
  import hnl_pkg::*;
  import hnl_fe_pkg::*;
#(
    parameter int NUM_CORES_P = NUM_CORES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Loads whose stores are written
    input  logic         i_done_valid,
    output logic         o_done_ready,
    input  hnl_fe_done_t i_done,

    // Error flags of the reads, one per request
    input  logic i_in_error_valid,
    input  logic i_in_error,
    output logic o_in_error_pop,
    input  logic i_harq_error_valid,
    input  logic i_harq_error,
    output logic o_harq_error_pop,

    // HARQ write responses
    input logic           i_wr_resp_valid,
    input hnl_dma_wresp_t i_wr_resp,

    // Load done, one port per core
    output logic o_load_done_valid[NUM_CORES_P],
    output logic o_load_done_slot [NUM_CORES_P],
    output logic o_load_done_error[NUM_CORES_P],
    output logic o_load_done_stream[NUM_CORES_P],

    output logic o_idle
);

  logic queue_room;
  logic queue_held;
  logic responses_room;
  logic responses_held;

  localparam int DONE_W = $bits(hnl_fe_done_t);
  localparam int RESP_DEPTH = FE_DONE_DEPTH + 1;

  logic queue_empty;
  logic queue_full;
  hnl_fe_done_t head;
  logic resp_empty;
  logic resp_error;
  logic unused_resp_full;
  logic unused_out_of_bounds;
  logic head_ready;
  logic retire;
  logic done_valid_r;
  logic [SLOT_ID_W-1:0] done_slot_id_r;
  logic done_error_r;
  logic done_stream_r;

  hnl_sync_fifo #(
      .DEPTH(FE_DONE_DEPTH),
      .WIDTH(DONE_W)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_done_valid && o_done_ready),
      .o_ready(queue_room),
      .i_data (i_done),
      .o_valid(queue_held),
      .i_ready(retire),
      .o_data (head)
  );

  assign queue_full = !queue_room;
  assign queue_empty = !queue_held;

  assign o_done_ready = !queue_full;

  // A HARQ write is answered only after its load has left the datapath
  assign unused_out_of_bounds = i_wr_resp.out_of_bounds;

  hnl_sync_fifo #(
      .DEPTH(RESP_DEPTH),
      .WIDTH(1)
  ) u_responses (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_wr_resp_valid),
      .o_ready(responses_room),
      .i_data (i_wr_resp.error),
      .o_valid(responses_held),
      .i_ready(retire && head.harq_store),
      .o_data (resp_error)
  );

  assign unused_resp_full = !responses_room;
  assign resp_empty = !responses_held;

  // Report the oldest load once every flag it waits for is in
  assign head_ready = (!head.in_read || i_in_error_valid) && (!head.harq_combine || i_harq_error_valid)
      && (!head.harq_store || !resp_empty);
  assign retire = !queue_empty && head_ready;
  assign o_in_error_pop = retire && head.in_read;
  assign o_harq_error_pop = retire && head.harq_combine;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= retire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire) begin
      done_slot_id_r <= head.slot_id;
      done_stream_r <= head.stream_error;
      done_error_r <= (head.in_read && i_in_error) || (head.harq_combine && i_harq_error)
          || (head.harq_store && resp_error);
    end
  end

  for (genvar core = 0; core < NUM_CORES_P; core++) begin : g_done
    assign o_load_done_valid[core] = done_valid_r && (done_slot_id_r[SLOT_ID_W-1:1] == (SLOT_ID_W - 1)'(core));
    assign o_load_done_slot[core] = done_slot_id_r[0];
    assign o_load_done_error[core] = done_error_r;
    assign o_load_done_stream[core] = done_stream_r;
  end

  assign o_idle = queue_empty && resp_empty && !done_valid_r;

  // Assertions
  a_stream_error_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (retire && head.stream_error) |-> !(head.in_read || head.harq_combine || head.harq_store))
  else $error("%m: load of slot %0d with a stream error also waits for a transfer", head.slot_id);

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_resp_valid |-> !unused_resp_full)
  else $error("%m: HARQ write response with no load waiting");

endmodule
