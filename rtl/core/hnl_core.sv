// Decoder core

module hnl_core
  import hnl_pkg::*;
  import hnl_core_pkg::*;
#(
    parameter int CORE_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Power control
    input  logic i_clk_en,
    input  logic i_mem_en,
    output logic o_busy,

    // Dispatch, stop and completion per slot
    input  logic            [NUM_SLOTS-1:0] i_dispatch_valid,
    input  hnl_job_t                        i_dispatch_job,
    output logic            [NUM_SLOTS-1:0] o_slot_free,
    output logic            [NUM_SLOTS-1:0] o_slot_retiring,
    input  hnl_stop_e       [NUM_SLOTS-1:0] i_slot_stop,
    input  hnl_stop_e       [NUM_SLOTS-1:0] i_slot_stop_next,
    output logic            [NUM_SLOTS-1:0] o_done_valid,
    output hnl_job_result_t [NUM_SLOTS-1:0] o_done,
    input  logic            [NUM_SLOTS-1:0] i_done_ready,

    // Profile copy
    output logic           [NUM_SLOTS-1:0] o_copy_req_valid,
    output hnl_copy_req_t  [NUM_SLOTS-1:0] o_copy_req,
    input  logic           [NUM_SLOTS-1:0] i_copy_req_ready,
    input  logic           [NUM_SLOTS-1:0] i_copy_head_valid,
    input  hnl_copy_head_t                 i_copy_head,
    input  logic           [NUM_SLOTS-1:0] i_copy_perm_valid,
    input  hnl_copy_perm_t                 i_copy_perm,

    // Front end context and loads
    output logic                            o_fe_ctx_valid,
    output logic            [SLOT_ID_W-1:0] o_fe_ctx_slot_id,
    output hnl_fe_context_t                 o_fe_ctx,
    input  logic                            i_fe_ctx_ready,
    output logic                            o_load_req_valid,
    output hnl_load_req_t                   o_load_req,
    input  logic                            i_load_req_ready,
    input  logic                            i_load_req_wait,
    input  logic                            i_load_done_valid,
    input  logic                            i_load_done_slot,
    input  logic                            i_load_done_error,
    input  logic                            i_load_done_stream,

    // Stream stops of the loading jobs
    output logic [NUM_SLOTS-1:0]               o_stream_stop,
    output logic [NUM_SLOTS-1:0][JOB_ID_W-1:0] o_stream_job,

    // Front end store writes
    input  logic           i_sys_wr_valid,
    input  hnl_sys_write_t i_sys_wr,
    input  logic           i_par_wr_valid,
    input  hnl_par_write_t i_par_wr,
    output logic           o_par_wr_ready,

    // Block output write port
    output logic           o_out_req_valid,
    output hnl_dma_wreq_t  o_out_req,
    input  logic           i_out_req_ready,
    output logic           o_out_data_valid,
    output hnl_dma_wdata_t o_out_data,
    input  logic           i_out_data_ready,
    input  logic           i_out_resp_valid,
    input  hnl_dma_wresp_t i_out_resp
);

  logic core_clk;

  // Slot wiring
  logic [NUM_SLOTS-1:0] slot_busy;
  logic [NUM_SLOTS-1:0] perm_wr_valid;
  logic [NUM_SLOTS-1:0][GROUP_W-1:0] perm_wr_row;
  hnl_perm_group_t [NUM_SLOTS-1:0] perm_wr_data;
  logic [NUM_SLOTS-1:0] ctx_valid;
  hnl_fe_context_t [NUM_SLOTS-1:0] ctx;
  logic [NUM_SLOTS-1:0] ctx_ready;
  logic [NUM_SLOTS-1:0] clear_valid;
  hnl_clear_t [NUM_SLOTS-1:0] clear;
  logic [NUM_SLOTS-1:0] clear_done;
  logic [NUM_SLOTS-1:0] load_valid;
  hnl_load_req_t [NUM_SLOTS-1:0] load;
  logic [NUM_SLOTS-1:0] load_ready;
  logic [NUM_SLOTS-1:0] load_done;
  logic [NUM_SLOTS-1:0] load_error;
  logic [NUM_SLOTS-1:0] load_arrived;
  logic [NUM_SLOTS-1:0][LOAD_ENDS_W-1:0] load_ends_r;
  logic [NUM_SLOTS-1:0][PAR_AHEAD_W-1:0] load_drain_r;
  logic [NUM_SLOTS-1:0] load_error_r;
  logic [NUM_SLOTS-1:0] load_stream;
  logic [NUM_SLOTS-1:0] load_stream_r;
  logic [PAR_AHEAD_W-1:0] par_writes_ahead;
  logic par_write_stored;
  logic [NUM_SLOTS-1:0] call_valid;
  hnl_call_t [NUM_SLOTS-1:0] call;
  logic [NUM_SLOTS-1:0] call_grant;
  logic [NUM_SLOTS-1:0] call_done;
  logic [NUM_SLOTS-1:0] changed;
  logic [NUM_SLOTS-1:0][CHECK_BLOCKS-1:0] check_rd_valid;
  logic [NUM_SLOTS-1:0][CHECK_BLOCKS-1:0][XHAT_ROW_W-1:0] check_rd_row;
  logic [NUM_SLOTS-1:0][CHECK_BLOCKS-1:0][LANES-1:0] check_rd_bits;
  logic [NUM_SLOTS-1:0] block_valid;
  hnl_out_block_t [NUM_SLOTS-1:0] block;
  logic [NUM_SLOTS-1:0] block_ready;
  logic [NUM_SLOTS-1:0] drained;
  logic [NUM_SLOTS-1:0] written;
  logic [NUM_SLOTS-1:0] written_pass;
  logic [NUM_SLOTS-1:0] write_error;
  logic [NUM_SLOTS-1:0] output_idle;

  // Arbiters
  logic ctx_turn_r;
  logic load_turn_r;
  logic issue_turn_r;
  logic ctx_pick;
  logic load_pick;
  logic issue_pick;
  logic issue;
  logic issue_room;

  // Datapath wiring
  logic read_call_ready;
  logic engine_fifo_ready;
  logic engine_call_valid;
  hnl_eng_call_t engine_call;
  logic engine_call_ready;
  logic par_fetch_ready;
  hnl_par_fetch_t par_fetch;
  logic [NUM_SLOTS-1:0] perm_rd_valid;
  logic [GROUP_W-1:0] perm_rd_row;
  hnl_perm_group_t [NUM_SLOTS-1:0] perm_rd_data;
  logic [BANKS-1:0] sys_rd_en;
  logic [BANKS-1:0] e1_rd_en;
  logic [BANKS-1:0] e2_rd_en;
  logic [BANKS-1:0][WORD_ADDR_W-1:0] rd_addr;
  logic [BANKS-1:0][SYS_WORD_W-1:0] sys_rd_data;
  logic [BANKS-1:0][EXT_WORD_W-1:0] e1_rd_data;
  logic [BANKS-1:0][EXT_WORD_W-1:0] e2_rd_data;
  logic in_valid;
  hnl_eng_in_t in_beat;
  logic in_ready;
  logic par_valid;
  hnl_eng_par_t par_beat;
  logic par_ready;
  logic out_valid;
  hnl_eng_out_t out_beat;
  logic engine_idle;
  logic tag_push;
  hnl_write_tag_t tag_push_data;
  logic tag_valid;
  hnl_write_tag_t tag_head;
  logic tag_pop;
  logic [BANKS-1:0] e1_wr_en;
  logic [BANKS-1:0][WORD_ADDR_W-1:0] e1_wr_addr;
  logic [BANKS-1:0][EXT_WORD_W-1:0] e1_wr_data;
  logic [BANKS-1:0][EXT_WORD_W-1:0] e1_wr_mask;
  logic [BANKS-1:0] e2_wr_en;
  logic [BANKS-1:0][WORD_ADDR_W-1:0] e2_wr_addr;
  logic [BANKS-1:0][EXT_WORD_W-1:0] e2_wr_data;
  logic [BANKS-1:0][EXT_WORD_W-1:0] e2_wr_mask;
  logic [NUM_SLOTS-1:0][BANKS-1:0] xhat_wr_en;
  logic [BANKS-1:0][XHAT_ROW_W-1:0] xhat_wr_row;
  logic [BANKS-1:0] xhat_wr_bit;
  logic [NUM_SLOTS-1:0][BANKS-1:0] xhat_old;
  logic [NUM_SLOTS-1:0] output_rd_valid;
  logic [NUM_SLOTS-1:0][XHAT_ROW_W-1:0] output_rd_row;
  logic [NUM_SLOTS-1:0][LANES-1:0] output_rd_bits;
  logic [LANES-1:0] load_xhat;

  // Access counts
  logic e1_wr_slot;
  logic e2_wr_slot;
  logic e1_wr_clear;
  logic e2_wr_clear;
  logic par_ram_en;
  logic [PAR_ADDR_W-1:0] par_ram_addr;
  logic par_slot;
  logic read_slot_r;
  logic [NUM_SLOTS-1:0] promote;
  logic [NUM_SLOTS-1:0][COUNT_W-1:0] load_accesses;
  logic [NUM_SLOTS-1:0][COUNT_W-1:0] call_accesses;

  // Gate the core clock while the core sleeps
  hnl_clock_gate u_clock_gate (
      .i_clk(i_clk),
      .i_enable(i_clk_en),
      .i_test_enable(1'b0),
      .o_clk(core_clk)
  );

  // Job slots and their decision stores
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    hnl_core_slot #(
        .CORE_ID(CORE_ID),
        .SLOT(slot)
    ) u_slot (
        .i_clk(core_clk),
        .i_rst_n(i_rst_n),
        .i_dispatch_valid(i_dispatch_valid[slot]),
        .i_dispatch_job(i_dispatch_job),
        .o_free(o_slot_free[slot]),
        .o_free_retiring(o_slot_retiring[slot]),
        .i_stop(i_slot_stop[slot]),
        .i_stop_next(i_slot_stop_next[slot]),
        .o_done_valid(o_done_valid[slot]),
        .o_done(o_done[slot]),
        .i_done_ready(i_done_ready[slot]),
        .o_busy(slot_busy[slot]),
        .i_load_accesses(load_accesses[slot]),
        .i_call_accesses(call_accesses[slot]),
        .o_promote(promote[slot]),
        .o_copy_req_valid(o_copy_req_valid[slot]),
        .o_copy_req(o_copy_req[slot]),
        .i_copy_req_ready(i_copy_req_ready[slot]),
        .i_copy_head_valid(i_copy_head_valid[slot]),
        .i_copy_head(i_copy_head),
        .i_copy_perm_valid(i_copy_perm_valid[slot]),
        .i_copy_perm(i_copy_perm),
        .o_perm_wr_valid(perm_wr_valid[slot]),
        .o_perm_wr_row(perm_wr_row[slot]),
        .o_perm_wr_data(perm_wr_data[slot]),
        .o_ctx_valid(ctx_valid[slot]),
        .o_ctx(ctx[slot]),
        .i_ctx_ready(ctx_ready[slot]),
        .o_clear_valid(clear_valid[slot]),
        .o_clear(clear[slot]),
        .i_clear_done(clear_done[slot]),
        .o_load_valid(load_valid[slot]),
        .o_load(load[slot]),
        .i_load_ready(load_ready[slot]),
        .i_load_done(load_done[slot]),
        .i_load_error(load_error[slot]),
        .i_load_stream(load_stream[slot]),
        .o_stream_stop(o_stream_stop[slot]),
        .o_stream_job(o_stream_job[slot]),
        .o_call_valid(call_valid[slot]),
        .o_call(call[slot]),
        .i_call_grant(call_grant[slot]),
        .i_call_done(call_done[slot]),
        .i_changed(changed[slot]),
        .o_check_rd_valid(check_rd_valid[slot]),
        .o_check_rd_row(check_rd_row[slot]),
        .i_check_rd_bits(check_rd_bits[slot]),
        .o_block_valid(block_valid[slot]),
        .o_block(block[slot]),
        .i_block_ready(block_ready[slot]),
        .i_drained(drained[slot]),
        .i_written(written[slot]),
        .i_written_pass(written_pass[slot]),
        .i_write_error(write_error[slot]),
        .i_output_idle(output_idle[slot])
    );

    hnl_core_xhat u_xhat (
        .i_clk(core_clk),
        .i_rst_n(i_rst_n),
        .i_load_valid(i_sys_wr_valid && (i_sys_wr.slot == 1'(slot))),
        .i_load_row(i_sys_wr.xhat_row),
        .i_load_bits(load_xhat),
        .i_call_en(xhat_wr_en[slot]),
        .i_call_row(xhat_wr_row),
        .i_call_bits(xhat_wr_bit),
        .o_call_old(xhat_old[slot]),
        .i_check_valid(check_rd_valid[slot]),
        .i_check_row(check_rd_row[slot]),
        .o_check_bits(check_rd_bits[slot]),
        .i_output_valid(output_rd_valid[slot]),
        .i_output_row(output_rd_row[slot]),
        .o_output_bits(output_rd_bits[slot])
    );

    // Hold a load's end until every parity word sent before it is in the store, so that
    // no call reads a word still on its way in. The front end must send an end after its
    // load's last word, and ends of one slot can come a cycle apart, so they are counted.
    assign load_arrived[slot] = i_load_done_valid && (i_load_done_slot == 1'(slot));
    assign load_done[slot] = (load_ends_r[slot] != '0) && (load_drain_r[slot] == '0);
    assign load_error[slot] = load_error_r[slot];
    assign load_stream[slot] = load_stream_r[slot];

    always_ff @(posedge core_clk) begin
      if (!i_rst_n) begin
        load_ends_r[slot]   <= '0;
        load_drain_r[slot]  <= '0;
        load_error_r[slot]  <= 1'b0;
        load_stream_r[slot] <= 1'b0;
      end else begin
        load_ends_r[slot] <= load_ends_r[slot] + LOAD_ENDS_W'(load_arrived[slot])
            - LOAD_ENDS_W'(load_done[slot]);

        // Count down the words ahead of the latest end
        if (load_arrived[slot]) begin
          load_drain_r[slot] <= par_writes_ahead - PAR_AHEAD_W'(par_write_stored);
        end else if ((load_drain_r[slot] != '0) && par_write_stored) begin
          load_drain_r[slot] <= load_drain_r[slot] - 1'b1;
        end

        // Pass an error on with the next end that leaves
        load_error_r[slot] <= (load_error_r[slot] && !load_done[slot])
            || (load_arrived[slot] && i_load_done_error);
        load_stream_r[slot] <= (load_stream_r[slot] && !load_done[slot])
            || (load_arrived[slot] && i_load_done_stream);
      end
    end
  end

  // Permutation copies of both slots
  hnl_core_perm u_perm (
      .i_clk(core_clk),
      .i_rst_n(i_rst_n),
      .i_mem_en(i_mem_en),
      .i_wr_valid(perm_wr_valid),
      .i_wr_row(perm_wr_row),
      .i_wr_data(perm_wr_data),
      .i_rd_valid(perm_rd_valid),
      .i_rd_row(perm_rd_row),
      .o_rd_data(perm_rd_data)
  );

  // Channel hard decisions of loaded rows
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      load_xhat[lane] = i_sys_wr.llr[lane][LLR_W-1];
    end
  end

  // Send contexts one at a time, alternating between the slots
  assign ctx_pick = (ctx_valid[0] && ctx_valid[1]) ? ctx_turn_r : ctx_valid[1];
  assign o_fe_ctx_valid = ctx_valid != '0;
  assign o_fe_ctx = ctx[ctx_pick];
  assign o_fe_ctx_slot_id = SLOT_ID_W'(CORE_ID * NUM_SLOTS) + SLOT_ID_W'(ctx_pick);
  always_comb begin
    ctx_ready = '0;
    ctx_ready[ctx_pick] = i_fe_ctx_ready;
  end

  // Share the load request port the same way
  assign load_pick = (load_valid[0] && load_valid[1]) ? load_turn_r : load_valid[1];
  assign o_load_req_valid = load_valid != '0;
  assign o_load_req = load[load_pick];
  always_comb begin
    load_ready = '0;
    load_ready[load_pick] = i_load_req_ready;
  end

  // Hold a contended choice until its transfer, then favour the other slot
  always_ff @(posedge core_clk) begin
    if (!i_rst_n) begin
      ctx_turn_r   <= 1'b0;
      load_turn_r  <= 1'b0;
      issue_turn_r <= 1'b0;
    end else begin
      // A waiting request keeps the turn, so a second one never replaces it
      if (o_fe_ctx_valid) begin
        ctx_turn_r <= i_fe_ctx_ready ? !ctx_pick : ctx_pick;
      end

      // Pass the turn on a load that the front end holds back for the stream source,
      // because only the source decides when that load can go
      if (o_load_req_valid) begin
        load_turn_r <= (i_load_req_ready || i_load_req_wait) ? !load_pick : load_pick;
      end
      if (issue) begin
        issue_turn_r <= !issue_pick;
      end
    end
  end

  // Issue calls, alternating the slots so one drains while the other streams
  assign issue_pick = (call_valid[0] && call_valid[1]) ? issue_turn_r : call_valid[1];
  assign issue_room = read_call_ready && engine_fifo_ready && par_fetch_ready;
  assign issue = (call_valid != '0) && issue_room;
  always_comb begin
    call_grant = '0;
    call_grant[issue_pick] = issue;
  end
  assign par_fetch = call[issue_pick].par;

  hnl_sync_fifo #(
      .DEPTH(CALL_FIFO_DEPTH),
      .WIDTH($bits(hnl_eng_call_t))
  ) u_call_fifo (
      .i_clk  (core_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .o_ready(engine_fifo_ready),
      .i_data (call[issue_pick].engine),
      .o_valid(engine_call_valid),
      .i_ready(engine_call_ready),
      .o_data (engine_call)
  );

  // Read path
  hnl_core_read u_read (
      .i_clk(core_clk),
      .i_rst_n(i_rst_n),
      .i_call_valid(issue),
      .i_call(call[issue_pick].read),
      .o_call_ready(read_call_ready),
      .o_perm_rd_valid(perm_rd_valid),
      .o_perm_rd_row(perm_rd_row),
      .i_perm_rd_data(perm_rd_data),
      .o_sys_rd_en(sys_rd_en),
      .o_e1_rd_en(e1_rd_en),
      .o_e2_rd_en(e2_rd_en),
      .o_rd_addr(rd_addr),
      .i_sys_rd_data(sys_rd_data),
      .i_e1_rd_data(e1_rd_data),
      .i_e2_rd_data(e2_rd_data),
      .o_in_valid(in_valid),
      .o_in(in_beat),
      .i_in_ready(in_ready),
      .o_tag_valid(tag_push),
      .o_tag(tag_push_data),
      .i_tag_pop(tag_pop)
  );

  // Parity store
  hnl_core_par u_par (
      .i_clk(core_clk),
      .i_rst_n(i_rst_n),
      .i_mem_en(i_mem_en),
      .i_fetch_valid(issue),
      .i_fetch(par_fetch),
      .o_fetch_ready(par_fetch_ready),
      .o_par_valid(par_valid),
      .o_par(par_beat),
      .i_par_ready(par_ready),
      .i_wr_valid(i_par_wr_valid),
      .i_wr(i_par_wr),
      .o_wr_ready(o_par_wr_ready),
      .o_wr_ahead(par_writes_ahead),
      .o_wr_stored(par_write_stored),
      .o_ram_en(par_ram_en),
      .o_ram_addr(par_ram_addr)
  );

  // Threshold engine
  hnl_engine u_engine (
      .i_clk(core_clk),
      .i_rst_n(i_rst_n),
      .i_call_valid(engine_call_valid),
      .o_call_ready(engine_call_ready),
      .i_call(engine_call),
      .i_in_valid(in_valid),
      .o_in_ready(in_ready),
      .i_in(in_beat),
      .i_par_valid(par_valid),
      .o_par_ready(par_ready),
      .i_par(par_beat),
      .o_out_valid(out_valid),
      .o_out(out_beat),
      .o_idle(engine_idle)
  );

  // Write addresses between read and write
  hnl_core_delay u_delay (
      .i_clk(core_clk),
      .i_rst_n(i_rst_n),
      .i_mem_en(i_mem_en),
      .i_push(tag_push),
      .i_push_tag(tag_push_data),
      .o_head_valid(tag_valid),
      .o_head(tag_head),
      .i_pop(tag_pop)
  );

  // Write path
  hnl_core_write u_write (
      .i_clk(core_clk),
      .i_rst_n(i_rst_n),
      .i_out_valid(out_valid),
      .i_out(out_beat),
      .i_tag_valid(tag_valid),
      .i_tag(tag_head),
      .o_tag_pop(tag_pop),
      .i_clear_valid(clear_valid),
      .i_clear(clear),
      .o_clear_done(clear_done),
      .o_e1_wr_en(e1_wr_en),
      .o_e1_wr_addr(e1_wr_addr),
      .o_e1_wr_data(e1_wr_data),
      .o_e1_wr_mask(e1_wr_mask),
      .o_e2_wr_en(e2_wr_en),
      .o_e2_wr_addr(e2_wr_addr),
      .o_e2_wr_data(e2_wr_data),
      .o_e2_wr_mask(e2_wr_mask),
      .o_e1_wr_slot(e1_wr_slot),
      .o_e2_wr_slot(e2_wr_slot),
      .o_e1_wr_clear(e1_wr_clear),
      .o_e2_wr_clear(e2_wr_clear),
      .o_xhat_wr_en(xhat_wr_en),
      .o_xhat_wr_row(xhat_wr_row),
      .o_xhat_wr_bit(xhat_wr_bit),
      .i_xhat_old(xhat_old),
      .o_call_done(call_done),
      .o_changed(changed)
  );

  // Channel and extrinsic stores
  hnl_core_stores u_stores (
      .i_clk(core_clk),
      .i_rst_n(i_rst_n),
      .i_mem_en(i_mem_en),
      .i_sys_rd_en(sys_rd_en),
      .i_e1_rd_en(e1_rd_en),
      .i_e2_rd_en(e2_rd_en),
      .i_rd_addr(rd_addr),
      .o_sys_rd_data(sys_rd_data),
      .o_e1_rd_data(e1_rd_data),
      .o_e2_rd_data(e2_rd_data),
      .i_sys_wr_valid(i_sys_wr_valid),
      .i_sys_wr_row(i_sys_wr.row),
      .i_sys_wr_llr(i_sys_wr.llr),
      .i_e1_wr_en(e1_wr_en),
      .i_e1_wr_addr(e1_wr_addr),
      .i_e1_wr_data(e1_wr_data),
      .i_e1_wr_mask(e1_wr_mask),
      .i_e2_wr_en(e2_wr_en),
      .i_e2_wr_addr(e2_wr_addr),
      .i_e2_wr_data(e2_wr_data),
      .i_e2_wr_mask(e2_wr_mask)
  );

  // CRC and output
  hnl_core_output u_output (
      .i_clk(core_clk),
      .i_rst_n(i_rst_n),
      .i_block_valid(block_valid),
      .i_block(block),
      .o_block_ready(block_ready),
      .o_rd_valid(output_rd_valid),
      .o_rd_row(output_rd_row),
      .i_rd_bits(output_rd_bits),
      .o_wr_req_valid(o_out_req_valid),
      .o_wr_req(o_out_req),
      .i_wr_req_ready(i_out_req_ready),
      .o_wr_data_valid(o_out_data_valid),
      .o_wr_data(o_out_data),
      .i_wr_data_ready(i_out_data_ready),
      .i_wr_resp_valid(i_out_resp_valid),
      .i_wr_resp(i_out_resp),
      .o_drained(drained),
      .o_written(written),
      .o_written_pass(written_pass),
      .o_write_error(write_error),
      .o_idle(output_idle)
  );

  // Take the slot of a store read from its write tag, which the read path pushes in
  // the cycle before the read enables
  always_ff @(posedge core_clk) begin
    if (!i_rst_n) begin
      read_slot_r <= 1'b0;
    end else if (tag_push) begin
      read_slot_r <= tag_push_data.slot;
    end
  end

  // Count the accesses of each slot's jobs in two parts, because a slot's next job loads
  // while its last job still calls. The load side restarts at dispatch and the call side
  // at promotion. Parity regions of slot 1 follow those of slot 0.
  assign par_slot = par_ram_addr >= PAR_ADDR_W'(2 * PAR_REGION_WORDS);

  hnl_core_count u_count_load (
      .i_clk(core_clk),
      .i_rst_n(i_rst_n),
      .i_mem_en(i_mem_en),
      .i_start(i_dispatch_valid),
      .i_sys_rd(1'b0),
      .i_e1_rd(1'b0),
      .i_e2_rd(1'b0),
      .i_rd_slot(1'b0),
      .i_sys_wr(i_sys_wr_valid),
      .i_sys_wr_slot(i_sys_wr.slot),
      .i_e1_wr((e1_wr_en != '0) && e1_wr_clear),
      .i_e1_wr_slot(e1_wr_slot),
      .i_e2_wr((e2_wr_en != '0) && e2_wr_clear),
      .i_e2_wr_slot(e2_wr_slot),
      .i_par(par_write_stored),
      .i_par_slot(par_slot),
      .i_perm(perm_wr_valid),
      .o_accesses(load_accesses)
  );

  hnl_core_count u_count_call (
      .i_clk(core_clk),
      .i_rst_n(i_rst_n),
      .i_mem_en(i_mem_en),
      .i_start(promote),
      .i_sys_rd(sys_rd_en != '0),
      .i_e1_rd(e1_rd_en != '0),
      .i_e2_rd(e2_rd_en != '0),
      .i_rd_slot(read_slot_r),
      .i_sys_wr(1'b0),
      .i_sys_wr_slot(1'b0),
      .i_e1_wr((e1_wr_en != '0) && !e1_wr_clear),
      .i_e1_wr_slot(e1_wr_slot),
      .i_e2_wr((e2_wr_en != '0) && !e2_wr_clear),
      .i_e2_wr_slot(e2_wr_slot),
      .i_par(par_ram_en && !par_write_stored),
      .i_par_slot(par_slot),
      .i_perm(perm_rd_valid),
      .o_accesses(call_accesses)
  );

  assign o_busy = (slot_busy != '0) || !engine_idle;

  // Assertions
  a_ctx_held :
  assert property (@(posedge core_clk) disable iff (!i_rst_n)
      o_fe_ctx_valid && !i_fe_ctx_ready |=> o_fe_ctx_valid && $stable(
      o_fe_ctx_slot_id
  ))
  else $error("%m: context request withdrawn");

  a_load_req_held :
  assert property (@(posedge core_clk) disable iff (!i_rst_n)
      o_load_req_valid && !i_load_req_ready && !i_load_req_wait |=> o_load_req_valid && $stable(
      o_load_req
  ))
  else $error("%m: load request changed before it was taken or held back");

  a_load_wait_shown :
  assert property (@(posedge core_clk) disable iff (!i_rst_n)
      i_load_req_wait |-> o_load_req_valid && !i_load_req_ready)
  else $error("%m: load held back while taken or not shown");

  a_load_wait_turns :
  assert property (@(posedge core_clk) disable iff (!i_rst_n)
      (load_valid == '1) && i_load_req_wait |=> load_pick != $past(
      load_pick
  ))
  else $error("%m: held-back load kept the port from the other slot");

  a_issue_one_slot :
  assert property (@(posedge core_clk) disable iff (!i_rst_n) $onehot0(call_grant))
  else $error("%m: two calls issued at once");

  a_sys_write_slot_busy :
  assert property (@(posedge core_clk) disable iff (!i_rst_n)
      i_sys_wr_valid |-> slot_busy[i_sys_wr.slot])
  else $error("%m: store write for an idle slot");

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_load_end_checks
    a_load_ends_room :
    assert property (@(posedge core_clk) disable iff (!i_rst_n)
        load_arrived[slot] |-> load_ends_r[slot] != '1)
    else $error("%m: slot %0d holds too many load ends", slot);
  end

  a_load_done_expected :
  assert property (@(posedge core_clk) disable iff (!i_rst_n)
      i_load_done_valid |-> slot_busy[i_load_done_slot])
  else $error("%m: load done for an idle slot");

  a_copy_to_busy_slot :
  assert property (@(posedge core_clk) disable iff (!i_rst_n)
      ((i_copy_head_valid | i_copy_perm_valid) & ~slot_busy) == '0)
  else $error("%m: profile copy beat for an idle slot");

  a_slot_region :
  assert property (@(posedge core_clk) disable iff (!i_rst_n)
      i_sys_wr_valid |-> (int'(i_sys_wr.row) >= int'(i_sys_wr.slot) * STORE_ROWS_PER_SLOT)
      && (int'(i_sys_wr.row) < (int'(i_sys_wr.slot) + 1) * STORE_ROWS_PER_SLOT))
  else $error("%m: store row %0d outside slot %0d", i_sys_wr.row, i_sys_wr.slot);

  a_clock_enabled_when_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_dispatch_valid != '0) |-> i_clk_en && i_mem_en)
  else $error("%m: dispatch to a sleeping core");

endmodule
