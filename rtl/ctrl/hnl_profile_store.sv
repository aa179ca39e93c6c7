// Profile store

module hnl_profile_store
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
#(
    parameter int NUM_CLIENTS = NUM_COPY_CLIENTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register bus
    input  logic         i_req_valid,
    input  hnl_reg_req_t i_req,
    output hnl_reg_rsp_t o_rsp,

    // Copy requests, one per client
    input  logic          [NUM_CLIENTS-1:0] i_copy_req_valid,
    input  hnl_copy_req_t [NUM_CLIENTS-1:0] i_copy_req,
    output logic          [NUM_CLIENTS-1:0] o_copy_req_ready,

    // Copy beats on shared buses
    output logic           [NUM_CLIENTS-1:0] o_copy_head_valid,
    output hnl_copy_head_t                   o_copy_head,
    output logic           [NUM_CLIENTS-1:0] o_copy_perm_valid,
    output hnl_copy_perm_t                   o_copy_perm,

    output logic [NUM_PROFILES-1:0] o_profile_valid
);

  localparam int CLIENT_W = COPY_CLIENT_W;
  localparam int CLIENT_INDEX_W = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1;

  // Shadow profile and permutation window
  hnl_profile_t                                                shadow_r;
  logic                 [        PERM_INDEX_W-1:0]             perm_index_r;

  // Commit engine
  hnl_commit_state_e                                           commit_state_r;
  logic                 [       PROFILE_IDX_W-1:0]             commit_slot_r;
  logic                                                        status_done_r;
  logic                 [      COMMIT_ERROR_W-1:0]             status_error_r;
  logic                 [     COMMIT_DETAIL_W-1:0]             status_detail_r;
  logic                 [COMMIT_SLOT_STATUS_W-1:0]             status_slot_r;
  logic                 [      COMMIT_ERROR_W-1:0]             check_error_r;
  logic                 [     COMMIT_DETAIL_W-1:0]             check_detail_r;
  hnl_profile_derived_t                                        derived_r;

  // Permutation scan
  logic                 [          PERM_ROW_W-1:0]             scan_row_r;
  logic                                                        scan_s0_valid_r;
  logic                 [          PERM_ROW_W-1:0]             scan_s0_row_r;
  logic                                                        scan_done_issue_r;


  // Commit write pass
  logic                 [          PERM_ROW_W-1:0]             write_row_r;
  logic                                                        write_done_issue_r;
  logic                                                        write_s0_valid_r;
  logic                 [          PERM_ROW_W-1:0]             write_s0_row_r;

  // Committed profiles
  hnl_profile_full_t    [        NUM_PROFILES-1:0]             profiles_r;
  logic                 [        NUM_PROFILES-1:0]             profile_valid_r;
  hnl_arb_state_e       [        NUM_PROFILES-1:0]             arb_state_r;

  // Copy engine
  logic                                                        copy_active_r;
  logic                 [            CLIENT_W-1:0]             copy_client_r;
  logic                 [       PROFILE_IDX_W-1:0]             copy_profile_r;
  logic                 [          PERM_ROW_W-1:0]             copy_row_r;
  logic                                                        copy_pending_r;
  logic                                                        copy_last;
  logic                 [            CLIENT_W-1:0]             copy_last_grant_r;
  logic                                                        perm_beat_valid_r;
  // A build with few clients reads only the low bits of the client number
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 [            CLIENT_W-1:0]             perm_beat_client_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 [          PERM_ROW_W-1:0]             perm_beat_row_r;
  logic                                                        perm_beat_last_r;
  logic                 [         NUM_CLIENTS-1:0]             head_valid_r;
  hnl_copy_head_t                                              head_r;

  // Register bus response
  hnl_reg_rsp_t                                                rsp_r;
  logic                                                        perm_read_r;
  logic                 [              LANE_W-1:0]             perm_read_lane_r;

  // RAM ports
  logic                                                        shadow_rd_en;
  logic                 [          PERM_ROW_W-1:0]             shadow_rd_addr;
  logic                 [        PERM_GROUP_W-1:0]             shadow_rd_data;
  logic                                                        shadow_wr_en;
  logic                 [        PERM_GROUP_W-1:0]             shadow_wr_data;
  logic                 [        PERM_GROUP_W-1:0]             shadow_wr_mask;
  logic                                                        store_rd_en;
  logic                 [  PROFILE_RAM_ADDR_W-1:0]             store_rd_addr;
  logic                 [        PERM_GROUP_W-1:0]             store_rd_data;
  logic                                                        store_wr_en;
  logic                 [  PROFILE_RAM_ADDR_W-1:0]             store_wr_addr;

  logic                                                        busy;
  logic                                                        bus_write;
  logic                                                        bus_read;
  logic                 [                     7:0]             bus_offset;
  logic                                                        bus_perm_read;
  logic                                                        bus_perm_write;
  logic                                                        commit_accept;
  logic                 [                    31:0]             read_value;
  logic                                                        read_error;
  logic                                                        read_only;
  logic                                                        shadow_field;
  logic                 [                    31:0]             merged;
  hnl_profile_t                                                shadow_nxt;
  logic                 [        PERM_INDEX_W-1:0]             perm_index_nxt;
  hnl_reg_rsp_t                                                rsp_nxt;
  logic                 [      COMMIT_ERROR_W-1:0]             field_error;
  logic                 [     COMMIT_DETAIL_W-1:0]             field_detail;
  hnl_profile_derived_t                                        derived_basic;
  logic                 [            PERM_ROW_W:0]             scan_groups;
  logic                                                        scan_issue;
  logic                                                        scan_drained;
  logic                                                        check_busy;
  logic                                                        perm_fail;
  logic                 [      COMMIT_ERROR_W-1:0]             perm_error;
  logic                 [     COMMIT_DETAIL_W-1:0]             perm_detail;
  logic                                                        kept_valid;
  logic                 [                     1:0][STEP_W-1:0] kept;
  logic                                                        write_issue;
  logic                                                        write_drained;
  logic                 [        NUM_PROFILES-1:0]             copy_allowed;
  logic                 [        NUM_PROFILES-1:0]             copy_busy;
  logic                 [        NUM_PROFILES-1:0]             commit_granted;
  logic                 [         NUM_CLIENTS-1:0]             copy_request;
  logic                 [         NUM_CLIENTS-1:0]             copy_grant;
  logic                 [         NUM_CLIENTS-1:0]             copy_pick;
  // Clients past the last never ask, so the top of the full-size pick is unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 [           NUM_UNITS-1:0]             copy_pick_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 [            CLIENT_W-1:0]             copy_grant_index;
  logic                                                        copy_start;
  logic                 [       PROFILE_IDX_W-1:0]             copy_start_profile;
  logic                                                        copy_issue;
  logic                 [       PROFILE_IDX_W-1:0]             commit_slot_nxt;

  assign busy = (commit_state_r != COMMIT_IDLE);

  // ---------------------------------------------------------------------------
  // Register bus
  // ---------------------------------------------------------------------------

  assign bus_write = i_req_valid && i_req.write;
  assign bus_read = i_req_valid && !i_req.write;
  assign bus_offset = i_req.addr[7:0];
  assign bus_perm_read = bus_read && (i_req.addr == REG_SH_PERM_DATA);
  assign bus_perm_write = bus_write && (i_req.addr == REG_SH_PERM_DATA) && !busy;

  // Read the addressed register
  always_comb begin
    read_value = '0;
    read_error = 1'b0;
    read_only = 1'b0;
    shadow_field = 1'b1;
    case (bus_offset)
      REG_SH_CODE[7:0]: begin
        read_value[SH_CODE_K_LSB+:K_W] = shadow_r.k;
        read_value[SH_CODE_M_LSB+:M_W] = shadow_r.m;
        read_value[SH_CODE_J_LSB+:J_W] = shadow_r.j;
        read_value[SH_CODE_MSC_LSB+:MSC_W] = shadow_r.msc;
        read_value[SH_CODE_W_LSB+:WIN_W] = shadow_r.w;
      end
      REG_SH_BLOCK[7:0]: begin
        read_value[SH_BLOCK_T_LSB+:T_W] = shadow_r.t_len;
        read_value[SH_BLOCK_CRC_SEL_LSB+:CRC_SEL_W] = shadow_r.crc_sel;
      end
      REG_SH_SCHED[7:0]: begin
        read_value[SH_SCHED_IV_LSB+:IV_W] = shadow_r.iv;
        read_value[SH_SCHED_IH_LSB+:IH_W] = shadow_r.ih;
        read_value[SH_SCHED_MIN_SWEEPS_LSB+:IH_W] = shadow_r.min_sweeps;
        read_value[SH_SCHED_CHANGE_WINDOW_BIT] = shadow_r.change_window;
        read_value[SH_SCHED_CRC_NEXT_BIT] = shadow_r.crc_next;
        read_value[SH_SCHED_FIRST_REVERSE_BIT] = shadow_r.first_reverse;
        read_value[SH_SCHED_FEEDBACK_BIT] = shadow_r.feedback;
        read_value[SH_SCHED_OFFSET_LSB+:OFFSET_W] = shadow_r.offset;
        read_value[SH_SCHED_SCALE_LSB+:SCALE_W] = shadow_r.scale;
      end
      REG_SH_PUNCT[7:0]: begin
        read_value[SH_PUNCT_PERIOD_LSB+:PUNCT_PERIOD_W] = shadow_r.punct_period;
      end
      REG_SH_PUNCT_MASK0[7:0]: read_value = shadow_r.punct_mask[0];
      REG_SH_PUNCT_MASK1[7:0]: read_value = shadow_r.punct_mask[1];
      REG_SH_CRC_POLY[7:0]: read_value = shadow_r.crc_poly;
      REG_SH_CRC_INIT[7:0]: read_value = shadow_r.crc_init;
      REG_SH_PERM_INDEX[7:0]: read_value[PERM_INDEX_W-1:0] = perm_index_r;
      REG_SH_PERM_DATA[7:0]: read_value = '0;
      REG_COMMIT[7:0]: begin
        shadow_field = 1'b0;
      end
      REG_COMMIT_STATUS[7:0]: begin
        shadow_field = 1'b0;
        read_only = 1'b1;
        read_value[COMMIT_BUSY_BIT] = busy;
        read_value[COMMIT_DONE_BIT] = status_done_r;
        read_value[COMMIT_ERROR_LSB+:COMMIT_ERROR_W] = status_error_r;
        read_value[COMMIT_SLOT_STATUS_LSB+:COMMIT_SLOT_STATUS_W] = status_slot_r;
        read_value[COMMIT_DETAIL_LSB+:COMMIT_DETAIL_W] = status_detail_r;
      end
      REG_PROFILE_VALID[7:0]: begin
        shadow_field = 1'b0;
        read_only = 1'b1;
        read_value[NUM_PROFILES-1:0] = profile_valid_r;
      end
      default: begin
        read_error   = 1'b1;
        shadow_field = 1'b0;
        // Tap registers: four generators, low and high word each
        for (int i = 0; i < K_MAX; i++) begin
          if (bus_offset == REG_SH_TAPS_BASE[7:0] + 8'(i * SH_TAPS_STRIDE)) begin
            read_error   = 1'b0;
            shadow_field = 1'b1;
            for (int j = 0; j < 4; j++) begin
              read_value[j*SH_TAP_STRIDE_BITS+:TAP_W] = shadow_r.taps[i][j];
            end
          end
          if (bus_offset == REG_SH_TAPS_BASE[7:0] + 8'(i * SH_TAPS_STRIDE + SH_TAPS_HI_OFFSET)) begin
            read_error   = 1'b0;
            shadow_field = 1'b1;
            for (int j = 4; j < J_MAX; j++) begin
              read_value[(j-4)*SH_TAP_STRIDE_BITS+:TAP_W] = shadow_r.taps[i][j];
            end
          end
        end
      end
    endcase
  end

  // Apply a write to the shadow
  assign merged = apply_strobes(read_value, i_req.wdata, i_req.wstrb);
  assign commit_slot_nxt = merged[COMMIT_SLOT_LSB+:PROFILE_IDX_W];

  always_comb begin
    shadow_nxt = shadow_r;
    perm_index_nxt = perm_index_r;
    case (bus_offset)
      REG_SH_CODE[7:0]: begin
        shadow_nxt.k   = merged[SH_CODE_K_LSB+:K_W];
        shadow_nxt.m   = merged[SH_CODE_M_LSB+:M_W];
        shadow_nxt.j   = merged[SH_CODE_J_LSB+:J_W];
        shadow_nxt.msc = merged[SH_CODE_MSC_LSB+:MSC_W];
        shadow_nxt.w   = merged[SH_CODE_W_LSB+:WIN_W];
      end
      REG_SH_BLOCK[7:0]: begin
        shadow_nxt.t_len   = merged[SH_BLOCK_T_LSB+:T_W];
        shadow_nxt.crc_sel = hnl_crc_sel_e'(merged[SH_BLOCK_CRC_SEL_LSB+:CRC_SEL_W]);
      end
      REG_SH_SCHED[7:0]: begin
        shadow_nxt.iv = merged[SH_SCHED_IV_LSB+:IV_W];
        shadow_nxt.ih = merged[SH_SCHED_IH_LSB+:IH_W];
        shadow_nxt.min_sweeps = merged[SH_SCHED_MIN_SWEEPS_LSB+:IH_W];
        shadow_nxt.change_window = merged[SH_SCHED_CHANGE_WINDOW_BIT];
        shadow_nxt.crc_next = merged[SH_SCHED_CRC_NEXT_BIT];
        shadow_nxt.first_reverse = merged[SH_SCHED_FIRST_REVERSE_BIT];
        shadow_nxt.feedback = merged[SH_SCHED_FEEDBACK_BIT];
        shadow_nxt.offset = merged[SH_SCHED_OFFSET_LSB+:OFFSET_W];
        shadow_nxt.scale = merged[SH_SCHED_SCALE_LSB+:SCALE_W];
      end
      REG_SH_PUNCT[7:0]: begin
        shadow_nxt.punct_period = merged[SH_PUNCT_PERIOD_LSB+:PUNCT_PERIOD_W];
      end
      REG_SH_PUNCT_MASK0[7:0]: shadow_nxt.punct_mask[0] = merged;
      REG_SH_PUNCT_MASK1[7:0]: shadow_nxt.punct_mask[1] = merged;
      REG_SH_CRC_POLY[7:0]: shadow_nxt.crc_poly = merged;
      REG_SH_CRC_INIT[7:0]: shadow_nxt.crc_init = merged;
      REG_SH_PERM_INDEX[7:0]: perm_index_nxt = merged[PERM_INDEX_W-1:0];
      REG_SH_PERM_DATA[7:0]: perm_index_nxt = perm_index_r + 1'b1;
      default: begin
        for (int i = 0; i < K_MAX; i++) begin
          if (bus_offset == REG_SH_TAPS_BASE[7:0] + 8'(i * SH_TAPS_STRIDE)) begin
            for (int j = 0; j < 4; j++) begin
              shadow_nxt.taps[i][j] = merged[j*SH_TAP_STRIDE_BITS+:TAP_W];
            end
          end
          if (bus_offset == REG_SH_TAPS_BASE[7:0] + 8'(i * SH_TAPS_STRIDE + SH_TAPS_HI_OFFSET)) begin
            for (int j = 4; j < J_MAX; j++) begin
              shadow_nxt.taps[i][j] = merged[(j-4)*SH_TAP_STRIDE_BITS+:TAP_W];
            end
          end
        end
      end
    endcase
  end

  // Answer the access; the shadow is locked while a commit runs
  assign commit_accept = bus_write && (bus_offset == REG_COMMIT[7:0]) && !busy
      && (i_req.addr[15:8] == RANGE_PROFILE_PAGE);

  always_comb begin
    rsp_nxt.rdata = read_value;
    rsp_nxt.error = read_error;
    if (bus_write) begin
      rsp_nxt.rdata = '0;
      if (read_only || (busy && (shadow_field || bus_offset == REG_COMMIT[7:0]))) begin
        rsp_nxt.error = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
      perm_read_r <= 1'b0;
      perm_read_lane_r <= '0;
    end else begin
      perm_read_r <= bus_perm_read;
      if (i_req_valid) begin
        rsp_r <= rsp_nxt;
      end
      if (bus_perm_read) begin
        perm_read_lane_r <= perm_index_r[LANE_W-1:0];
      end
    end
  end

  always_comb begin
    o_rsp = rsp_r;
    if (perm_read_r) begin
      o_rsp.rdata = AXIL_DATA_W'(shadow_rd_data[perm_read_lane_r*PERM_W+:PERM_W]);
    end
  end

  // Update the shadow when it is not locked
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
      perm_index_r <= '0;
    end else if (bus_write && shadow_field && !busy && !read_error) begin
      shadow_r <= shadow_nxt;
      perm_index_r <= perm_index_nxt;
    end
  end

  // Shadow permutation, one group of 16 entries a word
  always_comb begin
    logic [9:0] entry_mask;
    entry_mask = {{2{i_req.wstrb[1]}}, {8{i_req.wstrb[0]}}};
    shadow_wr_en = bus_perm_write && i_rst_n;
    shadow_wr_data = {LANES{i_req.wdata[PERM_W-1:0]}};
    shadow_wr_mask = '0;
    shadow_wr_mask[perm_index_r[LANE_W-1:0]*PERM_W+:PERM_W] = entry_mask;
  end

  always_comb begin
    shadow_rd_en = i_rst_n && (bus_perm_read || scan_issue || write_issue);
    if (bus_perm_read) begin
      shadow_rd_addr = perm_index_r[PERM_INDEX_W-1:LANE_W];
    end else if (scan_issue) begin
      shadow_rd_addr = scan_row_r;
    end else begin
      shadow_rd_addr = write_row_r;
    end
  end

  hnl_ram_1r1w #(
      .DEPTH(PERM_ROWS),
      .WIDTH(PERM_GROUP_W)
  ) u_shadow_perm (
      .i_clk(i_clk),
      .i_rd_en(shadow_rd_en),
      .i_rd_addr(shadow_rd_addr),
      .o_rd_data(shadow_rd_data),
      .i_wr_en(shadow_wr_en),
      .i_wr_addr(perm_index_r[PERM_INDEX_W-1:LANE_W]),
      .i_wr_data(shadow_wr_data),
      .i_wr_mask(shadow_wr_mask)
  );



  // ---------------------------------------------------------------------------
  // Permutation scan, one group a cycle
  // ---------------------------------------------------------------------------

  assign scan_groups = (PERM_ROW_W + 1)'(derived_r.groups);
  assign scan_issue = (commit_state_r == COMMIT_SCAN) && !bus_perm_read
      && ((PERM_ROW_W + 1)'(scan_row_r) < scan_groups) && !scan_done_issue_r;
  assign scan_drained = scan_done_issue_r && !scan_s0_valid_r && !check_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_row_r <= '0;
      scan_done_issue_r <= 1'b0;
      scan_s0_valid_r <= 1'b0;
      scan_s0_row_r <= '0;
    end else begin
      if (commit_state_r == COMMIT_CHECK) begin
        scan_row_r <= '0;
        scan_done_issue_r <= 1'b0;
      end
      if (scan_issue) begin
        scan_row_r <= scan_row_r + 1'b1;
        if ((PERM_ROW_W + 1)'(scan_row_r) + 1'b1 == scan_groups) begin
          scan_done_issue_r <= 1'b1;
        end
      end
      scan_s0_valid_r <= scan_issue;
      scan_s0_row_r   <= scan_row_r;
    end
  end

  hnl_profile_check u_check (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_shadow(shadow_r),
      .i_clear(commit_state_r == COMMIT_CHECK),
      .i_derive(commit_state_r == COMMIT_DERIVE),
      .i_steps(derived_r.steps),
      .i_group_valid(scan_s0_valid_r),
      .i_group_row(scan_s0_row_r),
      .i_group_entries(shadow_rd_data),
      .o_field_error(field_error),
      .o_field_detail(field_detail),
      .o_derived(derived_basic),
      .o_busy(check_busy),
      .o_perm_fail(perm_fail),
      .o_perm_error(perm_error),
      .o_perm_detail(perm_detail),
      .o_kept_valid(kept_valid),
      .o_kept(kept)
  );



  // ---------------------------------------------------------------------------
  // Commit sequence
  // ---------------------------------------------------------------------------

  assign write_issue   = (commit_state_r == COMMIT_WRITE) && !bus_perm_read && !write_done_issue_r;
  assign write_drained = write_done_issue_r && !write_s0_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_state_r <= COMMIT_IDLE;
      commit_slot_r <= '0;
      status_done_r <= 1'b0;
      status_error_r <= '0;
      status_detail_r <= '0;
      status_slot_r <= '0;
      check_error_r <= '0;
      check_detail_r <= '0;
      derived_r <= '0;
      write_row_r <= '0;
      write_done_issue_r <= 1'b0;
      write_s0_valid_r <= 1'b0;
      write_s0_row_r <= '0;
      profiles_r <= '0;
      profile_valid_r <= '0;
    end else begin
      write_s0_valid_r <= write_issue;
      write_s0_row_r   <= write_row_r;
      if (write_issue) begin
        write_row_r <= write_row_r + 1'b1;
        if ((PERM_ROW_W + 1)'(write_row_r) + 1'b1 == scan_groups) begin
          write_done_issue_r <= 1'b1;
        end
      end

      case (commit_state_r)
        COMMIT_IDLE: begin
          if (commit_accept) begin
            commit_state_r  <= COMMIT_CHECK;
            commit_slot_r   <= commit_slot_nxt;
            status_done_r   <= 1'b0;
            status_error_r  <= '0;
            status_detail_r <= '0;
            status_slot_r   <= COMMIT_SLOT_STATUS_W'(commit_slot_nxt);
          end
        end
        COMMIT_CHECK: begin
          check_error_r <= field_error;
          check_detail_r <= field_detail;
          derived_r <= derived_basic;
          commit_state_r <= (field_error != COMMIT_OK) ? COMMIT_POST : COMMIT_DERIVE;
        end
        COMMIT_DERIVE: begin
          derived_r.n_par <= derived_r.steps + STEP_W'(shadow_r.m);
          derived_r.par_words <= 6'((derived_r.steps + STEP_W'(shadow_r.m) + STEP_W'(31)) >> 5);
          commit_state_r <= COMMIT_SCAN;
        end
        COMMIT_SCAN: begin
          if (scan_drained && kept_valid) begin
            derived_r.kept <= kept;
            if (perm_fail) begin
              check_error_r  <= perm_error;
              check_detail_r <= perm_detail;
              commit_state_r <= COMMIT_POST;
            end else begin
              commit_state_r <= COMMIT_WAIT;
            end
          end
        end
        COMMIT_WAIT: begin
          if (commit_granted[commit_slot_r]) begin
            commit_state_r <= COMMIT_WRITE;
            write_row_r <= '0;
            write_done_issue_r <= 1'b0;
            profiles_r[commit_slot_r].fields <= shadow_r;
            profiles_r[commit_slot_r].derived <= derived_r;
            profile_valid_r[commit_slot_r] <= 1'b0;
          end
        end
        COMMIT_WRITE: begin
          if (write_drained) begin
            profile_valid_r[commit_slot_r] <= 1'b1;
            commit_state_r <= COMMIT_POST;
          end
        end
        COMMIT_POST: begin
          status_done_r   <= 1'b1;
          status_error_r  <= check_error_r;
          status_detail_r <= check_detail_r;
          commit_state_r  <= COMMIT_IDLE;
        end
        default: commit_state_r <= COMMIT_IDLE;
      endcase
    end
  end

  // Write each group into the slot one cycle after its shadow read
  assign store_wr_en   = i_rst_n && write_s0_valid_r;
  assign store_wr_addr = {commit_slot_r, write_s0_row_r};

  // ---------------------------------------------------------------------------
  // Arbiter per profile slot
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < NUM_PROFILES; p++) begin : g_arbiter
    logic commit_here;

    assign commit_here = (commit_slot_r == PROFILE_IDX_W'(p));
    assign copy_busy[p] = ((copy_pending_r || copy_active_r) && (copy_profile_r == PROFILE_IDX_W'(p)))
        || (copy_start && (copy_start_profile == PROFILE_IDX_W'(p)));
    assign copy_allowed[p] = (arb_state_r[p] == ARB_OPEN);
    assign commit_granted[p] = (arb_state_r[p] == ARB_COMMIT_WAIT)
        && (commit_state_r == COMMIT_WAIT) && commit_here && !copy_busy[p];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        arb_state_r[p] <= ARB_OPEN;
      end else begin
        case (arb_state_r[p])
          ARB_OPEN: begin
            if (commit_accept && commit_slot_nxt == PROFILE_IDX_W'(p)) begin
              arb_state_r[p] <= ARB_COMMIT_WAIT;
            end
          end
          ARB_COMMIT_WAIT: begin
            if (commit_granted[p]) begin
              arb_state_r[p] <= ARB_COMMIT_RUN;
            end else if (commit_state_r == COMMIT_POST && commit_here) begin
              arb_state_r[p] <= ARB_OPEN;
            end
          end
          ARB_COMMIT_RUN: begin
            if (commit_state_r == COMMIT_POST && commit_here) begin
              arb_state_r[p] <= ARB_OPEN;
            end
          end
          default: arb_state_r[p] <= ARB_OPEN;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Profile copies, one at a time
  // ---------------------------------------------------------------------------

  // Profiles that fit in half a permutation region, for copies that may use only half
  logic [NUM_PROFILES-1:0] copy_fits_half;

  always_comb begin
    for (int p = 0; p < NUM_PROFILES; p++) begin
      copy_fits_half[p] = !profile_valid_r[p]
          || (profiles_r[p].derived.groups <= GROUP_W'(PERM_HALF_ROWS));
    end
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      copy_request[c] = i_copy_req_valid[c] && copy_allowed[i_copy_req[c].profile]
          && (!i_copy_req[c].half || copy_fits_half[i_copy_req[c].profile])
          && !copy_active_r && !copy_pending_r && (copy_grant == '0);
    end
  end

  // Round robin over the clients; the grant is registered, so the ready pulse
  // comes a cycle after the pick, while the client still holds its request
  assign copy_pick_full = rr_pick_unit(NUM_UNITS'(copy_request), copy_last_grant_r);
  assign copy_pick = copy_pick_full[NUM_CLIENTS-1:0];
  assign copy_grant_index = unit_index(NUM_UNITS'(copy_grant));
  assign copy_start = copy_grant != '0;

  always_comb begin
    copy_start_profile = '0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (copy_grant[c]) begin
        copy_start_profile = copy_start_profile | i_copy_req[c].profile;
      end
    end
  end
  assign o_copy_req_ready = i_rst_n ? copy_grant : '0;
  assign copy_issue = copy_active_r;
  assign copy_last = (copy_row_r == PERM_ROW_W'(profiles_r[copy_profile_r].derived.groups - 1'b1));

  // Take the grant, send the head beat a cycle later, then read one group a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_grant <= '0;
      copy_pending_r <= 1'b0;
      copy_active_r <= 1'b0;
      copy_client_r <= '0;
      copy_profile_r <= '0;
      copy_row_r <= '0;
      copy_last_grant_r <= CLIENT_W'(NUM_CLIENTS - 1);
      head_valid_r <= '0;
      head_r <= '0;
      perm_beat_valid_r <= 1'b0;
      perm_beat_client_r <= '0;
      perm_beat_row_r <= '0;
      perm_beat_last_r <= 1'b0;
    end else begin
      copy_grant <= copy_pick;
      copy_pending_r <= copy_start;
      if (copy_start) begin
        copy_last_grant_r <= copy_grant_index;
        copy_client_r <= copy_grant_index;
        copy_profile_r <= copy_start_profile;
      end

      head_valid_r <= '0;
      if (copy_pending_r) begin
        head_valid_r[copy_client_r[CLIENT_INDEX_W-1:0]] <= 1'b1;
        head_r.empty <= !profile_valid_r[copy_profile_r];
        head_r.profile <= profiles_r[copy_profile_r];
        copy_active_r <= profile_valid_r[copy_profile_r];
        copy_row_r <= '0;
      end

      if (copy_issue) begin
        copy_row_r <= copy_row_r + 1'b1;
        if (copy_last) begin
          copy_active_r <= 1'b0;
        end
      end
      perm_beat_valid_r <= copy_issue;
      perm_beat_client_r <= copy_client_r;
      perm_beat_row_r <= copy_row_r;
      perm_beat_last_r <= copy_issue && copy_last;
    end
  end

  assign store_rd_en   = i_rst_n && copy_issue;
  assign store_rd_addr = {copy_profile_r, copy_row_r};

  hnl_ram_1r1w #(
      .DEPTH(PROFILE_RAM_DEPTH),
      .WIDTH(PERM_GROUP_W)
  ) u_profile_perm (
      .i_clk(i_clk),
      .i_rd_en(store_rd_en),
      .i_rd_addr(store_rd_addr),
      .o_rd_data(store_rd_data),
      .i_wr_en(store_wr_en),
      .i_wr_addr(store_wr_addr),
      .i_wr_data(shadow_rd_data),
      .i_wr_mask({PERM_GROUP_W{1'b1}})
  );

  always_comb begin
    o_copy_head_valid = i_rst_n ? head_valid_r : '0;
    o_copy_head = head_r;
    o_copy_perm_valid = '0;
    o_copy_perm_valid[perm_beat_client_r[CLIENT_INDEX_W-1:0]] = i_rst_n && perm_beat_valid_r;
    o_copy_perm.group = GROUP_W'(perm_beat_row_r);
    o_copy_perm.entries = store_rd_data;
    o_copy_perm.last = perm_beat_last_r;
  end

  assign o_profile_valid = profile_valid_r;

  // Assertions
`ifndef SYNTHESIS
  logic unused_fields;
  assign unused_fields = ^{i_req.addr[1:0], derived_basic.n_par, derived_basic.kept,
                           derived_basic.par_words};

  // The copy arbiter shares the full-size unit round robin
  initial begin
    a_clients_within_units :
    assert (NUM_CLIENTS <= NUM_UNITS)
    else $error("%m: more copy clients than the round robin has units");
  end

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |->
      o_copy_req_ready == '0 && o_copy_head_valid == '0 && o_copy_perm_valid == '0)
  else $error("%m: copy handshake active in reset");

  a_one_copy_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(copy_grant))
  else $error("%m: more than one copy granted");

  a_grant_has_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (copy_grant & ~i_copy_req_valid) == '0)
  else $error("%m: copy granted without a request");

  a_copy_never_during_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copy_active_r |-> arb_state_r[copy_profile_r] != ARB_COMMIT_RUN)
  else $error("%m: copy of a profile slot while its commit writes");

  a_commit_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      store_wr_en |-> !((copy_pending_r || copy_active_r) && copy_profile_r == commit_slot_r))
  else $error("%m: commit writes a slot that is being copied");

  a_no_shadow_write_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_wr_en |-> !busy)
  else $error("%m: shadow permutation written during a commit");

  a_one_commit_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        arb_state_r[0] != ARB_OPEN,
        arb_state_r[1] != ARB_OPEN,
        arb_state_r[2] != ARB_OPEN,
        arb_state_r[3] != ARB_OPEN,
        arb_state_r[4] != ARB_OPEN,
        arb_state_r[5] != ARB_OPEN,
        arb_state_r[6] != ARB_OPEN,
        arb_state_r[7] != ARB_OPEN
      }
  ))
  else $error("%m: two profile slots hold a commit");

  a_arbiter_follows_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (commit_state_r == COMMIT_WRITE) |-> arb_state_r[commit_slot_r] == ARB_COMMIT_RUN)
  else $error("%m: commit writes without its arbiter grant");

  a_perm_beats_follow_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      copy_active_r
  ) |-> $past(
      copy_pending_r
  ))
  else $error("%m: permutation copy without a head beat");

  a_valid_slot_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copy_active_r |-> profile_valid_r[copy_profile_r])
  else $error("%m: permutation copy of an empty slot");
`endif

endmodule
