// DMA write strobe checks

// A netlist keeps no write client to bind the checks into, so a netlist run
// leaves them out. Their rules package needs the DMA package, which a netlist
// run does not read.
`ifndef HNL_TB_NETLIST

`include "hnl_tb_check.svh"
`include "hnl_realign_rules_pkg.svh"

module hnl_wr_strobe_checks
  import hnl_pkg::*;
  import hnl_dma_pkg::*;
  import hnl_realign_rules_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Checked requests
    input logic          i_result_valid,
    input logic          i_result_oob,
    input hnl_dma_wreq_t i_req,

    // Realigner ports
    input logic                   i_meta_valid,
    input logic                   i_meta_ready,
    input hnl_realign_meta_t      i_meta,
    input logic                   i_out_valid,
    input logic                   i_out_ready,
    input logic                   i_out_first,
    input logic                   i_out_last,
    input logic [ LANE_IDX_W-1:0] i_out_head,
    input logic [BEAT_BYTE_W-1:0] i_out_tail,
    input logic                   i_realign_idle,

    // Beats to the W channel
    input logic         i_w_pop,
    input hnl_wr_beat_t i_w_beat
);

  localparam int END_W = AXI_ADDR_W + 1;

  typedef struct packed {
    hnl_realign_meta_t meta;
    logic [INDEX_W-1:0] index;
  } owed_t;

  typedef struct packed {
    logic [END_W-1:0] first;
    logic [END_W-1:0] last_end;
    int beats;
    int index;
  } run_t;

  // Byte range of a request, counted from the bus beat that holds its first byte
  function automatic run_t request_run(hnl_dma_wreq_t req);
    run_t run;
    logic [END_W-1:0] start;
    start = END_W'({req.addr[AXI_ADDR_W-1:BEAT_LSB], {BEAT_LSB{1'b0}}});
    run.first = END_W'(req.addr) - start;
    run.last_end = run.first + END_W'(req.bytes);
    run.beats = int'((run.last_end + END_W'(BEAT_BYTES - 1)) >> BEAT_LSB);
    run.index = 0;
    return run;
  endfunction

  // Lanes of the range that fall in the beat of the run's index
  function automatic logic [AXI_STRB_W-1:0] run_lanes(run_t run);
    logic [END_W-1:0] byte_at;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      byte_at = END_W'(run.index * BEAT_BYTES + lane);
      run_lanes[lane] = byte_at >= run.first && byte_at < run.last_end;
    end
  endfunction

  owed_t out_open[$];
  run_t w_open[$];
  logic [AXI_STRB_W-1:0] out_strb;
  logic out_wrong;
  logic out_unowed;
  logic idle_owing;
  logic w_wrong;
  logic w_orphan;
  int out_checked = 0;
  int w_checked = 0;

  // Strobes that the client makes of the realigner's output beat
  assign out_strb = out_strobes(i_out_first, i_out_last, i_out_head, i_out_tail);

  // Follow every descriptor through the realigner and every accepted request to the W channel
  always_ff @(posedge i_clk) begin
    out_wrong <= 1'b0;
    out_unowed <= 1'b0;
    idle_owing <= 1'b0;
    w_wrong <= 1'b0;
    w_orphan <= 1'b0;
    if (!i_rst_n) begin
      out_open.delete();
      w_open.delete();
    end else begin
      if (i_out_valid) begin
        if (out_open.size() == 0) begin
          out_unowed <= 1'b1;
        end else if (`HNL_DIFFERS(out_strb, range_strobes(out_open[0].meta, out_open[0].index))) begin
          out_wrong <= 1'b1;
        end
      end
      if (i_realign_idle && out_open.size() != 0) begin
        idle_owing <= 1'b1;
      end
      if (i_out_valid && i_out_ready && out_open.size() != 0) begin
        out_checked++;
        out_open[0].index++;
        if (out_open[0].index == out_beats(out_open[0].meta)) begin
          void'(out_open.pop_front());
        end
      end
      if (i_meta_valid && i_meta_ready && !i_meta.drop) begin
        out_open.push_back('{meta: i_meta, index: '0});
      end

      if (i_w_pop) begin
        if (w_open.size() == 0) begin
          w_orphan <= 1'b1;
        end else begin
          w_checked++;
          if (`HNL_DIFFERS(i_w_beat.strb, run_lanes(w_open[0]))) begin
            w_wrong <= 1'b1;
          end
          w_open[0].index++;
          if (w_open[0].index == w_open[0].beats) begin
            void'(w_open.pop_front());
          end
        end
      end
      if (i_result_valid && !i_result_oob) begin
        w_open.push_back(request_run(i_req));
      end
    end
  end

  // Report what was followed
  final $display("%m: %0d realigned beats and %0d W beats checked", out_checked, w_checked);

  // Assertions
  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({i_meta_valid, i_out_valid, i_realign_idle, i_w_pop, i_result_valid}))
  else $error("%m: a handshake or the idle flag of the write client is unknown");

  a_realign_meta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meta_valid |-> meta_legal(i_meta))
  else $error("%m: descriptor %h is not one that a write request makes", i_meta);

  a_realign_strobes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_wrong)
  else $error("%m: a realigned beat strobes other bytes than its request's in that beat");

  a_realign_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_unowed)
  else $error("%m: the realigner put out a beat that no descriptor asked for");

  a_realign_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !idle_owing)
  else $error("%m: the realigner is idle with beats still owed");

  a_w_strobes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !w_wrong)
  else $error("%m: a W beat strobes other bytes than its request's in that beat");

  a_w_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !w_orphan)
  else $error("%m: a W beat belongs to no accepted request");

endmodule

bind hnl_dma_wr_client hnl_wr_strobe_checks u_strobe_checks (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_result_valid(i_result_valid),
    .i_result_oob(i_result_oob),
    .i_req(req_r),
    .i_meta_valid(!data_meta_empty),
    .i_meta_ready(data_meta_ready),
    .i_meta(data_meta_head),
    .i_out_valid(out_valid),
    .i_out_ready(out_ready),
    .i_out_first(out_first),
    .i_out_last(out_last),
    .i_out_head(out_head),
    .i_out_tail(out_tail),
    .i_realign_idle(realign_idle),
    .i_w_pop(i_w_pop),
    .i_w_beat(o_w_beat)
);

`endif
