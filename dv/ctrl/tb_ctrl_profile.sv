// Registers and profile store testbench

`include "hnl_tb_check.svh"

`timescale 1ns / 1ps

module tb_ctrl_profile;

  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;

  localparam int CLIENTS = NUM_COPY_CLIENTS;
  localparam int MAX_VERSIONS = 96;
  localparam int TIMEOUT_CYCLES = 400000;

  // Loop bounds held in variables, which the compiler does not unroll
  int banks = BANKS;
  int generators = K_MAX;
  int taps_max = J_MAX;
  int lanes = LANES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  `include "hnl_tb_regs_nets.svh"

  logic [CLIENTS-1:0] copy_req_valid;
  hnl_copy_req_t [CLIENTS-1:0] copy_req;
  logic [CLIENTS-1:0] copy_req_ready;
  logic [CLIENTS-1:0] copy_head_valid;
  hnl_copy_head_t copy_head;
  logic [CLIENTS-1:0] copy_perm_valid;
  hnl_copy_perm_t copy_perm;
  logic [NUM_PROFILES-1:0] profile_valid;

  logic client_valid_q[CLIENTS];
  logic [PROFILE_IDX_W-1:0] client_profile_q[CLIENTS];
  logic client_half_q[CLIENTS];

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client_wires
    assign copy_req_valid[c]   = client_valid_q[c];
    assign copy_req[c].profile = client_profile_q[c];
    assign copy_req[c].half    = client_half_q[c];
  end

  `include "hnl_tb_axil.svh"

  // Dropped counters of the stream channels, each with its channel number in it
  logic [NUM_STREAM_CHANNELS-1:0][31:0] stream_dropped;

  always_comb begin
    for (int channel = 0; channel < NUM_STREAM_CHANNELS; channel++) begin
      stream_dropped[channel] = dropped_value(channel);
    end
  end

  function automatic logic [31:0] dropped_value(int channel);
    return 32'hD00D_0000 | (32'(channel) << 8) | (32'(channel) ^ 32'h5A);
  endfunction

  hnl_regs u_regs (
      `include "hnl_tb_regs_connect.svh"
      .i_busy(1'b1),
      .i_encoder_busy(1'b0),
      .i_core_awake(8'hA5),
      .i_irq(4'h9),
      .i_slot_busy(16'h1234),
      .i_stream_bound(16'hC35A),
      .i_stream_request(16'h0F0F),
      .i_stream_dropped(stream_dropped)
  );

  hnl_profile_store u_store (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_req_valid(prof_req_valid),
      .i_req(reg_req),
      .o_rsp(prof_rsp),
      .i_copy_req_valid(copy_req_valid),
      .i_copy_req(copy_req),
      .o_copy_req_ready(copy_req_ready),
      .o_copy_head_valid(copy_head_valid),
      .o_copy_head(copy_head),
      .o_copy_perm_valid(copy_perm_valid),
      .o_copy_perm(copy_perm),
      .o_profile_valid(profile_valid)
  );

  // Job manager range: answer the next cycle with the address
  always_ff @(posedge clk) begin
    if (jm_req_valid) begin
      jm_rsp.rdata <= {16'h5A5A, reg_req.addr};
      jm_rsp.error <= 1'b0;
    end
  end

  // Nothing may be accepted or offered while the design is in reset
  always @(posedge clk) begin
    if (!rst_n && {awready, wready, arready, bvalid, rvalid, copy_req_ready, copy_head_valid,
                   copy_perm_valid} !== '0) begin
      errors++;
      $error("handshake output high or unknown in reset");
    end
  end

  // ---------------------------------------------------------------------------
  // Reference: derived values and committed versions
  // ---------------------------------------------------------------------------

  function automatic int crc_bits(hnl_crc_sel_e sel);
    case (sel)
      CRC_16:  return 16;
      CRC_24:  return 24;
      CRC_32:  return 32;
      default: return 0;
    endcase
  endfunction

  function automatic hnl_profile_derived_t expected_derived(hnl_profile_t p);
    hnl_profile_derived_t d;
    int t_len;
    int k;
    int groups;
    int steps;
    int n_par;
    int period;
    d = '0;
    t_len = int'(p.t_len);
    k = int'(p.k);
    groups = t_len / 16;
    steps = (t_len + k - 1) / k;
    n_par = steps + int'(p.m);
    period = int'(p.punct_period);
    d.steps = STEP_W'(steps);
    d.n_par = STEP_W'(n_par);
    d.groups = GROUP_W'(groups);
    for (int j = 0; j <= SUBBLOCKS_MAX; j++) begin
      if (j <= int'(p.msc) + 1) begin
        d.sub_start[j] = GROUP_W'((j * groups) / (int'(p.msc) + 1));
      end else begin
        d.sub_start[j] = GROUP_W'(groups);
      end
    end
    d.buf_rows = (GROUP_W + 1)'(8 * ((t_len + 127) / 128));
    d.crc_len = 6'(crc_bits(p.crc_sel));
    d.payload_bits = T_W'(t_len - crc_bits(p.crc_sel));
    for (int c = 0; c < 2; c++) begin
      int kept;
      kept = 0;
      for (int n = 0; n < n_par; n++) begin
        kept += int'(p.punct_mask[c][n%period]);
      end
      d.kept[c] = STEP_W'(kept);
    end
    d.par_words = 6'((n_par + 31) / 32);
    return d;
  endfunction

  // Committed versions, one list for all slots
  int version_count = 0;
  int version_slot[MAX_VERSIONS];
  hnl_profile_full_t version_full[MAX_VERSIONS];
  int version_perm[MAX_VERSIONS][T_MAX];
  longint version_request_cycle[MAX_VERSIONS];
  longint version_accepted_cycle[MAX_VERSIONS];
  bit version_live[MAX_VERSIONS];

  // Permutation that keeps every aligned group on 16 distinct banks
  function automatic void make_perm(int t_len, ref int perm[T_MAX]);
    int groups;
    int lane_of[BANKS];
    int rows[BANKS][PERM_ROWS];
    groups = t_len / 16;
    for (int b = 0; b < banks; b++) begin
      for (int r = 0; r < groups; r++) begin
        rows[b][r] = r;
      end
      for (int r = groups - 1; r > 0; r--) begin
        int other;
        int swap;
        other = $urandom_range(r);
        swap = rows[b][r];
        rows[b][r] = rows[b][other];
        rows[b][other] = swap;
      end
    end
    for (int g = 0; g < groups; g++) begin
      for (int b = 0; b < banks; b++) begin
        lane_of[b] = b;
      end
      for (int b = banks - 1; b > 0; b--) begin
        int other;
        int swap;
        other = $urandom_range(b);
        swap = lane_of[b];
        lane_of[b] = lane_of[other];
        lane_of[other] = swap;
      end
      for (int b = 0; b < banks; b++) begin
        perm[16*g+lane_of[b]] = 16 * rows[b][g] + b;
      end
    end
    for (int p = t_len; p < T_MAX; p++) begin
      perm[p] = 0;
    end
  endfunction

  // Set the first four tap delays of one generator
  function automatic void set_taps(ref hnl_profile_t p, input int generator, input int delays[4]);
    for (int a = 0; a < 4; a++) p.taps[generator][a] = TAP_W'(delays[a]);
  endfunction

  function automatic hnl_profile_t default_profile();
    hnl_profile_t p;
    p = '0;
    p.k = 3'd2;
    p.m = 6'd13;
    p.j = 3'd4;
    set_taps(p, 0, '{0, 3, 4, 12});
    set_taps(p, 1, '{0, 2, 7, 13});
    p.msc = 2'd1;
    p.w = 3'd3;
    p.t_len = 11'd400;
    p.iv = 3'd1;
    p.ih = 4'd4;
    p.min_sweeps = 4'd1;
    p.offset = 4'd1;
    p.scale = 5'd12;
    p.punct_period = 6'd3;
    p.punct_mask[0] = 32'h0000_0005;
    p.punct_mask[1] = 32'h0000_0003;
    p.crc_sel = CRC_16;
    p.crc_poly = 32'h0000_1021;
    p.crc_init = 32'h0000_FFFF;
    return p;
  endfunction

  // Random legal profile
  function automatic hnl_profile_t random_profile();
    hnl_profile_t p;
    int t_max;
    int t_min;
    p   = '0;
    p.k = 3'($urandom_range(1, 4));
    p.j = ($urandom_range(1) == 0) ? 3'd4 : 3'd6;
    p.m = 6'($urandom_range(int'(p.j) + 2, 63));
    for (int i = 0; i < generators; i++) begin
      int chosen[$];
      while (chosen.size() < int'(p.j)) begin
        int tap;
        bit repeated;
        tap = $urandom_range(int'(p.m));
        repeated = 1'b0;
        foreach (chosen[n]) begin
          if (chosen[n] == tap) repeated = 1'b1;
        end
        if (!repeated) chosen.push_back(tap);
      end
      for (int a = 0; a < taps_max; a++) begin
        p.taps[i][a] = (a < int'(p.j)) ? TAP_W'(chosen[a]) : TAP_W'($urandom_range(63));
      end
    end
    p.msc = 2'($urandom_range(1, 2));
    p.w   = 3'($urandom_range(int'(p.msc) + 1, 6));
    t_min = 16 * (int'(p.msc) + 1);
    t_max = 4096 / int'(p.w);
    if (t_max > 1024) t_max = 1024;
    p.t_len = T_W'(16 * $urandom_range(t_min / 16, t_max / 16));
    if ($urandom_range(3) == 0) p.t_len = T_W'(16 * (t_max / 16));
    p.iv = 3'($urandom_range(1, 4));
    p.ih = 4'($urandom_range(1, 8));
    p.min_sweeps = 4'($urandom_range(1, int'(p.ih)));
    p.change_window = 1'($urandom_range(0, 1));
    p.crc_next = 1'($urandom_range(0, 1));
    p.first_reverse = 1'($urandom_range(0, 1));
    p.offset = 4'($urandom);
    p.scale = 5'($urandom);
    p.punct_period = 6'($urandom_range(1, 32));
    p.punct_mask[0] = $urandom;
    p.punct_mask[1] = $urandom;

    // Take the feedback bit from a drawn mask, so that the fields drawn
    // before it keep the sequence that reaches their cover points
    p.feedback = p.punct_mask[0][7];
    p.crc_sel = hnl_crc_sel_e'($urandom_range(3));
    while (crc_bits(
        p.crc_sel
    ) >= int'(p.t_len)) begin
      p.crc_sel = hnl_crc_sel_e'($urandom_range(3));
    end
    p.crc_poly = $urandom;
    p.crc_init = $urandom;
    return p;
  endfunction

  // ---------------------------------------------------------------------------
  // Register tasks
  // ---------------------------------------------------------------------------

  task automatic write_shadow(hnl_profile_t p);
    logic [AXIL_ADDR_W-1:0] addr[$];
    logic [31:0] value[$];
    logic [31:0] word;
    word = '0;
    word[SH_CODE_K_LSB+:K_W] = p.k;
    word[SH_CODE_M_LSB+:M_W] = p.m;
    word[SH_CODE_J_LSB+:J_W] = p.j;
    word[SH_CODE_MSC_LSB+:MSC_W] = p.msc;
    word[SH_CODE_W_LSB+:WIN_W] = p.w;
    addr.push_back(REG_SH_CODE);
    value.push_back(word);
    word = '0;
    word[SH_BLOCK_T_LSB+:T_W] = p.t_len;
    word[SH_BLOCK_CRC_SEL_LSB+:CRC_SEL_W] = p.crc_sel;
    addr.push_back(REG_SH_BLOCK);
    value.push_back(word);
    word = '0;
    word[SH_SCHED_IV_LSB+:IV_W] = p.iv;
    word[SH_SCHED_IH_LSB+:IH_W] = p.ih;
    word[SH_SCHED_MIN_SWEEPS_LSB+:IH_W] = p.min_sweeps;
    word[SH_SCHED_CHANGE_WINDOW_BIT] = p.change_window;
    word[SH_SCHED_CRC_NEXT_BIT] = p.crc_next;
    word[SH_SCHED_FIRST_REVERSE_BIT] = p.first_reverse;
    word[SH_SCHED_FEEDBACK_BIT] = p.feedback;
    word[SH_SCHED_OFFSET_LSB+:OFFSET_W] = p.offset;
    word[SH_SCHED_SCALE_LSB+:SCALE_W] = p.scale;
    addr.push_back(REG_SH_SCHED);
    value.push_back(word);
    addr.push_back(REG_SH_PUNCT);
    value.push_back(32'(p.punct_period));
    addr.push_back(REG_SH_PUNCT_MASK0);
    value.push_back(p.punct_mask[0]);
    addr.push_back(REG_SH_PUNCT_MASK1);
    value.push_back(p.punct_mask[1]);
    addr.push_back(REG_SH_CRC_POLY);
    value.push_back(p.crc_poly);
    addr.push_back(REG_SH_CRC_INIT);
    value.push_back(p.crc_init);
    for (int i = 0; i < generators; i++) begin
      word = '0;
      for (int a = 0; a < 4; a++) word[8*a+:TAP_W] = p.taps[i][a];
      addr.push_back(REG_SH_TAPS_BASE + 16'(i * SH_TAPS_STRIDE));
      value.push_back(word);
      word = '0;
      for (int a = 4; a < J_MAX; a++) word[8*(a-4)+:TAP_W] = p.taps[i][a];
      addr.push_back(REG_SH_TAPS_BASE + 16'(i * SH_TAPS_STRIDE + SH_TAPS_HI_OFFSET));
      value.push_back(word);
    end
    foreach (addr[n]) u_axil.write_check(addr[n], value[n]);
  endtask

  task automatic write_perm(ref int perm[T_MAX], input int count);
    u_axil.write_check(REG_SH_PERM_INDEX, 32'd0);
    for (int p = 0; p < count; p++) begin
      u_axil.write_check(REG_SH_PERM_DATA, 32'(perm[p]));
    end
  endtask

  // Write the commit register and check that the write was taken
  task automatic request_commit(input int slot);
    logic [1:0] resp;
    u_axil.write(REG_COMMIT, 32'(slot), 4'hF, resp);
    if (resp !== AXI_RESP_OKAY) begin
      errors++;
      $error("COMMIT to slot %0d refused", slot);
    end
  endtask

  // Poll the commit status until the commit has finished
  task automatic wait_commit(input int slot, output logic [31:0] status);
    logic [1:0] resp;
    longint start;
    start = cycle;
    do begin
      u_axil.read(REG_COMMIT_STATUS, status, resp);
      if (cycle - start > 20000) begin
        errors++;
        $error("commit to slot %0d did not finish", slot);
        break;
      end
    end while (status[COMMIT_BUSY_BIT]);
  endtask

  // Commit and wait for the result; returns the status word
  task automatic commit(input int slot, output logic [31:0] status, output longint request_cycle,
                        output longint accepted_cycle);
    request_cycle = cycle;
    request_commit(slot);
    accepted_cycle = cycle;
    wait_commit(slot, status);
  endtask

  // Commit and note when the write was answered, before waiting for the result
  task automatic commit_tracked(input int slot, input int version, output logic [31:0] status);
    request_commit(slot);
    version_accepted_cycle[version] = cycle;
    wait_commit(slot, status);
  endtask

  // Record a profile as the next version of a slot, with its commit not yet answered
  function automatic int record_version(input int slot, input hnl_profile_t p,
                                        input int perm[T_MAX]);
    int version;
    version = version_count++;
    version_slot[version] = slot;
    version_full[version].fields = p;
    version_full[version].derived = expected_derived(p);
    version_perm[version] = perm;
    version_live[version] = 1'b1;
    version_request_cycle[version] = cycle;
    version_accepted_cycle[version] = 64'h7FFF_FFFF_FFFF_FFFF;
    return version;
  endfunction

  // Commit a legal profile and record it as a new version
  task automatic commit_version(input int slot, input hnl_profile_t p, ref int perm[T_MAX],
                                output int version);
    logic [31:0] status;
    longint request_cycle;
    longint accepted_cycle;
    write_shadow(p);
    write_perm(perm, int'(p.t_len));
    version = record_version(slot, p, perm);
    commit_tracked(slot, version, status);
    if (status[COMMIT_DONE_BIT] !== 1'b1 || `HNL_DIFFERS(status[COMMIT_ERROR_LSB+:8], COMMIT_OK)
        || `HNL_DIFFERS(
            status[COMMIT_SLOT_STATUS_LSB+:COMMIT_SLOT_STATUS_W], COMMIT_SLOT_STATUS_W'(slot)
        )) begin
      errors++;
      version_live[version] = 1'b0;
      $error("commit of a legal profile to slot %0d: status 0x%08h", slot, status);
    end
  endtask

  // Commit a profile that must be refused with the given code and detail
  task automatic commit_refused(input string name, input int slot, input hnl_profile_t p,
                                ref int perm[T_MAX], input hnl_commit_err_e code, input int detail);
    logic [31:0] status;
    logic [31:0] valid_before;
    logic [1:0] resp;
    longint request_cycle;
    longint accepted_cycle;
    u_axil.read(REG_PROFILE_VALID, valid_before, resp);
    write_shadow(p);
    write_perm(perm, (int'(p.t_len) <= T_MAX) ? int'(p.t_len) : T_MAX);
    commit(slot, status, request_cycle, accepted_cycle);
    if (status[COMMIT_DONE_BIT] !== 1'b1 || `HNL_DIFFERS(status[COMMIT_ERROR_LSB+:8], code)
        || `HNL_DIFFERS(status[COMMIT_DETAIL_LSB+:COMMIT_DETAIL_W], COMMIT_DETAIL_W'(detail))
        || `HNL_DIFFERS(
            status[COMMIT_SLOT_STATUS_LSB+:COMMIT_SLOT_STATUS_W], COMMIT_SLOT_STATUS_W'(slot)
        )) begin
      errors++;
      $error("%s: status 0x%08h, expected code %0d detail %0d slot %0d", name, status, code,
             detail, slot);
    end else begin
      $display("  %s: code %0d detail %0d", name, code, detail);
    end
    u_axil.read_check(REG_PROFILE_VALID, valid_before);
  endtask

  // ---------------------------------------------------------------------------
  // Copy clients
  // ---------------------------------------------------------------------------

  bit client_abandon = 1'b0;

  initial begin
    for (int c = 0; c < CLIENTS; c++) begin
      client_valid_q[c]   = 1'b0;
      client_profile_q[c] = '0;
      client_half_q[c]    = 1'b0;
    end
  end

  // Which version a copy holds; -1 when it matches none
  function automatic int match_version(int slot, hnl_copy_head_t head, hnl_perm_group_t perm[$]);
    for (int v = 0; v < version_count; v++) begin
      bit same;
      if (version_slot[v] != slot || !version_live[v]) continue;
      if (`HNL_DIFFERS(head.profile, version_full[v])) continue;
      if (perm.size() != int'(version_full[v].derived.groups)) continue;
      same = 1'b1;
      foreach (perm[g]) begin
        for (int lane = 0; lane < lanes; lane++) begin
          if (`HNL_DIFFERS(perm[g][lane], version_perm[v][16*g+lane])) same = 1'b0;
        end
      end
      if (same) return v;
    end
    return -1;
  endfunction

  // Check a copy is exactly one version that was live around its grant
  function automatic void check_copy(int client, int slot, hnl_copy_head_t head,
                                     hnl_perm_group_t perm[$], longint grant_cycle,
                                     string context_name);
    int version;
    if ($isunknown(head.empty)) begin
      errors++;
      $error("%s: client %0d copy of slot %0d with its empty flag unknown", context_name, client,
             slot);
      return;
    end
    if (head.empty) begin
      // Empty only before the first commit to the slot was answered
      for (int v = 0; v < version_count; v++) begin
        if (version_slot[v] == slot && version_live[v]
            && version_accepted_cycle[v] < grant_cycle) begin
          errors++;
          $error("%s: client %0d got an empty slot %0d after a commit", context_name, client, slot);
          break;
        end
      end
      return;
    end
    version = match_version(slot, head, perm);
    if (version < 0) begin
      errors++;
      $error("%s: client %0d copy of slot %0d matches no committed version", context_name, client,
             slot);
      return;
    end
    // Commits answered before the grant must have gone ahead of it, and
    // commits requested after the grant must not show in it
    for (int v = 0; v < version_count; v++) begin
      if (version_slot[v] != slot || !version_live[v]) continue;
      if (version_accepted_cycle[v] < grant_cycle && v > version) begin
        errors++;
        $error("%s: client %0d granted at %0d got version %0d, commit %0d was answered at %0d",
               context_name, client, grant_cycle, version, v, version_accepted_cycle[v]);
      end
      if (version_request_cycle[v] > grant_cycle && v <= version) begin
        errors++;
        $error("%s: client %0d granted at %0d got version %0d requested at %0d", context_name,
               client, grant_cycle, version, version_request_cycle[v]);
      end
    end
  endfunction

  // Copy requests and results per client; one body serves every client
  bit copy_request[CLIENTS];
  bit copy_running[CLIENTS];
  int copy_slot[CLIENTS];
  int unsigned copy_done[CLIENTS];
  hnl_copy_head_t copy_result_head[CLIENTS];
  hnl_perm_group_t copy_result_perm[CLIENTS][$];
  longint copy_result_grant[CLIENTS];
  bit copy_check[CLIENTS];
  string copy_context[CLIENTS];

  initial begin
    for (int c = 0; c < CLIENTS; c++) begin
      copy_request[c] = 1'b0;
      copy_running[c] = 1'b0;
      copy_done[c] = 0;
    end
  end

  // Run one copy and check its beat sequence
  task automatic run_copy(input int client);
    int group;
    copy_result_perm[client].delete();
    copy_result_head[client] = '0;
    client_profile_q[client] <= PROFILE_IDX_W'(copy_slot[client]);
    client_valid_q[client]   <= 1'b1;
    do @(posedge clk); while (!copy_req_ready[client] && !client_abandon);
    copy_result_grant[client] = cycle;
    client_valid_q[client] <= 1'b0;
    copy_request[client] = 1'b0;
    if (!client_abandon) begin
      do @(posedge clk); while (!copy_head_valid[client] && !client_abandon);
      copy_result_head[client] = copy_head;
      group = 0;
      while (!copy_result_head[client].empty && !client_abandon) begin
        @(posedge clk);
        if (copy_head_valid[client]) begin
          errors++;
          $error("client %0d: second head beat inside a copy", client);
        end
        if (copy_perm_valid[client]) begin
          if (`HNL_DIFFERS(copy_perm.group, group)) begin
            errors++;
            $error("client %0d: group %0d arrived, expected %0d", client, copy_perm.group, group);
          end
          copy_result_perm[client].push_back(copy_perm.entries);
          group++;
          if (copy_perm.last) break;
        end
      end
      if (!copy_result_head[client].empty && !client_abandon
          && `HNL_DIFFERS(copy_result_head[client].profile.derived.groups, group)) begin
        errors++;
        $error("client %0d: %0d groups for a profile of %0d", client, group,
               copy_result_head[client].profile.derived.groups);
      end
    end
    if (copy_check[client] && !client_abandon) begin
      check_copy(client, copy_slot[client], copy_result_head[client], copy_result_perm[client],
                 copy_result_grant[client], copy_context[client]);
    end
    copy_running[client] = 1'b0;
    copy_done[client]++;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      for (int c = 0; c < CLIENTS; c++) begin
        if (copy_request[c] && !copy_running[c]) begin
          automatic int client = c;
          copy_running[c] = 1'b1;
          fork
            run_copy(client);
          join_none
        end
      end
    end
  end

  task automatic copy(input int client, input int slot, output hnl_copy_head_t head,
                      output hnl_perm_group_t perm[$], output longint grant_cycle);
    int unsigned target;
    target = copy_done[client] + 1;
    copy_check[client] = 1'b0;
    copy_slot[client] = slot;
    copy_request[client] = 1'b1;
    while (copy_done[client] < target) @(posedge clk);
    head = copy_result_head[client];
    perm = copy_result_perm[client];
    grant_cycle = copy_result_grant[client];
  endtask

  // Copy and let the copy process check the result
  task automatic copy_and_check(input int client, input int slot, input string context_name);
    int unsigned target;
    target = copy_done[client] + 1;
    copy_check[client] = 1'b1;
    copy_context[client] = context_name;
    copy_slot[client] = slot;
    copy_request[client] = 1'b1;
    while (copy_done[client] < target) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic reset_design(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic test_global_registers();
    logic [31:0] data;
    logic [ 1:0] resp;
    $display("test: global registers and decoding (cycle %0d)", cycle);
    u_axil.read_check(REG_ID, ID_VALUE);

    // Block code and release 1.3 as the specification gives them
    u_axil.read_check(REG_ID, 32'h484E_4C13);
    u_axil.read_check(REG_CONFIG, {8'd0, 8'(NUM_PROFILES), 8'(NUM_QUEUES), 8'(NUM_CORES)});
    u_axil.read_check(REG_CTRL, 32'd0);
    u_axil.write_check(REG_CTRL, 32'h1);
    u_axil.read_check(REG_CTRL, 32'h1);
    if (enable !== 1'b1) begin
      errors++;
      $error("CTRL.ENABLE did not reach the job manager");
    end
    u_axil.write_check(REG_CTRL, 32'h0, AXI_RESP_OKAY, 4'h0);
    u_axil.read_check(REG_CTRL, 32'h1);
    u_axil.write_check(REG_CTRL, 32'h0, AXI_RESP_OKAY, 4'h2);
    u_axil.read_check(REG_CTRL, 32'h1);
    u_axil.write_check(REG_CTRL, 32'h0, AXI_RESP_OKAY, 4'h1);
    u_axil.read_check(REG_CTRL, 32'h0);
    u_axil.read_check(REG_STATUS, 32'h1);
    u_axil.read_check(REG_CORE_AWAKE, 32'hA5);
    u_axil.read_check(REG_IRQ_STATUS, 32'h9);
    u_axil.read_check(REG_SLOT_BUSY, 32'h1234);
    u_axil.write_check(REG_ID, 32'h0, AXI_RESP_SLVERR);
    u_axil.write_check(REG_STATUS, 32'h0, AXI_RESP_SLVERR);
    u_axil.read_check(REG_ID, ID_VALUE);

    // Stream status and dropped counters, read-only
    u_axil.read_check(REG_STREAM_STATUS, 32'h0F0F_C35A);
    for (int channel = 0; channel < NUM_STREAM_CHANNELS; channel++) begin
      u_axil.read_check(REG_STREAM_DROPPED_BASE + 16'(channel * STREAM_DROPPED_STRIDE),
                        dropped_value(channel));
    end
    u_axil.write_check(REG_STREAM_STATUS, 32'h0, AXI_RESP_SLVERR);
    u_axil.write_check(REG_STREAM_DROPPED_BASE + 16'h4, 32'h0, AXI_RESP_SLVERR);
    u_axil.read_check(REG_STREAM_STATUS, 32'h0F0F_C35A);
    u_axil.read_check(REG_STREAM_DROPPED_BASE + 16'h4, dropped_value(1));

    // Unmapped addresses answer SLVERR and read 0
    u_axil.read_check(16'h001C, 32'h0, 32'hFFFF_FFFF, AXI_RESP_SLVERR);
    u_axil.read_check(16'h003C, 32'h0, 32'hFFFF_FFFF, AXI_RESP_SLVERR);
    u_axil.read_check(16'h0042, 32'h0, 32'hFFFF_FFFF, AXI_RESP_SLVERR);
    u_axil.read_check(16'h0080, 32'h0, 32'hFFFF_FFFF, AXI_RESP_SLVERR);
    u_axil.read_check(16'h0002, 32'h0, 32'hFFFF_FFFF, AXI_RESP_SLVERR);
    u_axil.read_check(16'h0180, 32'h0, 32'hFFFF_FFFF, AXI_RESP_SLVERR);
    u_axil.read_check(16'h0200, 32'h0, 32'hFFFF_FFFF, AXI_RESP_SLVERR);
    u_axil.read_check(16'h0FFC, 32'h0, 32'hFFFF_FFFF, AXI_RESP_SLVERR);
    u_axil.read_check(16'h1400, 32'h0, 32'hFFFF_FFFF, AXI_RESP_SLVERR);
    u_axil.read_check(16'hFFFC, 32'h0, 32'hFFFF_FFFF, AXI_RESP_SLVERR);
    u_axil.write_check(16'h2000, 32'h1, AXI_RESP_SLVERR);
    u_axil.write_check(16'h0160, 32'h1, AXI_RESP_SLVERR);

    // The job manager range reaches its unit
    u_axil.read_check(16'h1004, 32'h5A5A_1004);
    u_axil.read_check(16'h13FC, 32'h5A5A_13FC);
    u_axil.write_check(16'h1234, 32'h1);

    // Read and write at once
    fork
      u_axil.read_check(REG_ID, ID_VALUE);
      u_axil.write_check(REG_CTRL, 32'h0);
    join
    u_axil.read(REG_CTRL, data, resp);
    if (`HNL_DIFFERS(data, 32'h0)) begin
      errors++;
      $error("CTRL reads 0x%08h after a concurrent write of 0", data);
    end
  endtask

  task automatic test_shadow_fields();
    hnl_profile_t p;
    $display("test: shadow fields and the permutation window (cycle %0d)", cycle);
    u_axil.read_check(REG_SH_CODE, 32'h0);
    u_axil.read_check(REG_PROFILE_VALID, 32'h0);
    u_axil.read_check(REG_COMMIT_STATUS, 32'h0);
    u_axil.write_check(REG_SH_CODE, 32'hFFFF_FFFF);
    u_axil.read_check(REG_SH_CODE, 32'h0737_3F07);
    u_axil.write_check(REG_SH_BLOCK, 32'hFFFF_FFFF);
    u_axil.read_check(REG_SH_BLOCK, 32'h0003_07FF);
    u_axil.write_check(REG_SH_SCHED, 32'hFFFF_FFFF);
    u_axil.read_check(REG_SH_SCHED, 32'h1F0F_FFF7);
    u_axil.write_check(REG_SH_SCHED, 32'h0000_0000, AXI_RESP_OKAY, 4'b0100);
    u_axil.read_check(REG_SH_SCHED, 32'h1F00_FFF7);
    u_axil.write_check(REG_SH_PUNCT, 32'hFFFF_FFFF);
    u_axil.read_check(REG_SH_PUNCT, 32'h0000_003F);
    u_axil.write_check(REG_SH_CRC_POLY, 32'h04C1_1DB7);
    u_axil.read_check(REG_SH_CRC_POLY, 32'h04C1_1DB7);

    // Keep the two keep masks apart, also under a partial write
    u_axil.write_check(REG_SH_PUNCT_MASK0, 32'hA5C3_0F96);
    u_axil.write_check(REG_SH_PUNCT_MASK1, 32'h3C5A_E187);
    u_axil.read_check(REG_SH_PUNCT_MASK0, 32'hA5C3_0F96);
    u_axil.read_check(REG_SH_PUNCT_MASK1, 32'h3C5A_E187);
    u_axil.write_check(REG_SH_PUNCT_MASK1, 32'h0000_7E00, AXI_RESP_OKAY, 4'b0010);
    u_axil.read_check(REG_SH_PUNCT_MASK1, 32'h3C5A_7E87);
    u_axil.read_check(REG_SH_PUNCT_MASK0, 32'hA5C3_0F96);
    u_axil.write_check(REG_SH_TAPS_BASE + 16'h0C, 32'hFFFF_FFFF);
    u_axil.read_check(REG_SH_TAPS_BASE + 16'h0C, 32'h0000_3F3F);
    u_axil.write_check(REG_SH_TAPS_BASE + 16'h18, 32'hFFFF_FFFF);
    u_axil.read_check(REG_SH_TAPS_BASE + 16'h18, 32'h3F3F_3F3F);
    u_axil.write_check(REG_COMMIT_STATUS, 32'h0, AXI_RESP_SLVERR);
    u_axil.write_check(REG_PROFILE_VALID, 32'h0, AXI_RESP_SLVERR);
    u_axil.read_check(REG_COMMIT, 32'h0);

    // Data writes store and step the index; reads do not step it
    u_axil.write_check(REG_SH_PERM_INDEX, 32'd14);
    u_axil.write_check(REG_SH_PERM_DATA, 32'd100);
    u_axil.write_check(REG_SH_PERM_DATA, 32'd201);
    u_axil.write_check(REG_SH_PERM_DATA, 32'd302);
    u_axil.read_check(REG_SH_PERM_INDEX, 32'd17);
    u_axil.write_check(REG_SH_PERM_INDEX, 32'd15);
    u_axil.read_check(REG_SH_PERM_DATA, 32'd201);
    u_axil.read_check(REG_SH_PERM_DATA, 32'd201);
    u_axil.read_check(REG_SH_PERM_INDEX, 32'd15);
    u_axil.write_check(REG_SH_PERM_DATA, 32'h0000_03FF, AXI_RESP_OKAY, 4'b0010);
    u_axil.write_check(REG_SH_PERM_INDEX, 32'd15);
    u_axil.read_check(REG_SH_PERM_DATA, 32'h0000_03C9);
    u_axil.write_check(REG_SH_PERM_INDEX, 32'd1023);
    u_axil.write_check(REG_SH_PERM_DATA, 32'd7);
    u_axil.read_check(REG_SH_PERM_INDEX, 32'd0);

    p = default_profile();
    write_shadow(p);
    u_axil.read_check(REG_SH_CODE, 32'h0314_0D02);
    u_axil.read_check(REG_SH_BLOCK, 32'h0001_0190);
  endtask

  task automatic test_commit_and_copy();
    hnl_profile_t p;
    int perm[T_MAX];
    int version;
    hnl_copy_head_t head;
    hnl_perm_group_t groups[$];
    longint grant_cycle;
    $display("test: commit, derived values and copies (cycle %0d)", cycle);

    // An empty slot copies as empty
    copy(4, 0, head, groups, grant_cycle);
    if (head.empty !== 1'b1) begin
      errors++;
      $error("slot 0 not empty after reset");
    end

    p = default_profile();
    make_perm(int'(p.t_len), perm);
    commit_version(0, p, perm, version);
    u_axil.read_check(REG_PROFILE_VALID, 32'h1);
    copy_and_check(16, 0, "default profile");
    copy_and_check(3, 0, "default profile");
    copy(7, 0, head, groups, grant_cycle);
    if (`HNL_DIFFERS(head.profile.derived.steps, 200) || `HNL_DIFFERS(head.profile.derived.n_par, 213)
        || `HNL_DIFFERS(head.profile.derived.groups, 25)
        || `HNL_DIFFERS(head.profile.derived.par_words, 7)
        || `HNL_DIFFERS(head.profile.derived.sub_start[1], 12)
        || `HNL_DIFFERS(head.profile.derived.buf_rows, 32)
        || `HNL_DIFFERS(head.profile.derived.payload_bits, 384)) begin
      errors++;
      $error("default profile derived values wrong: %p", head.profile.derived);
    end

    // Random legal profiles over every slot
    for (int n = 0; n < 24; n++) begin
      int slot;
      slot = n % NUM_PROFILES;
      p = random_profile();
      if (n == 3) begin
        p.k = 3'd3;
        p.w = 3'd4;
        p.t_len = 11'd1024;
      end
      if (n == 5) begin
        p.k = 3'd1;
        p.m = 6'd63;
        p.w = 3'd3;
        p.t_len = 11'd1024;
        p.punct_period = 6'd32;
      end
      if (n == 6) begin
        p.msc = 2'd2;
        p.w = 3'd3;
        p.t_len = 11'd48;
      end
      if (n == 7) begin
        p.j = 3'd4;
        p.m = 6'd7;
        for (int i = 0; i < generators; i++) set_taps(p, i, '{0, 1 + i % 3, 4, 7});
      end
      make_perm(int'(p.t_len), perm);
      commit_version(slot, p, perm, version);
      copy_and_check(n % CLIENTS, slot, "random profile");
    end
    u_axil.read_check(REG_PROFILE_VALID, 32'hFF);
  endtask

  // A copy that may use half a permutation region is granted only for a profile that fits
  task automatic test_half_copies();
    hnl_profile_t p;
    int perm[T_MAX];
    int version;
    int unsigned target;
    $display("test: copies into half a permutation region (cycle %0d)", cycle);
    p = default_profile();
    p.t_len = 11'd1024;
    make_perm(int'(p.t_len), perm);
    commit_version(6, p, perm, version);
    p = default_profile();
    make_perm(int'(p.t_len), perm);
    commit_version(5, p, perm, version);

    client_half_q[2] = 1'b1;
    copy_and_check(2, 5, "half copy of a profile that fits");

    // The larger profile waits, other clients go ahead, and the copy runs once the limit drops
    target = copy_done[2] + 1;
    copy_check[2] = 1'b1;
    copy_context[2] = "half copy of a larger profile";
    copy_slot[2] = 6;
    copy_request[2] = 1'b1;
    repeat (20) @(posedge clk);
    copy_and_check(9, 6, "full copy beside a waiting half copy");
    p = default_profile();
    p.t_len = 11'd1024;
    make_perm(int'(p.t_len), perm);
    commit_version(6, p, perm, version);
    repeat (100) @(posedge clk);
    if (copy_done[2] >= target || !client_valid_q[2]) begin
      errors++;
      $error("half copy of a profile of 64 groups was granted");
    end
    client_half_q[2] = 1'b0;
    while (copy_done[2] < target) @(posedge clk);
  endtask

  string case_name[$];
  hnl_profile_t case_profile[$];
  int case_perm[$];
  hnl_commit_err_e case_code[$];
  int case_detail[$];

  function automatic void add_case(string name, hnl_profile_t p, int perm_change,
                                   hnl_commit_err_e code, int detail);
    case_name.push_back(name);
    case_profile.push_back(p);
    case_perm.push_back(perm_change);
    case_code.push_back(code);
    case_detail.push_back(detail);
  endfunction

  // Break a legal permutation of T = 400 in one of several ways
  function automatic void change_perm(int change, ref int perm[T_MAX]);
    int swap;
    case (change)
      1: perm[37] = 400;
      2: perm[399] = 1023;
      3: perm[50] = (perm[48] + 16) % 400;
      4: begin
        perm[50]  = (perm[48] + 16) % 400;
        perm[300] = 511;
      end
      5, 6: begin
        swap = 0;
        for (int q = 0; q < 192; q++) begin
          if (perm[q] % 16 == perm[200] % 16) begin
            swap = q;
            break;
          end
        end
        perm[200] = perm[swap];
        if (change == 6) perm[13] = perm[12];
      end
      // Entry 50 trades places with one of group 9 on another bank, so the
      // permutation stays a bijection and groups 3 and 9 each repeat a bank
      7: begin
        for (int p = 144; p < 160; p++) begin
          if (perm[p] % 16 != perm[50] % 16) begin
            swap = perm[p];
            perm[p] = perm[50];
            perm[50] = swap;
            break;
          end
        end
      end
      default: ;
    endcase
  endfunction

  task automatic test_commit_errors();
    hnl_profile_t base;
    hnl_profile_t p;
    int perm[T_MAX];
    int good[T_MAX];
    int version;
    $display("test: commit error codes (cycle %0d)", cycle);
    base = default_profile();
    make_perm(int'(base.t_len), good);
    commit_version(5, base, good, version);
    perm = good;

    // Each case: profile, permutation change, expected code and detail
    p = base;
    p.k = 3'd0;
    add_case("k = 0", p, 0, COMMIT_ERR_K, 0);
    p   = base;
    p.k = 3'd5;
    p.m = 6'd0;
    add_case("k = 5", p, 0, COMMIT_ERR_K, 0);
    p   = base;
    p.m = 6'd0;
    add_case("m = 0", p, 0, COMMIT_ERR_M, 0);
    p   = base;
    p.j = 3'd5;
    add_case("J = 5", p, 0, COMMIT_ERR_J, 0);
    p = base;
    p.msc = 2'd0;
    add_case("m_sc = 0", p, 0, COMMIT_ERR_MSC, 0);
    p = base;
    p.msc = 2'd3;
    add_case("m_sc = 3", p, 0, COMMIT_ERR_MSC, 0);
    p   = base;
    p.w = 3'd1;
    add_case("w below m_sc+1", p, 0, COMMIT_ERR_W, 0);
    p = base;
    p.w = 3'd7;
    p.punct_period = 6'd0;
    add_case("w = 7, period 0", p, 0, COMMIT_ERR_W, 0);
    p = base;
    p.t_len = 11'd408;
    add_case("T not a multiple", p, 0, COMMIT_ERR_T, 0);
    p = base;
    p.t_len = 11'd1040;
    add_case("T = 1040", p, 0, COMMIT_ERR_T, 0);
    p = base;
    p.t_len = 11'd0;
    add_case("T = 0", p, 0, COMMIT_ERR_T, 0);
    p = base;
    p.w = 3'd5;
    p.t_len = 11'd832;
    add_case("w T = 4160", p, 0, COMMIT_ERR_WT, 0);
    p = base;
    p.w = 3'd6;
    p.t_len = 11'd688;
    add_case("w T = 4128", p, 0, COMMIT_ERR_WT, 0);
    p = base;
    p.msc = 2'd2;
    p.t_len = 11'd32;
    p.crc_sel = CRC_NONE;
    add_case("T below 16(m_sc+1)", p, 0, COMMIT_ERR_T_SUBBLOCK, 0);
    p = base;
    p.iv = 3'd0;
    add_case("I_V = 0", p, 0, COMMIT_ERR_IV, 0);
    p = base;
    p.iv = 3'd5;
    add_case("I_V = 5", p, 0, COMMIT_ERR_IV, 0);
    p = base;
    p.ih = 4'd0;
    add_case("I_H = 0", p, 0, COMMIT_ERR_IH, 0);
    p = base;
    p.ih = 4'd9;
    add_case("I_H = 9", p, 0, COMMIT_ERR_IH, 0);
    p = base;
    p.min_sweeps = 4'd0;
    add_case("minimum sweeps 0", p, 0, COMMIT_ERR_MIN_SWEEPS, 0);
    p = base;
    p.min_sweeps = 4'd5;
    add_case("minimum sweeps above I_H", p, 0, COMMIT_ERR_MIN_SWEEPS, 0);
    p = base;
    p.punct_period = 6'd0;
    add_case("period 0", p, 0, COMMIT_ERR_PUNCT_PERIOD, 0);
    p = base;
    p.punct_period = 6'd33;
    add_case("period 33", p, 0, COMMIT_ERR_PUNCT_PERIOD, 0);
    p = base;
    p.w = 3'd2;
    p.t_len = 11'd32;
    p.crc_sel = CRC_32;
    add_case("CRC 32 with T = 32", p, 0, COMMIT_ERR_CRC_LEN, 0);
    p = base;
    p.taps[1][2] = 6'd14;
    add_case("tap above m", p, 0, COMMIT_ERR_TAP_RANGE, 1);
    p = base;
    p.taps[0][2] = 6'd3;
    add_case("repeated tap", p, 0, COMMIT_ERR_TAP_REPEAT, 0);
    p = base;
    p.taps[0][2] = 6'd3;
    p.taps[1][3] = 6'd20;
    add_case("range before repeat", p, 0, COMMIT_ERR_TAP_RANGE, 1);
    p = base;
    p.k = 3'd4;
    set_taps(p, 3, '{5, 6, 7, 7});
    set_taps(p, 2, '{1, 2, 3, 4});
    add_case("repeat in generator 3", p, 0, COMMIT_ERR_TAP_REPEAT, 3);
    add_case("entry equal to T", base, 1, COMMIT_ERR_PERM_RANGE, 37);
    add_case("entry 1023", base, 2, COMMIT_ERR_PERM_RANGE, 399);
    add_case("two lanes on one bank", base, 3, COMMIT_ERR_PERM_BANK, 48);
    add_case("range before bank", base, 4, COMMIT_ERR_PERM_RANGE, 300);
    add_case("repeated entry", base, 5, COMMIT_ERR_PERM_BIJECTION, 200);
    add_case("bank before bijection", base, 6, COMMIT_ERR_PERM_BANK, 0);
    p = base;
    p.scale = 5'd3;
    p.iv = 3'd7;
    add_case("field before permutation", p, 6, COMMIT_ERR_IV, 0);

    foreach (case_name[n]) begin
      perm = good;
      change_perm(case_perm[n], perm);
      commit_refused(case_name[n], 5, case_profile[n], perm, case_code[n], case_detail[n]);

      // Taps past J and generators past k are not checked
      if (n == 26) begin
        p = base;
        p.taps[0][4] = 6'd63;
        p.taps[0][5] = 6'd63;
        p.taps[2][0] = 6'd63;
        p.taps[3][1] = 6'd63;
        p.taps[3][2] = 6'd63;
        commit_version(5, p, good, version);
      end
    end

    // Swap across groups, checked on the whole status word
    perm = good;
    change_perm(7, perm);
    commit_refused("swap across groups 3 and 9", 1, base, perm, COMMIT_ERR_PERM_BANK, 48);
    u_axil.read_check(REG_COMMIT_STATUS,
                      (32'd48 << COMMIT_DETAIL_LSB)
                      | (32'd1 << COMMIT_SLOT_STATUS_LSB)
                      | (32'(COMMIT_ERR_PERM_BANK) << COMMIT_ERROR_LSB)
                      | (32'd1 << COMMIT_DONE_BIT));

    copy_and_check(9, 5, "after refused commits");
  endtask

  task automatic test_shadow_lock();
    hnl_profile_t p;
    int perm[T_MAX];
    int version;
    logic [31:0] status;
    logic [1:0] resp;
    longint start;
    hnl_copy_head_t head;
    hnl_perm_group_t groups[$];
    longint grant_cycle;
    $display("test: shadow lock during a commit (cycle %0d)", cycle);
    p = random_profile();
    p.w = 3'd4;
    p.t_len = 11'd1024;
    make_perm(1024, perm);
    write_shadow(p);
    write_perm(perm, 1024);
    u_axil.write_check(REG_SH_PERM_INDEX, 32'd21);
    version = record_version(6, p, perm);
    u_axil.write_check(REG_COMMIT, 32'd6);
    version_accepted_cycle[version] = cycle;
    start = cycle;

    // Every shadow write is refused while the commit runs
    u_axil.read_check(REG_COMMIT_STATUS, 32'h0006_0001, 32'h000F_0003);
    u_axil.write_check(REG_SH_CODE, 32'h0, AXI_RESP_SLVERR);
    u_axil.write_check(REG_SH_PERM_DATA, 32'd5, AXI_RESP_SLVERR);
    u_axil.write_check(REG_SH_PERM_INDEX, 32'd3, AXI_RESP_SLVERR);
    u_axil.write_check(REG_SH_TAPS_BASE, 32'h0, AXI_RESP_SLVERR);
    u_axil.write_check(REG_COMMIT, 32'd2, AXI_RESP_SLVERR);
    u_axil.read_check(REG_SH_PERM_INDEX, 32'd21);
    u_axil.read_check(REG_SH_PERM_DATA, 32'(perm[21]));
    u_axil.read_check(REG_SH_BLOCK, 32'(p.t_len), 32'h7FF);
    u_axil.read(REG_COMMIT_STATUS, status, resp);
    if (status[COMMIT_BUSY_BIT] !== 1'b1) begin
      errors++;
      $error("commit finished after %0d cycles, too soon to test the lock", cycle - start);
    end
    do u_axil.read(REG_COMMIT_STATUS, status, resp); while (status[COMMIT_BUSY_BIT]);
    if (`HNL_DIFFERS(status[15:0], 16'h0002)) begin
      errors++;
      $error("locked commit status 0x%08h", status);
    end
    copy_and_check(11, 6, "after the lock");
    copy(12, 6, head, groups, grant_cycle);
    u_axil.write_check(REG_SH_CODE, 32'h0);
    u_axil.read_check(REG_SH_CODE, 32'h0);
  endtask

  // Coverage: cycles in which a commit waits for a copy of its slot
  int commit_wait_cycles = 0;
  always @(posedge clk) begin
    if (u_store.commit_state_r == COMMIT_WAIT && u_store.copy_active_r
        && u_store.copy_profile_r == u_store.commit_slot_r) begin
      commit_wait_cycles++;
    end
  end

  function automatic void fail_status(string what, logic [31:0] status);
    errors++;
    $error("%s: status 0x%08h", what, status);
  endfunction

  // Forked loops read these, so they live in the module
  bit stop_copies;
  int copies_done;

  // Commits of one slot while many clients copy it
  task automatic test_commit_race();
    hnl_profile_t p;
    int perm[T_MAX];
    int version;
    logic [31:0] status;
    $display("test: commits racing copies (cycle %0d)", cycle);
    p = random_profile();
    p.w = 3'd3;
    p.t_len = 11'd1024;
    make_perm(1024, perm);
    commit_version(3, p, perm, version);

    // A short commit must wait for the long copy that started just before it
    begin
      int waits_before;
      waits_before = commit_wait_cycles;
      p = random_profile();
      p.msc = 2'd1;
      p.t_len = 11'd64;
      p.crc_sel = CRC_16;
      make_perm(64, perm);
      write_shadow(p);
      write_perm(perm, 64);
      fork
        copy_and_check(0, 3, "copy ahead of a commit");
        begin
          while (!copy_req_ready[0]) @(posedge clk);
          repeat (4) @(posedge clk);
          version = record_version(3, p, perm);
          commit_tracked(3, version, status);
          if (`HNL_DIFFERS(status[15:0], 16'h0002)) fail_status("commit behind a copy", status);
        end
      join
      if (commit_wait_cycles == waits_before) begin
        errors++;
        $error("the commit did not wait for the copy in progress");
      end
    end
    stop_copies = 1'b0;
    copies_done = 0;
    fork
      begin
        for (int n = 0; n < 6; n++) begin
          longint start;
          // Alternate long and short blocks, so a short commit finishes its
          // checks while a copy of the long profile is still running
          p = random_profile();
          if (n % 2 == 0) begin
            p.w = 3'd3;
            p.t_len = 11'd1024;
          end else begin
            p.msc = 2'd1;
            p.t_len = 11'd64;
            p.crc_sel = CRC_16;
          end
          make_perm(int'(p.t_len), perm);
          repeat ($urandom_range(40)) @(posedge clk);
          start = cycle;
          commit_version(3, p, perm, version);
          $display("  commit %0d to slot 3 took %0d cycles with copies running", n, cycle - start);
        end
        stop_copies = 1'b1;
      end
      begin
        for (int c = 0; c < 10; c++) begin
          automatic int client = c;
          fork
            while (!stop_copies) begin
              copy_and_check(client, (client < 8) ? 3 : 0, "race");
              copies_done++;
              repeat ($urandom_range(3)) @(posedge clk);
            end
          join_none
        end
        wait fork;
      end
    join
    $display("  %0d copies checked, %0d cycles with a commit waiting for a copy", copies_done,
             commit_wait_cycles);
  endtask

  // Reset with a commit and copies in flight, then an access in the first cycle
  task automatic test_reset_mid_traffic();
    hnl_profile_t p;
    int perm[T_MAX];
    logic [1:0] resp;
    logic [31:0] data;
    hnl_copy_head_t head;
    hnl_perm_group_t groups[$];
    longint grant_cycle;
    int version;
    logic [1:0] bresp;
    logic [1:0] rresp;
    $display("test: reset in mid-traffic and the first cycle after it (cycle %0d)", cycle);
    p = default_profile();
    p.t_len = 11'd1024;
    make_perm(1024, perm);
    write_shadow(p);
    write_perm(perm, 1024);
    fork
      begin
        u_axil.write(REG_COMMIT, 32'd7, 4'hF, resp);
        while (!u_axil.abandon) u_axil.read(REG_COMMIT_STATUS, data, resp);
      end
      begin
        for (int c = 0; c < 4; c++) begin
          automatic int client = c;
          fork
            while (!client_abandon) copy(client, 3, head, groups, grant_cycle);
          join_none
        end
        wait fork;
      end
      begin
        repeat (60) @(posedge clk);
        client_abandon = 1'b1;
        u_axil.abandon = 1'b1;
        u_axil.quiet();
        for (int c = 0; c < CLIENTS; c++) client_valid_q[c] <= 1'b0;
        rst_n <= 1'b0;
        repeat (4) @(posedge clk);
      end
    join
    repeat (2) @(posedge clk);
    client_abandon = 1'b0;
    u_axil.abandon = 1'b0;

    u_axil.flush();

    // Raise the requests in the very cycle the reset ends
    rst_n <= 1'b1;
    u_axil.access_now(REG_SH_PERM_INDEX, 32'd9, REG_COMMIT_STATUS, bresp, data, rresp);
    if (bresp !== AXI_RESP_OKAY || rresp !== AXI_RESP_OKAY || data !== 32'h0) begin
      errors++;
      $error("first access after reset: write %0d, read %0d data 0x%08h", bresp, rresp, data);
    end
    u_axil.read_check(REG_PROFILE_VALID, 32'h0);
    u_axil.read_check(REG_SH_CODE, 32'h0);
    u_axil.read_check(REG_SH_PERM_INDEX, 32'd9);
    for (int v = 0; v < version_count; v++) version_live[v] = 1'b0;
    for (int slot = 0; slot < NUM_PROFILES; slot++) begin
      copy(slot, slot, head, groups, grant_cycle);
      if (head.empty !== 1'b1) begin
        errors++;
        $error("slot %0d not empty after reset", slot);
      end
    end
    p = default_profile();
    make_perm(int'(p.t_len), perm);
    commit_version(2, p, perm, version);
    copy_and_check(2, 2, "after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ctrl_profile: seed %0d", seed);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    u_axil.stall_percent = 30;
    test_global_registers();
    test_shadow_fields();
    test_commit_and_copy();
    test_half_copies();
    test_commit_errors();
    test_shadow_lock();
    test_commit_race();
    test_reset_mid_traffic();

    errors += u_axil.errors;
    if (errors == 0) begin
      $display("tb_ctrl_profile: 1 passed, 0 failed");
    end else begin
      $display("tb_ctrl_profile: 0 passed, 1 failed (%0d errors)", errors);
      $fatal(1, "tb_ctrl_profile failed");
    end
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "tb_ctrl_profile: time-out");
  end

endmodule
