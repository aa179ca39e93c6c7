// Register port and global registers

module hnl_regs
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
#(
    parameter  int NUM_CORES_P = NUM_CORES,
    localparam int CORE_SLOTS  = NUM_CORES_P * NUM_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic [            2:0] i_s_axil_awprot,
    input  logic                   i_s_axil_awvalid,
    output logic                   o_s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic [            3:0] i_s_axil_wstrb,
    input  logic                   i_s_axil_wvalid,
    output logic                   o_s_axil_wready,
    output logic [            1:0] o_s_axil_bresp,
    output logic                   o_s_axil_bvalid,
    input  logic                   i_s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input  logic [            2:0] i_s_axil_arprot,
    input  logic                   i_s_axil_arvalid,
    output logic                   o_s_axil_arready,
    output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [            1:0] o_s_axil_rresp,
    output logic                   o_s_axil_rvalid,
    input  logic                   i_s_axil_rready,

    // Register bus to the profile store and the job manager
    output logic         o_prof_req_valid,
    output logic         o_jm_req_valid,
    output hnl_reg_req_t o_reg_req,
    input  hnl_reg_rsp_t i_prof_rsp,
    input  hnl_reg_rsp_t i_jm_rsp,

    // Global control and status
    output logic                   o_enable,
    input  logic                   i_busy,
    input  logic                   i_encoder_busy,
    input  logic [NUM_CORES_P-1:0] i_core_awake,
    input  logic [ NUM_QUEUES-1:0] i_irq,
    input  logic [ CORE_SLOTS-1:0] i_slot_busy,

    // Stream channels and dropped packet counters
    input logic [NUM_STREAM_CHANNELS-1:0]                  i_stream_bound,
    input logic [NUM_STREAM_CHANNELS-1:0]                  i_stream_request,
    input logic [NUM_STREAM_CHANNELS-1:0][AXIL_DATA_W-1:0] i_stream_dropped
);

  typedef enum logic [1:0] {
    TARGET_LOCAL,
    TARGET_PROFILE,
    TARGET_JOBS,
    TARGET_NONE
  } target_e;

  // Channel holding registers
  logic                           aw_full_r;
  logic         [AXIL_ADDR_W-1:0] aw_addr_r;
  logic                           w_full_r;
  logic         [AXIL_DATA_W-1:0] w_data_r;
  logic         [            3:0] w_strb_r;
  logic                           ar_full_r;
  logic         [AXIL_ADDR_W-1:0] ar_addr_r;

  // Bus access in flight and responses
  logic                           wr_sent_r;
  logic                           rd_sent_r;
  logic                           req_valid_r;
  hnl_reg_req_t                   req_r;
  target_e                        req_target_r;
  logic                           rsp_pending_r;
  logic                           rsp_write_r;
  target_e                        rsp_target_r;
  logic                           last_was_write_r;
  logic                           b_valid_r;
  logic         [            1:0] b_resp_r;
  logic                           r_valid_r;
  logic         [AXIL_DATA_W-1:0] r_data_r;
  logic         [            1:0] r_resp_r;

  // Global registers
  logic                           enable_r;
  hnl_reg_rsp_t                   local_rsp_r;

  logic                           aw_take;
  logic                           w_take;
  logic                           ar_take;
  logic                           b_done;
  logic                           r_done;
  logic                           wr_ready_to_send;
  logic                           rd_ready_to_send;
  logic                           send_write;
  logic                           send_read;
  logic                           bus_valid;
  hnl_reg_req_t                   bus_req;
  target_e                        bus_target;
  hnl_reg_rsp_t                   local_rsp;
  logic                           local_enable_nxt;
  hnl_reg_rsp_t                   bus_rsp;

  // STREAM_DROPPED<c> window
  localparam int DROPPED_SPAN = NUM_STREAM_CHANNELS * STREAM_DROPPED_STRIDE;
  localparam int CHANNEL_W = $clog2(NUM_STREAM_CHANNELS);
  localparam int STRIDE_W = $clog2(STREAM_DROPPED_STRIDE);
  logic [7:0] dropped_offset;
  logic dropped_hit;
  logic [CHANNEL_W-1:0] dropped_channel;

  // Accept one access in each direction
  assign o_s_axil_awready = i_rst_n && !aw_full_r;
  assign o_s_axil_wready = i_rst_n && !w_full_r;
  assign o_s_axil_arready = i_rst_n && !ar_full_r;
  assign o_s_axil_bvalid = i_rst_n && b_valid_r;
  assign o_s_axil_bresp = b_resp_r;
  assign o_s_axil_rvalid = i_rst_n && r_valid_r;
  assign o_s_axil_rdata = r_data_r;
  assign o_s_axil_rresp = r_resp_r;

  assign aw_take = i_s_axil_awvalid && o_s_axil_awready;
  assign w_take = i_s_axil_wvalid && o_s_axil_wready;
  assign ar_take = i_s_axil_arvalid && o_s_axil_arready;
  assign b_done = b_valid_r && i_s_axil_bready;
  assign r_done = r_valid_r && i_s_axil_rready;

  // Pick the access for the bus, alternating when both wait; one is in flight at a time
  assign wr_ready_to_send = aw_full_r && w_full_r && !wr_sent_r;
  assign rd_ready_to_send = ar_full_r && !rd_sent_r;
  assign send_write = !req_valid_r && !rsp_pending_r && wr_ready_to_send
      && (!rd_ready_to_send || !last_was_write_r);
  assign send_read = !req_valid_r && !rsp_pending_r && rd_ready_to_send && !send_write;
  assign bus_valid = send_write || send_read;

  always_comb begin
    bus_req.write = send_write;
    bus_req.addr  = send_write ? aw_addr_r : ar_addr_r;
    bus_req.wdata = w_data_r;
    bus_req.wstrb = send_write ? w_strb_r : 4'h0;
  end

  // Decode the target range
  always_comb begin
    if (bus_req.addr[15:8] == RANGE_GLOBAL_PAGE) begin
      bus_target = TARGET_LOCAL;
    end else if (bus_req.addr[15:8] == RANGE_PROFILE_PAGE) begin
      bus_target = TARGET_PROFILE;
    end else if (bus_req.addr[15:10] == RANGE_QUEUE_BLOCK) begin
      bus_target = TARGET_JOBS;
    end else begin
      bus_target = TARGET_NONE;
    end
  end

  // The request leaves from registers
  assign o_reg_req = req_r;
  assign o_prof_req_valid = req_valid_r && (req_target_r == TARGET_PROFILE);
  assign o_jm_req_valid = req_valid_r && (req_target_r == TARGET_JOBS);

  // Find the dropped counter that a local address names
  assign dropped_offset = req_r.addr[7:0] - REG_STREAM_DROPPED_BASE[7:0];
  assign dropped_hit = (dropped_offset < 8'(DROPPED_SPAN)) && (dropped_offset[STRIDE_W-1:0] == '0);
  assign dropped_channel = dropped_offset[STRIDE_W+:CHANNEL_W];

  // Answer global registers
  always_comb begin
    logic [31:0] merged;
    local_rsp = '0;
    local_enable_nxt = enable_r;
    merged = apply_strobes({31'b0, enable_r}, req_r.wdata, req_r.wstrb);
    case (req_r.addr[7:0])
      REG_ID[7:0]: begin
        local_rsp.rdata = ID_VALUE;
        local_rsp.error = req_r.write;
      end
      REG_CONFIG[7:0]: begin
        local_rsp.rdata[CONFIG_CORES_LSB+:CONFIG_FIELD_W] = CONFIG_FIELD_W'(NUM_CORES_P);
        local_rsp.rdata[CONFIG_QUEUES_LSB+:CONFIG_FIELD_W] = CONFIG_FIELD_W'(NUM_QUEUES);
        local_rsp.rdata[CONFIG_PROFILES_LSB+:CONFIG_FIELD_W] = CONFIG_FIELD_W'(NUM_PROFILES);
        local_rsp.error = req_r.write;
      end
      REG_CTRL[7:0]: begin
        local_rsp.rdata[CTRL_ENABLE_BIT] = enable_r;
        if (req_r.write) begin
          local_enable_nxt = merged[CTRL_ENABLE_BIT];
        end
      end
      REG_STATUS[7:0]: begin
        local_rsp.rdata[STATUS_BUSY_BIT] = i_busy;
        local_rsp.rdata[STATUS_ENCODER_BUSY_BIT] = i_encoder_busy;
        local_rsp.error = req_r.write;
      end
      REG_CORE_AWAKE[7:0]: begin
        local_rsp.rdata[NUM_CORES_P-1:0] = i_core_awake;
        local_rsp.error = req_r.write;
      end
      REG_IRQ_STATUS[7:0]: begin
        local_rsp.rdata[NUM_QUEUES-1:0] = i_irq;
        local_rsp.error = req_r.write;
      end
      REG_SLOT_BUSY[7:0]: begin
        local_rsp.rdata[CORE_SLOTS-1:0] = i_slot_busy;
        local_rsp.error = req_r.write;
      end
      REG_STREAM_STATUS[7:0]: begin
        local_rsp.rdata[STREAM_STATUS_BOUND_LSB+:STREAM_STATUS_BOUND_W] = i_stream_bound;
        local_rsp.rdata[STREAM_STATUS_REQUEST_LSB+:STREAM_STATUS_REQUEST_W] = i_stream_request;
        local_rsp.error = req_r.write;
      end
      default: begin
        if (dropped_hit) begin
          local_rsp.rdata = i_stream_dropped[dropped_channel];
          local_rsp.error = req_r.write;
        end else begin
          local_rsp.error = 1'b1;
        end
      end
    endcase
    if (req_target_r == TARGET_NONE) begin
      local_rsp = '{rdata: '0, error: 1'b1};
    end
  end

  // Take the response of the unit that was addressed
  always_comb begin
    case (rsp_target_r)
      TARGET_PROFILE: bus_rsp = i_prof_rsp;
      TARGET_JOBS: bus_rsp = i_jm_rsp;
      default: bus_rsp = local_rsp_r;
    endcase
  end

  // Channel state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r <= 1'b0;
      ar_full_r <= 1'b0;
      wr_sent_r <= 1'b0;
      rd_sent_r <= 1'b0;
      req_valid_r <= 1'b0;
      req_r <= '0;
      req_target_r <= TARGET_NONE;
      rsp_pending_r <= 1'b0;
      rsp_write_r <= 1'b0;
      rsp_target_r <= TARGET_NONE;
      last_was_write_r <= 1'b0;
      b_valid_r <= 1'b0;
      b_resp_r <= AXI_RESP_OKAY;
      r_valid_r <= 1'b0;
      r_data_r <= '0;
      r_resp_r <= AXI_RESP_OKAY;
      enable_r <= 1'b0;
      local_rsp_r <= '0;
      aw_addr_r <= '0;
      w_data_r <= '0;
      w_strb_r <= '0;
      ar_addr_r <= '0;
    end else begin
      // Capture requests
      if (aw_take) begin
        aw_full_r <= 1'b1;
        aw_addr_r <= i_s_axil_awaddr;
      end
      if (w_take) begin
        w_full_r <= 1'b1;
        w_data_r <= i_s_axil_wdata;
        w_strb_r <= i_s_axil_wstrb;
      end
      if (ar_take) begin
        ar_full_r <= 1'b1;
        ar_addr_r <= i_s_axil_araddr;
      end

      // Send on the register bus
      req_valid_r <= bus_valid;
      if (bus_valid) begin
        req_r <= bus_req;
        req_target_r <= bus_target;
        last_was_write_r <= send_write;
      end
      if (send_write) begin
        wr_sent_r <= 1'b1;
      end
      if (send_read) begin
        rd_sent_r <= 1'b1;
      end

      // Answer global registers while the units answer theirs
      rsp_pending_r <= req_valid_r;
      if (req_valid_r) begin
        rsp_write_r  <= req_r.write;
        rsp_target_r <= req_target_r;
        local_rsp_r  <= local_rsp;
        if (req_r.write && req_target_r == TARGET_LOCAL) begin
          enable_r <= local_enable_nxt;
        end
      end

      // Return the response a cycle later
      if (rsp_pending_r && rsp_write_r) begin
        b_valid_r <= 1'b1;
        b_resp_r  <= bus_rsp.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
      if (rsp_pending_r && !rsp_write_r) begin
        r_valid_r <= 1'b1;
        r_data_r  <= bus_rsp.error ? '0 : bus_rsp.rdata;
        r_resp_r  <= bus_rsp.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end

      // Complete the access
      if (b_done) begin
        b_valid_r <= 1'b0;
        aw_full_r <= 1'b0;
        w_full_r  <= 1'b0;
        wr_sent_r <= 1'b0;
      end
      if (r_done) begin
        r_valid_r <= 1'b0;
        ar_full_r <= 1'b0;
        rd_sent_r <= 1'b0;
      end
    end
  end

  assign o_enable = enable_r;

  // Assertions
`ifndef SYNTHESIS
  logic unused_prot;
  assign unused_prot = ^{i_s_axil_awprot, i_s_axil_arprot};

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |->
      !(o_s_axil_awready || o_s_axil_wready || o_s_axil_arready
        || o_s_axil_bvalid || o_s_axil_rvalid))
  else $error("%m: ready or valid high in reset");

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid && $stable(
      o_s_axil_bresp
  ))
  else $error("%m: write response dropped before it was taken");

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_axil_rvalid && !i_s_axil_rready |=>
      o_s_axil_rvalid && $stable(
      o_s_axil_rdata
  ) && $stable(
      o_s_axil_rresp
  ))
  else $error("%m: read data dropped before it was taken");

  a_one_bus_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(send_write && send_read))
  else $error("%m: two register bus accesses in one cycle");

  a_b_after_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> aw_full_r && w_full_r)
  else $error("%m: write response without address and data");

  a_r_after_ar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> ar_full_r)
  else $error("%m: read data without an address");
`endif

endmodule
