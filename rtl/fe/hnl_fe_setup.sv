// Front-end load setup

module hnl_fe_setup
  import hnl_pkg::*;
  import hnl_fe_pkg::*;
#(
    parameter  int NUM_CORES_P = NUM_CORES,
    localparam int CORE_IDX_W  = (NUM_CORES_P > 1) ? $clog2(NUM_CORES_P) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic i_ctx_busy,

    // Load requests, one port per core
    input  logic          i_load_valid[NUM_CORES_P],
    output logic          o_load_ready[NUM_CORES_P],
    output logic          o_load_wait [NUM_CORES_P],
    input  hnl_load_req_t i_load      [NUM_CORES_P],

    // Context of the requesting slot
    output logic                         o_ctx_rd_en,
    output logic         [SLOT_ID_W-1:0] o_ctx_rd_slot,
    input  hnl_fe_slot_t                 i_ctx_rd_data,

    // Stream flag and channel of every slot, and the stream unit's outstanding requests
    input logic [NUM_CORES_P*NUM_SLOTS-1:0]                i_slot_stream,
    input logic [NUM_CORES_P*NUM_SLOTS-1:0][CHANNEL_W-1:0] i_slot_channel,
    input logic [NUM_STREAM_CHANNELS-1:0]                  i_stream_pending,

    // DMA requests of the load
    output logic          o_in_req_valid,
    input  logic          i_in_req_ready,
    output hnl_dma_req_t  o_in_req,
    output logic          o_harq_rd_req_valid,
    input  logic          i_harq_rd_req_ready,
    output hnl_dma_req_t  o_harq_rd_req,
    output logic          o_harq_wr_req_valid,
    input  logic          i_harq_wr_req_ready,
    output hnl_dma_wreq_t o_harq_wr_req,

    // Load record for the datapath
    output logic         o_rec_valid,
    input  logic         i_rec_ready,
    output hnl_fe_load_t o_rec,

    // Transmission request of a stream load
    output logic                                o_treq_valid,
    input  logic                                i_treq_ready,
    output logic               [ CHANNEL_W-1:0] o_treq_channel,
    output logic               [  JOB_ID_W-1:0] o_treq_job,
    output logic               [FE_BYTES_W-1:0] o_treq_bytes,
    output logic                                o_treq_first,
    output logic                                o_treq_last,
    output hnl_fe_stream_rec_t                  o_treq_rec
);

  localparam int TRANS_W = CHAIN_W + 1;
  localparam int KEPT_W = KEPT_SUM_W;
  localparam int PIECES = 3;
  localparam int PIECE_W = (TRANS_W + PIECES - 1) / PIECES;
  localparam int PART_W = PIECE_W + KEPT_W;
  localparam int BYTE_OFFSET_W = 30;
  localparam int ADDR_HIGH_W = AXI_ADDR_W - BYTE_OFFSET_W;
  localparam int STAGES = 7;

  // Offsets are sums of products of the transmission with per-profile counts. Each
  // product is taken in three pieces of the transmission number, and each address
  // in two halves, so no stage holds more than one narrow multiply or add.
  typedef struct packed {
    logic [PIECES-1:0][PART_W-1:0] sys;
    logic [PIECES-1:0][PART_W-1:0] in;
    logic [PIECES-1:0][PART_W-1:0] harq;
  } partials_t;

  // Add the partial products at their piece offsets
  function automatic logic [BYTE_OFFSET_W-1:0] join_pieces(logic [PIECES-1:0][PART_W-1:0] parts);
    return BYTE_OFFSET_W'(parts[0]) + (BYTE_OFFSET_W'(parts[1]) << PIECE_W)
        + (BYTE_OFFSET_W'(parts[2]) << (2 * PIECE_W));
  endfunction

  // Extend a keep mask from 32 to 48 positions
  function automatic logic [KEEP_EXT_W-1:0] extend_keep(logic [PUNCT_PERIOD_MAX-1:0] keep,
                                                        logic [PUNCT_PERIOD_W-1:0] period);
    logic [KEEP_EXT_W-PUNCT_PERIOD_MAX-1:0] extension;
    extension = (KEEP_EXT_W - PUNCT_PERIOD_MAX)'(keep >> REPEAT_SHIFTS[period]);
    return {extension, keep};
  endfunction

  typedef struct packed {
    logic [BYTE_OFFSET_W:0] in_low;
    logic [BYTE_OFFSET_W:0] harq_in_low;
    logic [BYTE_OFFSET_W:0] harq_out_low;
  } addr_low_t;

  localparam int SLOTS = NUM_CORES_P * NUM_SLOTS;
  localparam int SLOT_IDX_W = $clog2(SLOTS);

  // Arbitration and pipeline control
  logic [NUM_CORES_P-1:0] request;
  logic [NUM_CORES_P-1:0] waits;
  logic [NUM_STREAM_CHANNELS-1:0] channel_busy_r;
  logic [SLOT_IDX_W-1:0] pick_slot;
  logic pick_valid_nxt;
  logic [CORE_IDX_W-1:0] pick_nxt;
  logic [CORE_IDX_W-1:0] taken_nxt;
  logic [CORE_IDX_W:0] pick_after_pick;
  logic [CORE_IDX_W:0] pick_after_taken;
  logic pick_valid_r;
  logic [CORE_IDX_W-1:0] pick_r;
  logic [CORE_IDX_W-1:0] taken_r;
  logic hold;
  logic accept;
  logic advance;
  logic [STAGES-2:0] valid_r;
  logic [STAGES-2:0] load;

  // Stage contents
  hnl_load_req_t req_r[0:STAGES-2];
  hnl_fe_slot_t ctx_r[1:STAGES-2];
  logic [TRANS_W-1:0] chain_part_r;
  logic [KEPT_W-1:0] kept_sum_r[1:3];
  logic [KEPT_W-1:0] parity_sum_r[1:3];
  partials_t partials_r;
  logic [BYTE_OFFSET_W-1:0] sys_offset_r;
  logic [BYTE_OFFSET_W-1:0] in_parity_r;
  logic [BYTE_OFFSET_W-1:0] harq_parity_r;
  logic [BYTE_OFFSET_W-1:0] in_offset_r;
  logic [BYTE_OFFSET_W-1:0] harq_offset_r;
  logic [XFER_LEN_W-1:0] in_bytes_r[4:5];
  logic [XFER_LEN_W-1:0] harq_bytes_r[4:5];
  addr_low_t addr_low_r;
  logic [TRANS_W-1:0] last_trans_r;
  logic [STAGES-2:2] first_r;
  logic [STAGES-2:2] last_r;

  // Issue stage
  logic in_pending_r;
  logic harq_rd_pending_r;
  logic harq_wr_pending_r;
  logic rec_pending_r;
  logic treq_pending_r;
  logic treq_pending_nxt;
  logic in_pending_nxt;
  logic harq_rd_pending_nxt;
  logic harq_wr_pending_nxt;
  logic rec_pending_nxt;
  hnl_dma_req_t in_req_r;
  hnl_dma_req_t harq_rd_req_r;
  hnl_dma_wreq_t harq_wr_req_r;
  hnl_fe_load_t rec_r;
  logic [CHANNEL_W-1:0] treq_channel_r;
  logic treq_first_r;
  logic treq_last_r;

  // Take a core's load, and move the whole pipeline when the issue stage is free. A stream
  // load waits outside the pipeline while its channel has a request outstanding or in setup,
  // because the stream source decides when that request is answered. The core is told, so
  // that it shows the load of its other slot meanwhile.
  for (genvar core = 0; core < NUM_CORES_P; core++) begin : g_request
    logic [SLOT_IDX_W-1:0] slot;
    logic [CHANNEL_W-1:0] channel;
    assign slot = SLOT_IDX_W'(core * NUM_SLOTS) + SLOT_IDX_W'(i_load[core].slot_id[0]);
    assign channel = i_slot_channel[slot];
    assign waits[core] = i_slot_stream[slot] && (i_stream_pending[channel] || channel_busy_r[channel]);
    assign request[core] = i_load_valid[core] && !waits[core];
    assign o_load_ready[core] = accept && (pick_r == CORE_IDX_W'(core));
    assign o_load_wait[core] = i_load_valid[core] && waits[core];
  end

  assign pick_slot = SLOT_IDX_W'(int'(pick_r) * NUM_SLOTS) + SLOT_IDX_W'(i_load[pick_r].slot_id[0]);

  // Pick the first requesting core after the last one taken, round robin
  function automatic logic [CORE_IDX_W:0] round_robin(logic [NUM_CORES_P-1:0] requests,
                                                      logic [CORE_IDX_W-1:0] last);
    logic found;
    logic [CORE_IDX_W-1:0] index;
    found = 1'b0;
    index = '0;
    for (int core = 0; core < NUM_CORES_P; core++) begin
      if (!found && requests[core] && (CORE_IDX_W'(core) > last)) begin
        found = 1'b1;
        index = CORE_IDX_W'(core);
      end
    end
    for (int core = 0; core < NUM_CORES_P; core++) begin
      if (!found && requests[core]) begin
        found = 1'b1;
        index = CORE_IDX_W'(core);
      end
    end
    return {found, index};
  endfunction

  // Register the round-robin pick from this cycle's requests, after the core taken
  // last, so that the arbitration ends at a flop and the context read address is
  // selected by the picked core. The picks after the picked core and after the
  // last core taken are both formed, and the take only selects between them.
  assign taken_nxt = accept ? pick_r : taken_r;
  assign pick_after_pick = round_robin(request, pick_r);
  assign pick_after_taken = round_robin(request, taken_r);
  assign {pick_valid_nxt, pick_nxt} = accept ? pick_after_pick : pick_after_taken;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      pick_r <= '0;
      taken_r <= CORE_IDX_W'(NUM_CORES_P - 1);
    end else begin
      pick_valid_r <= pick_valid_nxt;
      pick_r <= pick_nxt;
      taken_r <= taken_nxt;
    end
  end

  // Mark a channel from the take of its load until the stream unit shows the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      channel_busy_r <= '0;
    end else begin
      if (o_treq_valid && i_treq_ready) begin
        channel_busy_r[treq_channel_r] <= 1'b0;
      end
      if (accept && i_slot_stream[pick_slot]) begin
        channel_busy_r[i_slot_channel[pick_slot]] <= 1'b1;
      end
    end
  end

  assign in_pending_nxt = in_pending_r && !(o_in_req_valid && i_in_req_ready);
  assign harq_rd_pending_nxt = harq_rd_pending_r && !(o_harq_rd_req_valid && i_harq_rd_req_ready);
  assign harq_wr_pending_nxt = harq_wr_pending_r && !(o_harq_wr_req_valid && i_harq_wr_req_ready);
  assign rec_pending_nxt = rec_pending_r && !(o_rec_valid && i_rec_ready);
  assign treq_pending_nxt = treq_pending_r && !(o_treq_valid && i_treq_ready);
  assign advance = !(in_pending_nxt || harq_rd_pending_nxt || harq_wr_pending_nxt || rec_pending_nxt
      || treq_pending_nxt);
  assign accept = i_enable && !i_ctx_busy && pick_valid_r && request[pick_r] && advance;

  // Read the context of the picked load, and again in every cycle that stage 0
  // holds, because the memory shows a word only in the cycle after its read. The
  // read leaves out the stream checks of the take, so a picked load that has
  // just come to wait reads a word that nothing uses.
  assign hold = valid_r[0] && !advance;
  assign o_ctx_rd_en = hold
      || (i_enable && !i_ctx_busy && pick_valid_r && i_load_valid[pick_r] && advance);
  assign o_ctx_rd_slot = hold ? req_r[0].slot_id : i_load[pick_r].slot_id;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (advance) begin
      valid_r <= {valid_r[STAGES-3:0], accept};
    end
  end

  // Each stage loads only behind a valid one
  assign load = {(STAGES - 1) {advance}} & {valid_r[STAGES-3:0], accept};

  // Wait for the context read in stage 0, then take it and clip the transmission
  always_ff @(posedge i_clk) begin
    if (load[0]) begin
      req_r[0] <= i_load[pick_r];
    end
    if (load[1]) begin
      req_r[1] <= req_r[0];
      ctx_r[1] <= i_ctx_rd_data;
      chain_part_r <= (req_r[0].transmission < TRANS_W'(i_ctx_rd_data.chain_len))
          ? req_r[0].transmission : TRANS_W'(i_ctx_rd_data.chain_len);
      kept_sum_r[1] <= i_ctx_rd_data.kept_sum;
      parity_sum_r[1] <= KEPT_W'(i_ctx_rd_data.n_par) << 1;
      last_trans_r <= TRANS_W'(i_ctx_rd_data.chain_len) + TRANS_W'(i_ctx_rd_data.msc) - 1'b1;
    end
    if (load[2]) begin
      first_r[2] <= (req_r[1].transmission == '0);
      last_r[2]  <= (req_r[1].transmission == last_trans_r);
    end
    for (int stage = 3; stage < STAGES - 1; stage++) begin
      if (load[stage]) begin
        first_r[stage] <= first_r[stage-1];
        last_r[stage]  <= last_r[stage-1];
      end
    end
    for (int stage = 2; stage < STAGES - 1; stage++) begin
      if (load[stage]) begin
        req_r[stage] <= req_r[stage-1];
        ctx_r[stage] <= ctx_r[stage-1];
      end
    end
    for (int stage = 2; stage <= 3; stage++) begin
      if (load[stage]) begin
        kept_sum_r[stage]   <= kept_sum_r[stage-1];
        parity_sum_r[stage] <= parity_sum_r[stage-1];
      end
    end
  end

  // Stage 2: partial products of the three pieces of the transmission number
  always_ff @(posedge i_clk) begin
    if (load[2]) begin
      for (int piece = 0; piece < PIECES; piece++) begin
        logic [PIECE_W-1:0] chain_piece;
        logic [PIECE_W-1:0] trans_piece;
        chain_piece = PIECE_W'(chain_part_r >> (piece * PIECE_W));
        trans_piece = PIECE_W'(req_r[1].transmission >> (piece * PIECE_W));
        partials_r.sys[piece]  <= PART_W'(chain_piece) * PART_W'(ctx_r[1].t_len);
        partials_r.in[piece]   <= PART_W'(trans_piece) * PART_W'(kept_sum_r[1]);
        partials_r.harq[piece] <= PART_W'(trans_piece) * PART_W'(parity_sum_r[1]);
      end
    end
  end

  // Stage 3: whole products
  always_ff @(posedge i_clk) begin
    if (load[3]) begin
      sys_offset_r  <= join_pieces(partials_r.sys);
      in_parity_r   <= join_pieces(partials_r.in);
      harq_parity_r <= join_pieces(partials_r.harq);
    end
  end

  // Stage 4: offsets into the input and HARQ buffers, and the byte counts
  always_ff @(posedge i_clk) begin
    if (load[4]) begin
      in_offset_r <= sys_offset_r + in_parity_r;
      harq_offset_r <= sys_offset_r + harq_parity_r;
      in_bytes_r[4] <= (req_r[3].has_systematic ? XFER_LEN_W'(ctx_r[3].t_len) : '0)
          + XFER_LEN_W'(kept_sum_r[3]);
      harq_bytes_r[4] <= (req_r[3].has_systematic ? XFER_LEN_W'(ctx_r[3].t_len) : '0)
          + XFER_LEN_W'(parity_sum_r[3]);
    end
    if (load[5]) begin
      in_bytes_r[5]   <= in_bytes_r[4];
      harq_bytes_r[5] <= harq_bytes_r[4];
    end
  end

  // Stage 5: low halves of the addresses, with their carries
  always_ff @(posedge i_clk) begin
    if (load[5]) begin
      addr_low_r.in_low <= (BYTE_OFFSET_W + 1)'(ctx_r[4].in_addr[BYTE_OFFSET_W-1:0])
          + (BYTE_OFFSET_W + 1)'(in_offset_r);
      addr_low_r.harq_in_low <= (BYTE_OFFSET_W + 1)'(ctx_r[4].harq_in_addr[BYTE_OFFSET_W-1:0])
          + (BYTE_OFFSET_W + 1)'(harq_offset_r);
      addr_low_r.harq_out_low <= (BYTE_OFFSET_W + 1)'(ctx_r[4].harq_out_addr[BYTE_OFFSET_W-1:0])
          + (BYTE_OFFSET_W + 1)'(harq_offset_r);
    end
  end

  // Stage 6: hold each request until it is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_pending_r <= 1'b0;
      harq_rd_pending_r <= 1'b0;
      harq_wr_pending_r <= 1'b0;
      rec_pending_r <= 1'b0;
      treq_pending_r <= 1'b0;
    end else if (advance) begin
      in_pending_r <= valid_r[STAGES-2] && !ctx_r[5].stream && (in_bytes_r[5] != '0);
      harq_rd_pending_r <= valid_r[STAGES-2] && !ctx_r[5].stream && ctx_r[5].harq_combine;
      harq_wr_pending_r <= valid_r[STAGES-2] && !ctx_r[5].stream && ctx_r[5].harq_store;
      rec_pending_r <= valid_r[STAGES-2] && !ctx_r[5].stream;
      treq_pending_r <= valid_r[STAGES-2] && ctx_r[5].stream;
    end else begin
      in_pending_r <= in_pending_nxt;
      harq_rd_pending_r <= harq_rd_pending_nxt;
      harq_wr_pending_r <= harq_wr_pending_nxt;
      rec_pending_r <= rec_pending_nxt;
      treq_pending_r <= treq_pending_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && valid_r[STAGES-2]) begin
      in_req_r.addr <= {
        ctx_r[5].in_addr[AXI_ADDR_W-1:BYTE_OFFSET_W] + ADDR_HIGH_W'(addr_low_r.in_low[BYTE_OFFSET_W]),
        addr_low_r.in_low[BYTE_OFFSET_W-1:0]
      };
      in_req_r.bytes <= in_bytes_r[5];
      in_req_r.job_id <= ctx_r[5].job_id;
      harq_rd_req_r.addr <= {
        ctx_r[5].harq_in_addr[AXI_ADDR_W-1:BYTE_OFFSET_W] + ADDR_HIGH_W'(addr_low_r.harq_in_low[BYTE_OFFSET_W]),
        addr_low_r.harq_in_low[BYTE_OFFSET_W-1:0]
      };
      harq_rd_req_r.bytes <= harq_bytes_r[5];
      harq_rd_req_r.job_id <= ctx_r[5].job_id;
      harq_wr_req_r.addr <= {
        ctx_r[5].harq_out_addr[AXI_ADDR_W-1:BYTE_OFFSET_W] + ADDR_HIGH_W'(addr_low_r.harq_out_low[BYTE_OFFSET_W]),
        addr_low_r.harq_out_low[BYTE_OFFSET_W-1:0]
      };
      harq_wr_req_r.bytes <= harq_bytes_r[5];
      harq_wr_req_r.job_id <= ctx_r[5].job_id;
      harq_wr_req_r.buffer <= WBUF_HARQ;
      rec_r.slot_id <= req_r[5].slot_id;
      rec_r.stream <= ctx_r[5].stream;
      rec_r.skip <= 1'b0;
      rec_r.stream_error <= 1'b0;
      rec_r.has_systematic <= req_r[5].has_systematic;
      rec_r.has_input <= (in_bytes_r[5] != '0);
      rec_r.in_bytes <= FE_BYTES_W'(in_bytes_r[5]);
      rec_r.harq_bytes <= FE_BYTES_W'(harq_bytes_r[5]);
      rec_r.harq_combine <= ctx_r[5].harq_combine;
      rec_r.harq_store <= ctx_r[5].harq_store;
      rec_r.sys_row_base <= req_r[5].sys_row_base;
      rec_r.xhat_row_base <= req_r[5].xhat_row_base;
      rec_r.par_upper_base <= req_r[5].par_upper_base;
      rec_r.par_lower_base <= req_r[5].par_lower_base;
      rec_r.t_len <= ctx_r[5].t_len;
      rec_r.n_par <= ctx_r[5].n_par;
      rec_r.period <= ctx_r[5].period;
      rec_r.phase_step <= PHASE_STEPS[ctx_r[5].period];
      for (int comp = 0; comp < 2; comp++) begin
        rec_r.keep[comp] <= extend_keep(ctx_r[5].keep[comp], ctx_r[5].period);
      end
      treq_channel_r <= ctx_r[5].channel;
      treq_first_r <= first_r[5];
      treq_last_r <= last_r[5];
    end
  end


  assign o_in_req_valid = in_pending_r;
  assign o_in_req = in_req_r;
  assign o_harq_rd_req_valid = harq_rd_pending_r;
  assign o_harq_rd_req = harq_rd_req_r;
  assign o_harq_wr_req_valid = harq_wr_pending_r;
  assign o_harq_wr_req = harq_wr_req_r;
  assign o_rec_valid = rec_pending_r;
  assign o_rec = rec_r;

  // A stream load hands its record and HARQ addresses to the stream unit
  assign o_treq_valid = treq_pending_r;
  assign o_treq_channel = treq_channel_r;
  assign o_treq_job = in_req_r.job_id;
  assign o_treq_bytes = rec_r.in_bytes;
  assign o_treq_first = treq_first_r;
  assign o_treq_last = treq_last_r;
  assign o_treq_rec.load = rec_r;
  assign o_treq_rec.harq_rd_addr = harq_rd_req_r.addr;
  assign o_treq_rec.harq_wr_addr = harq_wr_req_r.addr;

  // Assertions
  a_context_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[0] |-> ($past(
      o_ctx_rd_en
  ) && ($past(
      o_ctx_rd_slot
  ) == req_r[0].slot_id)))
  else $error("%m: stage 0 holds slot %0d without its context read", req_r[0].slot_id);

  a_load_from_own_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> ((int'(i_load[pick_r].slot_id) >> 1) == int'(pick_r)))
  else $error("%m: core %0d asked to load slot %0d", pick_r, i_load[pick_r].slot_id);

  a_pick_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(pick_r) < NUM_CORES_P) && (int'(taken_r) < NUM_CORES_P))
  else $error("%m: pick %0d or last take %0d past the cores", pick_r, taken_r);

  a_stream_issue_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_treq_valid |-> !(o_in_req_valid || o_harq_rd_req_valid || o_harq_wr_req_valid || o_rec_valid))
  else $error("%m: stream load issued a DMA request or a memory record");

  a_channel_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && i_slot_stream[pick_slot]) |-> !channel_busy_r[i_slot_channel[pick_slot]]
      && !i_stream_pending[i_slot_channel[pick_slot]])
  else $error("%m: stream load taken while its channel waits");

`ifndef SYNTHESIS
  // Count the takes of other cores while a core requests without a break
  for (genvar core = 0; core < NUM_CORES_P; core++) begin : g_fair_checks
    int passed_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !request[core] || o_load_ready[core]) begin
        passed_r <= 0;
      end else if (accept) begin
        passed_r <= passed_r + 1;
      end
    end

    a_pick_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_r < NUM_CORES_P)
    else $error("%m: core %0d passed over %0d times", core, passed_r);
  end
`endif

  for (genvar core = 0; core < NUM_CORES_P; core++) begin : g_wait_checks
    a_wait_not_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_load_wait[core] |-> !o_load_ready[core])
    else $error("%m: load of core %0d taken while held back", core);
  end

  a_treq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_treq_valid && !i_treq_ready) |=> (o_treq_valid && $stable(
      {o_treq_channel, o_treq_job, o_treq_bytes, o_treq_first, o_treq_last, o_treq_rec}
  )))
  else $error("%m: stream request changed before it was taken");

  a_in_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_in_req_valid && !i_in_req_ready) |=> (o_in_req_valid && $stable(
      o_in_req
  )))
  else $error("%m: input request changed before it was taken");

endmodule
