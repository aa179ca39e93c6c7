// Front-end slot contexts

module hnl_fe_context
  import hnl_pkg::*;
  import hnl_fe_pkg::*;
#(
    parameter  int NUM_CORES_P = NUM_CORES,
    localparam int CORE_IDX_W  = (NUM_CORES_P > 1) ? $clog2(NUM_CORES_P) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // One context bus per core
    input  logic                            i_ctx_valid[NUM_CORES_P],
    output logic                            o_ctx_ready[NUM_CORES_P],
    input  hnl_fe_context_t                 i_ctx      [NUM_CORES_P],
    input  logic            [SLOT_ID_W-1:0] i_ctx_slot [NUM_CORES_P],

    // Loads wait while a context is being prepared
    output logic o_busy,

    // Context reads, one cycle after the request
    input  logic                         i_rd_en,
    // A build with few cores reads only the low bits of the slot number
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [SLOT_ID_W-1:0] i_rd_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output hnl_fe_slot_t                 o_rd_data,

    // Stream flag and channel of every slot, for the load arbiter
    output logic [NUM_CORES_P*NUM_SLOTS-1:0]                o_slot_stream,
    output logic [NUM_CORES_P*NUM_SLOTS-1:0][CHANNEL_W-1:0] o_slot_channel
);

  localparam int SLOT_W = $bits(hnl_fe_slot_t);
  localparam int SLOTS = NUM_CORES_P * NUM_SLOTS;
  localparam int SLOT_IDX_W = $clog2(SLOTS);
  localparam int SPAN_W = 7;

  typedef enum logic [1:0] {
    CTX_IDLE   = 2'd0,
    CTX_TAKE   = 2'd1,
    CTX_EXTEND = 2'd2,
    CTX_WRITE  = 2'd3
  } ctx_state_e;

  ctx_state_e state_r;
  ctx_state_e state_nxt;
  logic [NUM_CORES_P-1:0] request;
  logic arb_valid;
  logic [CORE_IDX_W-1:0] arb_index;
  logic [NUM_CORES_P-1:0] unused_grant;
  logic pick;
  logic accept;
  logic [CORE_IDX_W-1:0] pick_r;
  hnl_fe_context_t selected;
  logic [PUNCT_PERIOD_W-1:0] period;

  hnl_fe_slot_t slot_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOT_ID_W-1:0] slot_id_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SPAN_W-1:0] span_r;
  logic extended;
  logic [SLOTS-1:0] slot_stream_r;
  logic [SLOTS-1:0][CHANNEL_W-1:0] slot_channel_r;

  // Pick a core round robin, then take its context in the next cycle through a registered select
  for (genvar core = 0; core < NUM_CORES_P; core++) begin : g_request
    assign request[core] = i_ctx_valid[core];
    assign o_ctx_ready[core] = accept && (pick_r == CORE_IDX_W'(core));
  end

  hnl_dma_arbiter #(
      .N(NUM_CORES_P)
  ) u_arbiter (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_request(request),
      .i_advance(pick),
      .o_valid(arb_valid),
      .o_index(arb_index),
      .o_grant(unused_grant)
  );

  assign pick = i_enable && arb_valid && (state_r == CTX_IDLE);
  assign accept = (state_r == CTX_TAKE);
  assign selected = i_ctx[pick_r];

  always_ff @(posedge i_clk) begin
    if (pick) begin
      pick_r <= arb_index;
    end
  end

  // Commit keeps the period in 1..32, and anything else is taken as 32
  always_comb begin
    period = selected.profile.fields.punct_period;
    if ((period == '0) || (period > PUNCT_PERIOD_W'(PUNCT_PERIOD_MAX))) begin
      period = PUNCT_PERIOD_W'(PUNCT_PERIOD_MAX);
    end
  end

  // Repeat each keep mask with its period, doubling the filled span every cycle
  assign extended = (span_r >= SPAN_W'(PUNCT_PERIOD_MAX));

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      CTX_IDLE: begin
        if (pick) begin
          state_nxt = CTX_TAKE;
        end
      end
      CTX_TAKE: begin
        state_nxt = CTX_EXTEND;
      end
      CTX_EXTEND: begin
        if (extended) begin
          state_nxt = CTX_WRITE;
        end
      end
      default: begin
        state_nxt = CTX_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CTX_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      slot_id_r <= i_ctx_slot[pick_r];
      slot_r.job_id <= selected.job.job_id;
      slot_r.stream <= selected.job.flag_stream;
      slot_r.channel <= selected.job.channel;
      slot_r.msc <= selected.profile.fields.msc;
      slot_r.in_addr <= selected.job.in_addr;
      slot_r.harq_in_addr <= selected.job.harq_in_addr;
      slot_r.harq_out_addr <= selected.job.harq_out_addr;
      slot_r.chain_len <= selected.job.chain_len;
      slot_r.harq_combine <= selected.job.flag_harq_combine;
      slot_r.harq_store <= selected.job.flag_harq_store;
      slot_r.t_len <= selected.profile.fields.t_len;
      slot_r.n_par <= selected.profile.derived.n_par;
      slot_r.kept_sum <= KEPT_SUM_W'(selected.profile.derived.kept[0])
          + KEPT_SUM_W'(selected.profile.derived.kept[1]);
      slot_r.period <= period;
      span_r <= SPAN_W'(period);
      for (int comp = 0; comp < 2; comp++) begin
        for (int step = 0; step < PUNCT_PERIOD_MAX; step++) begin
          slot_r.keep[comp][step] <= (step < int'(period))
              && selected.profile.fields.punct_mask[comp][step];
        end
      end
    end else if ((state_r == CTX_EXTEND) && !extended) begin
      for (int comp = 0; comp < 2; comp++) begin
        slot_r.keep[comp] <= slot_r.keep[comp] | (slot_r.keep[comp] << span_r);
      end
      span_r <= span_r << 1;
    end
  end

  // Store the slot contexts
  hnl_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(SLOT_W)
  ) u_contexts (
      .i_clk(i_clk),
      .i_rd_en(i_rst_n && i_rd_en),
      .i_rd_addr(SLOT_IDX_W'(i_rd_slot)),
      .o_rd_data(o_rd_data),
      .i_wr_en(i_rst_n && (state_r == CTX_WRITE)),
      .i_wr_addr(SLOT_IDX_W'(slot_id_r)),
      .i_wr_data(slot_r),
      .i_wr_mask({SLOT_W{1'b1}})
  );

  assign o_busy = (state_r != CTX_IDLE);

  // Keep a copy of each slot's stream flag and channel in flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_stream_r <= '0;
    end else if (state_r == CTX_WRITE) begin
      slot_stream_r[SLOT_IDX_W'(slot_id_r)] <= slot_r.stream;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == CTX_WRITE) begin
      slot_channel_r[SLOT_IDX_W'(slot_id_r)] <= slot_r.channel;
    end
  end

  assign o_slot_stream  = slot_stream_r;
  assign o_slot_channel = slot_channel_r;

  // Assertions
  a_read_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_en && (state_r == CTX_WRITE)) |-> (i_rd_slot != slot_id_r))
  else $error("%m: context of slot %0d read while it is written", i_rd_slot);

  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_ctx_valid[pick_r])
  else $error("%m: core %0d withdrew its context", pick_r);

  a_slot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> (int'(i_ctx_slot[pick_r]) < SLOTS))
  else $error("%m: context for slot %0d past the last slot", i_ctx_slot[pick_r]);

  a_core_owns_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> ((int'(i_ctx_slot[pick_r]) >> 1) == int'(pick_r)))
  else $error("%m: core %0d sent a context for slot %0d", pick_r, i_ctx_slot[pick_r]);

  a_extension_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == CTX_TAKE) |-> ##[1:LANES+2] (state_r == CTX_WRITE))
  else $error("%m: context preparation did not finish");

endmodule
