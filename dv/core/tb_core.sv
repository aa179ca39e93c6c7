// Decoder core testbench

`include "hnl_tb_check.svh"

module tb_core;

  import hnl_pkg::*;

  localparam int CORE_ID = 3;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int HELD_LOAD_CYCLES = 30000;
  localparam longint OUT_BASE = 64'h10_0000_0000;
  localparam longint STATUS_BASE = 64'h20_0000_0000;
  localparam longint SLOT_STRIDE = 64'h0_0100_0000;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  bit measuring;

  // Core ports
  logic [NUM_SLOTS-1:0] dispatch_valid;
  hnl_job_t dispatch_job;
  logic [NUM_SLOTS-1:0] slot_free;
  logic [NUM_SLOTS-1:0] slot_retiring;
  hnl_stop_e [NUM_SLOTS-1:0] slot_stop;
  hnl_stop_e [NUM_SLOTS-1:0] slot_stop_next;
  logic [NUM_SLOTS-1:0] done_valid;
  hnl_job_result_t [NUM_SLOTS-1:0] done;
  logic [NUM_SLOTS-1:0] done_ready;
  logic [NUM_SLOTS-1:0] copy_req_valid;
  hnl_copy_req_t [NUM_SLOTS-1:0] copy_req;
  logic [NUM_SLOTS-1:0] copy_req_ready;
  logic [NUM_SLOTS-1:0] copy_head_valid;
  hnl_copy_head_t copy_head;
  logic [NUM_SLOTS-1:0] copy_perm_valid;
  hnl_copy_perm_t copy_perm;
  logic fe_ctx_valid;
  logic [SLOT_ID_W-1:0] fe_ctx_slot_id;
  hnl_fe_context_t fe_ctx;
  logic fe_ctx_ready;
  logic load_req_valid;
  hnl_load_req_t load_req;
  logic load_req_ready;
  logic load_req_wait;
  logic load_done_valid;
  logic load_done_slot;
  logic load_done_error;
  logic sys_wr_valid;
  hnl_sys_write_t sys_wr;
  logic par_wr_valid;
  hnl_par_write_t par_wr;
  logic par_wr_ready;
  logic out_req_valid;
  hnl_dma_wreq_t out_req;
  logic out_req_ready;
  logic out_data_valid;
  hnl_dma_wdata_t out_data;
  logic out_data_ready;
  logic out_resp_valid;
  hnl_dma_wresp_t out_resp;
  logic busy;
  logic clk_en;
  logic mem_en;

  hnl_core #(
      .CORE_ID(CORE_ID)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_clk_en(clk_en),
      .i_mem_en(mem_en),
      .o_busy(busy),
      .i_dispatch_valid(dispatch_valid),
      .i_dispatch_job(dispatch_job),
      .o_slot_free(slot_free),
      .o_slot_retiring(slot_retiring),
      .i_slot_stop(slot_stop),
      .i_slot_stop_next(slot_stop_next),
      .o_done_valid(done_valid),
      .o_done(done),
      .i_done_ready(done_ready),
      .o_copy_req_valid(copy_req_valid),
      .o_copy_req(copy_req),
      .i_copy_req_ready(copy_req_ready),
      .i_copy_head_valid(copy_head_valid),
      .i_copy_head(copy_head),
      .i_copy_perm_valid(copy_perm_valid),
      .i_copy_perm(copy_perm),
      .o_fe_ctx_valid(fe_ctx_valid),
      .o_fe_ctx_slot_id(fe_ctx_slot_id),
      .o_fe_ctx(fe_ctx),
      .i_fe_ctx_ready(fe_ctx_ready),
      .o_load_req_valid(load_req_valid),
      .o_load_req(load_req),
      .i_load_req_ready(load_req_ready),
      .i_load_req_wait(load_req_wait),
      .i_load_done_valid(load_done_valid),
      .i_load_done_slot(load_done_slot),
      .i_load_done_error(load_done_error),
      .i_load_done_stream(1'b0),
      .o_stream_stop(),
      .o_stream_job(),
      .i_sys_wr_valid(sys_wr_valid),
      .i_sys_wr(sys_wr),
      .i_par_wr_valid(par_wr_valid),
      .i_par_wr(par_wr),
      .o_par_wr_ready(par_wr_ready),
      .o_out_req_valid(out_req_valid),
      .o_out_req(out_req),
      .i_out_req_ready(out_req_ready),
      .o_out_data_valid(out_data_valid),
      .o_out_data(out_data),
      .i_out_data_ready(out_data_ready),
      .i_out_resp_valid(out_resp_valid),
      .i_out_resp(out_resp)
  );

  // ---------------------------------------------------------------------------
  // Case data per slot
  // ---------------------------------------------------------------------------

  string case_dir;
  string case_name[NUM_SLOTS];
  longint profile_field[NUM_SLOTS][string];
  hnl_profile_full_t profile[NUM_SLOTS];
  int perm[NUM_SLOTS][$];
  int sys_llr[NUM_SLOTS][$];
  int par_llr[NUM_SLOTS][$];
  int call_words[NUM_SLOTS][$];
  int call_component[NUM_SLOTS][$];
  int call_target[NUM_SLOTS][$];
  int call_sweep[NUM_SLOTS][$];
  longint status_expected[NUM_SLOTS][$];
  int payload_expected[NUM_SLOTS][$];
  bit profile_empty[NUM_SLOTS];

  int chain_len[NUM_SLOTS];
  int t_len[NUM_SLOTS];
  int groups[NUM_SLOTS];
  int n_par[NUM_SLOTS];
  int par_words[NUM_SLOTS];
  longint mem_accesses[NUM_SLOTS];
  int msc[NUM_SLOTS];
  int payload_bytes[NUM_SLOTS];
  bit early[NUM_SLOTS];

  // Progress per slot
  logic [JOB_ID_W-1:0] job_id[NUM_SLOTS];
  longint out_addr[NUM_SLOTS];
  longint status_addr[NUM_SLOTS];
  int calls_seen[NUM_SLOTS];
  int beats_seen[NUM_SLOTS];
  int blocks_payload[NUM_SLOTS];
  int blocks_status[NUM_SLOTS];
  int blocks_ok[NUM_SLOTS];
  int passes_ok[NUM_SLOTS];
  bit payload_ok[NUM_SLOTS];
  int error_block[NUM_SLOTS];
  int load_error_transmission[NUM_SLOTS];
  bit done_seen[NUM_SLOTS];

  // A slot takes a next job before its last one completes, but this testbench keeps one
  // job a slot, so a job starts only after the slot's last job has completed
  bit job_held[NUM_SLOTS];
  assign slot_stop_next = '{default: STOP_NONE};
  hnl_job_status_e expect_status[NUM_SLOTS];
  int stop_after_calls[NUM_SLOTS];
  hnl_stop_e stop_reason[NUM_SLOTS];
  int abort_window[NUM_SLOTS];
  int abort_offset[NUM_SLOTS];
  hnl_stop_e abort_kind[NUM_SLOTS];
  int abort_last_call[NUM_SLOTS];
  longint abort_write_cycle[NUM_SLOTS];
  bit abort_placed[NUM_SLOTS];
  int abort_target[NUM_SLOTS];
  int abort_sweep[NUM_SLOTS];
  int call_writes[NUM_SLOTS];
  int overlap_cycles;
  int window_target[NUM_SLOTS];
  int window_sweep[NUM_SLOTS];
  logic [NUM_SLOTS-1:0] crc_start;
  logic [NUM_SLOTS-1:0] crc_done;
  logic [NUM_SLOTS-1:0] crc_next_read;
  bit verdict_open[NUM_SLOTS];
  longint verdict_start[NUM_SLOTS];
  int verdicts_target[NUM_SLOTS];
  int verdicts_both[NUM_SLOTS];
  int job_seq;
  bit dispatch_lock;

  // Read one hex word a line, sign-extending words narrower than 32 bits
  task automatic read_hex(string path, ref int values[$], input int bits = 32);
    int fd;
    int value;
    values.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%h", value
    ) == 1) begin
      if (bits < 32 && value >= (1 << (bits - 1))) value -= (1 << bits);
      values.push_back(value);
    end
    $fclose(fd);
  endtask

  function automatic longint field(int slot, string name);
    if (!profile_field[slot].exists(name)) $fatal(1, "profile field %s missing", name);
    return profile_field[slot][name];
  endfunction

  // Load a generated case into the slot's expectations
  task automatic load_case(int slot, string name);
    string folder;
    int fd;
    string key;
    longint value;
    int words[$];
    int info_target;
    int info_sweep;
    int info_column;
    int info_exchange;
    int info_component;
    int info_changed;

    folder = {case_dir, "/", name, "/"};
    case_name[slot] = name;
    profile_field[slot].delete();
    fd = $fopen({folder, "profile.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %sprofile.txt", folder);
    while ($fscanf(fd, "%s %d", key, value) == 2) profile_field[slot][key] = value;
    $fclose(fd);

    profile[slot] = '0;
    profile[slot].fields.k = K_W'(field(slot, "k"));
    profile[slot].fields.m = M_W'(field(slot, "m"));
    profile[slot].fields.j = J_W'(field(slot, "j"));
    for (int i = 0; i < K_MAX; i++) begin
      for (int t = 0; t < J_MAX; t++) begin
        profile[slot].fields.taps[i][t] = TAP_W'(field(slot, $sformatf("tap%0d%0d", i, t)));
      end
    end
    profile[slot].fields.msc = MSC_W'(field(slot, "msc"));
    profile[slot].fields.w = WIN_W'(field(slot, "w"));
    profile[slot].fields.t_len = T_W'(field(slot, "t_len"));
    profile[slot].fields.iv = IV_W'(field(slot, "iv"));
    profile[slot].fields.ih = IH_W'(field(slot, "ih"));
    profile[slot].fields.min_sweeps = IH_W'(field(slot, "min_sweeps"));
    profile[slot].fields.change_window = 1'(field(slot, "change_window"));
    profile[slot].fields.crc_next = 1'(field(slot, "crc_next"));
    profile[slot].fields.first_reverse = 1'(field(slot, "first_reverse"));
    profile[slot].fields.offset = OFFSET_W'(field(slot, "offset"));
    profile[slot].fields.scale = SCALE_W'(field(slot, "scale"));
    profile[slot].fields.punct_period = PUNCT_PERIOD_W'(field(slot, "punct_period"));
    profile[slot].fields.punct_mask[0] = 32'(field(slot, "punct_mask0"));
    profile[slot].fields.punct_mask[1] = 32'(field(slot, "punct_mask1"));
    profile[slot].fields.crc_sel = hnl_crc_sel_e'(field(slot, "crc_sel"));
    profile[slot].fields.crc_poly = 32'(field(slot, "crc_poly"));
    profile[slot].fields.crc_init = 32'(field(slot, "crc_init"));
    profile[slot].derived.steps = STEP_W'(field(slot, "steps"));
    profile[slot].derived.n_par = STEP_W'(field(slot, "n_par"));
    profile[slot].derived.groups = GROUP_W'(field(slot, "groups"));
    for (int s = 0; s <= SUBBLOCKS_MAX; s++) begin
      profile[slot].derived.sub_start[s] = GROUP_W'(field(slot, $sformatf("sub_start%0d", s)));
    end
    profile[slot].derived.buf_rows = (GROUP_W + 1)'(field(slot, "buf_rows"));
    profile[slot].derived.crc_len = 6'(field(slot, "crc_len"));
    profile[slot].derived.payload_bits = T_W'(field(slot, "payload_bits"));
    profile[slot].derived.kept[0] = STEP_W'(field(slot, "kept0"));
    profile[slot].derived.kept[1] = STEP_W'(field(slot, "kept1"));
    profile[slot].derived.par_words = 6'(field(slot, "par_words"));

    chain_len[slot] = int'(field(slot, "chain_len"));
    t_len[slot] = int'(field(slot, "t_len"));
    groups[slot] = int'(field(slot, "groups"));
    n_par[slot] = int'(field(slot, "n_par"));
    par_words[slot] = int'(field(slot, "par_words"));
    mem_accesses[slot] = field(slot, "mem_accesses");
    msc[slot] = int'(field(slot, "msc"));
    payload_bytes[slot] = int'(field(slot, "payload_bits")) / 8;
    early[slot] = field(slot, "early") != 0;

    read_hex({folder, "perm.hex"}, perm[slot]);
    read_hex({folder, "sys.hex"}, sys_llr[slot], 8);
    read_hex({folder, "par.hex"}, par_llr[slot], 8);
    read_hex({folder, "calls.hex"}, call_words[slot]);
    read_hex({folder, "payload.hex"}, payload_expected[slot]);
    read_hex({folder, "status.hex"}, words);
    status_expected[slot].delete();
    foreach (words[i]) status_expected[slot].push_back(longint'(unsigned'(words[i])));

    call_component[slot].delete();
    call_target[slot].delete();
    call_sweep[slot].delete();
    fd = $fopen({folder, "calls.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %scalls.txt", folder);
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d",
        info_target,
        info_sweep,
        info_column,
        info_exchange,
        info_component,
        info_changed
    ) == 6) begin
      call_component[slot].push_back(info_component);
      call_target[slot].push_back(info_target);
      call_sweep[slot].push_back(info_sweep);
    end
    $fclose(fd);
    $display("[%0d] slot %0d: case %s, L=%0d T=%0d, %0d calls expected", cycle, slot, name,
             chain_len[slot], t_len[slot], call_component[slot].size());
  endtask

  // Probe the verdicts of each slot
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_probe
    assign window_target[slot] = int'(dut.g_slot[slot].u_slot.u_window.target_r);
    assign window_sweep[slot] = int'(dut.g_slot[slot].u_slot.u_window.sweep_r);
    assign crc_start[slot] = dut.g_slot[slot].u_slot.check_start;
    assign crc_done[slot] = dut.g_slot[slot].u_slot.check_done;
    assign crc_next_read[slot] = dut.g_slot[slot].u_slot.check_next;
  end

  // Time every verdict: one CRC pass of T/16 + 3 cycles that starts in the cycle after
  // the sweep's last write, reading block t+1 beside the target whenever the profile has
  // CRC next and block t+1 lies in the chain
  longint last_write_cycle[NUM_SLOTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (verdict_open[slot]) verdict_open[slot] = 1'b0;
    end else begin
      if (verdict_open[0] && verdict_open[1]) overlap_cycles++;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (dut.call_done[slot]) last_write_cycle[slot] = cycle;
        if (crc_done[slot]) begin
          if (!verdict_open[slot]) begin
            $error("slot %0d: CRC result without a verdict", slot);
            errors++;
          end else if (cycle - verdict_start[slot] != longint'(groups[slot] + 3)) begin
            $error("slot %0d: verdict of block %0d took %0d cycles, expected T/16 + 3 = %0d", slot,
                   window_target[slot], cycle - verdict_start[slot], groups[slot] + 3);
            errors++;
          end
          verdict_open[slot] = 1'b0;
        end
        if (crc_start[slot]) begin
          automatic bit both = profile[slot].fields.crc_next
              && (window_target[slot] + 1 < chain_len[slot]);
          if (verdict_open[slot]) begin
            $error("slot %0d: second CRC pass in the verdict of block %0d", slot,
                   window_target[slot]);
            errors++;
          end
          if (cycle - last_write_cycle[slot] != 1) begin
            $error("slot %0d: verdict of block %0d starts %0d cycles after the last write", slot,
                   window_target[slot], cycle - last_write_cycle[slot]);
            errors++;
          end
          if (`HNL_DIFFERS(crc_next_read[slot], both)) begin
            $error("slot %0d: verdict of block %0d reads block t+1 %0d, expected %0d", slot,
                   window_target[slot], crc_next_read[slot], both);
            errors++;
          end
          verdict_open[slot] = 1'b1;
          verdict_start[slot] = cycle;
          if (both) verdicts_both[slot]++;
          else verdicts_target[slot]++;
        end
      end
    end
  end

  task automatic report_verdicts();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      $display("slot %0d verdicts: %0d on the target alone, %0d on both blocks at once", slot,
               verdicts_target[slot], verdicts_both[slot]);
      if (verdicts_both[slot] == 0) begin
        $error("slot %0d: no verdict read both blocks", slot);
        errors++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no completion after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Profile store: copies one profile at a time
  // ---------------------------------------------------------------------------


  task automatic copy_server();
    copy_req_ready = '0;
    copy_head_valid = '0;
    copy_perm_valid = '0;
    copy_head = '0;
    copy_perm = '0;
    forever begin
      @(negedge clk);
      if (rst_n) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (copy_req_valid[slot] && chance(50)) begin
            copy_req_ready = NUM_SLOTS'(1 << slot);
            @(negedge clk);
            copy_req_ready = '0;
            repeat ($urandom % 3) @(negedge clk);
            copy_head.empty   = profile_empty[slot];
            copy_head.profile = profile[slot];
            copy_head_valid   = NUM_SLOTS'(1 << slot);
            @(negedge clk);
            copy_head_valid = '0;
            if (!profile_empty[slot]) begin
              for (int group = 0; group < groups[slot]; group++) begin
                repeat ($urandom % 2) @(negedge clk);
                copy_perm.group = GROUP_W'(group);
                copy_perm.last  = (group == groups[slot] - 1);
                for (int lane = 0; lane < LANES; lane++) begin
                  copy_perm.entries[lane] = PERM_W'(perm[slot][group*LANES+lane]);
                end
                copy_perm_valid = NUM_SLOTS'(1 << slot);
                @(negedge clk);
                copy_perm_valid = '0;
              end
            end
            break;
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Front end: contexts and loads
  // ---------------------------------------------------------------------------

  hnl_load_req_t load_queue[$];
  logic load_ready_draw;
  logic [NUM_SLOTS-1:0] hold_loads;

  // Hold back the shown load of a slot in hold_loads, as the front end holds a stream
  // load whose channel still waits for its packet: wait instead of ready
  assign load_req_wait  = load_req_valid && hold_loads[load_req.slot_id[0]];
  assign load_req_ready = load_ready_draw && !load_req_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      fe_ctx_ready    <= 1'b0;
      load_ready_draw <= 1'b0;
      load_queue.delete();
    end else begin
      if (fe_ctx_valid && fe_ctx_ready) begin
        automatic int slot = int'(fe_ctx_slot_id) - CORE_ID * NUM_SLOTS;
        if ($isunknown(fe_ctx_slot_id) || slot < 0 || slot >= NUM_SLOTS
            || `HNL_DIFFERS(fe_ctx.job.job_id, job_id[slot % NUM_SLOTS])
            || `HNL_DIFFERS(fe_ctx.profile, profile[slot % NUM_SLOTS])) begin
          $error("context for slot id %0d does not match its job", fe_ctx_slot_id);
          errors++;
        end
      end
      if (load_req_valid && load_req_ready) begin
        load_queue.push_back(load_req);
      end
      fe_ctx_ready    <= chance(60);
      load_ready_draw <= chance(60) && (load_queue.size() < 4);
    end
  end

  // Serve loads in request order from the case data

  typedef struct {
    longint due;
    logic   slot;
    logic   error;
  } load_end_t;

  load_end_t end_queue[$];
  bit hold_load_ends;

  task automatic load_server();
    hnl_load_req_t request;
    int slot;
    int transmission;
    int columns;
    longint end_due;
    sys_wr_valid = 1'b0;
    sys_wr = '0;
    par_wr_valid = 1'b0;
    par_wr = '0;
    forever begin
      @(negedge clk);
      if (rst_n && load_queue.size() != 0) begin
        request = load_queue.pop_front();
        slot = int'(request.slot_id) - CORE_ID * NUM_SLOTS;
        transmission = int'(request.transmission);
        columns = chain_len[slot%NUM_SLOTS] + msc[slot%NUM_SLOTS];
        if ($isunknown(
                {request.slot_id, request.transmission, request.par_upper_base, request.par_lower_base}
            ) || (request.has_systematic === 1'b1
                  && $isunknown({request.sys_row_base, request.xhat_row_base}))
            || slot < 0 || slot >= NUM_SLOTS || transmission >= columns) begin
          $error("load request for slot id %0d transmission %0d", request.slot_id, transmission);
          errors++;
          continue;
        end
        if (`HNL_DIFFERS(request.has_systematic, (transmission < chain_len[slot]))) begin
          $error("slot %0d transmission %0d: systematic flag wrong", slot, transmission);
          errors++;
        end
        // Answer most loads quickly and some after a long memory latency
        repeat ((!measuring && chance(15)) ? 100 + $urandom % 200 : $urandom % 20) @(negedge clk);

        // Channel rows
        if (request.has_systematic) begin
          for (int group = 0; group < groups[slot]; group++) begin
            sys_wr.slot = 1'(slot);
            sys_wr.row = request.sys_row_base + STORE_ROW_W'(group);
            sys_wr.xhat_row = request.xhat_row_base + XHAT_ROW_W'(group);
            for (int lane = 0; lane < LANES; lane++) begin
              sys_wr.llr[lane] = LLR_W'(sys_llr[slot][(transmission*t_len[slot])+group*LANES+lane]);
            end
            sys_wr_valid = 1'b1;
            @(negedge clk);
            sys_wr_valid = 1'b0;
            if (chance(20)) @(negedge clk);
          end
        end

        // Parity words of both components
        for (int comp = 0; comp < 2; comp++) begin
          for (int word = 0; word < par_words[slot]; word++) begin
            par_wr.addr = ((comp == 0) ? request.par_upper_base : request.par_lower_base)
                + PAR_ADDR_W'(word);
            for (int step = 0; step < PAR_STEPS_PER_WORD; step++) begin
              int n;
              n = word * PAR_STEPS_PER_WORD + step;
              par_wr.data[step*LLR_W+:LLR_W] = (n < n_par[slot]) ?
                  LLR_W'(par_llr[slot][(comp*columns+transmission)*n_par[slot]+n]) : '0;
            end
            par_wr_valid = 1'b1;
            @(posedge clk);
            while (!par_wr_ready) @(posedge clk);
            @(negedge clk);
            par_wr_valid = 1'b0;
          end
        end
        // Queue the end, held back behind a long write response now and then
        if (hold_load_ends) begin
          end_due = cycle + (chance(40) ? 120 + $urandom % 80 : 0);
          if (end_queue.size() != 0 && end_queue[$].due > end_due) end_due = end_queue[$].due;
        end else begin
          end_due = cycle;
        end
        end_queue.push_back('{end_due, 1'(slot), transmission == load_error_transmission[slot]});
      end
    end
  endtask

  // Report load ends in order, at most one a cycle
  task automatic end_server();
    end_queue.delete();
    load_done_valid = 1'b0;
    load_done_slot  = 1'b0;
    load_done_error = 1'b0;
    forever begin
      @(negedge clk);
      load_done_valid = 1'b0;
      if (rst_n && end_queue.size() != 0 && end_queue[0].due <= cycle) begin
        automatic load_end_t load_end = end_queue.pop_front();
        load_done_valid = 1'b1;
        load_done_slot  = load_end.slot;
        load_done_error = load_end.error;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Engine output monitor: every call's extrinsics against the model
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && dut.out_valid) begin
      automatic int slot = int'(dut.out_beat.slot);
      automatic int call = calls_seen[slot];
      automatic int group = beats_seen[slot];
      automatic int mismatches = 0;
      if ($isunknown(dut.out_beat.slot)) begin
        $error("output beat for slot %b", dut.out_beat.slot);
        errors++;
      end else if (call >= call_component[slot].size()) begin
        $error("slot %0d: call %0d past the model's %0d calls", slot, call,
               call_component[slot].size());
        errors++;
      end else begin
        if (`HNL_DIFFERS(dut.out_beat.comp, call_component[slot][call])) begin
          $error("slot %0d call %0d: component %0d, model %0d", slot, call, dut.out_beat.comp,
                 call_component[slot][call]);
          errors++;
        end
        for (int lane = 0; lane < LANES; lane++) begin
          automatic int word = call_words[slot][call*t_len[slot]+group*LANES+lane];
          automatic bit written = word[8];
          if (`HNL_DIFFERS(dut.out_beat.written[lane], written)) mismatches++;
          else if (written) begin
            if (`HNL_DIFFERS(dut.out_beat.ext[lane], 7'(word[6:0]))) mismatches++;
            if (`HNL_DIFFERS(dut.out_beat.xhat[lane], word[7])) mismatches++;
          end
        end
        if (mismatches != 0) begin
          $error("slot %0d call %0d (target %0d, comp %0d) group %0d: %0d lanes differ", slot,
                 call, call_target[slot][call], call_component[slot][call], group, mismatches);
          for (int lane = 0; lane < LANES; lane++) begin
            automatic int word = call_words[slot][call*t_len[slot]+group*LANES+lane];
            $display("  lane %2d: written %0d/%0d ext %3d/%3d xhat %0d/%0d", lane,
                     dut.out_beat.written[lane], word[8], $signed(dut.out_beat.ext[lane]),
                     $signed(7'(word[6:0])), dut.out_beat.xhat[lane], word[7]);
          end
          errors++;
        end
      end
      if (`HNL_DIFFERS(dut.out_beat.last, (group == groups[slot] - 1))) begin
        $error("slot %0d call %0d: last flag on group %0d", slot, call, group);
        errors++;
      end
      if (dut.out_beat.last) begin
        calls_seen[slot] <= call + 1;
        beats_seen[slot] <= 0;
        if (errors > 20) $fatal(1, "FAIL: too many errors");
      end else begin
        beats_seen[slot] <= group + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block output port: random stalls, in-order responses
  // ---------------------------------------------------------------------------

  typedef struct {
    longint due;
    bit error;
    int slot;
    bit status;
    bit pass;
  } response_t;

  response_t response_queue[$];
  bit in_burst;
  hnl_dma_wreq_t burst_req;
  int burst_slot;
  int burst_block;
  int burst_beat;
  bit burst_status;

  function automatic int slot_of_job(logic [JOB_ID_W-1:0] id);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (job_id[slot] == id) return slot;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      out_req_ready <= 1'b0;
      out_data_ready <= 1'b0;
      out_resp_valid <= 1'b0;
      out_resp <= '0;
      in_burst = 1'b0;
      response_queue.delete();
    end else begin
      // Requests
      if (out_req_valid && out_req_ready) begin
        if (in_burst) begin
          $error("write request before the previous request's data");
          errors++;
        end
        in_burst = 1'b1;
        burst_req = out_req;
        burst_beat = 0;
        burst_slot = slot_of_job(out_req.job_id);
        burst_status = (out_req.buffer == WBUF_STATUS);
        if (burst_slot < 0) begin
          $error("write for unknown job %0d", out_req.job_id);
          errors++;
          burst_slot = 0;
        end
        if (burst_status) begin
          burst_block = int'((longint'(out_req.addr) - status_addr[burst_slot]) / 4);
          if (`HNL_DIFFERS(out_req.bytes, 4) || $isunknown(out_req.addr)
              || burst_block != blocks_status[burst_slot]) begin
            $error("slot %0d: status write of %0d bytes at block %0d, expected block %0d",
                   burst_slot, out_req.bytes, burst_block, blocks_status[burst_slot]);
            errors++;
          end
        end else begin
          burst_block = blocks_payload[burst_slot];
          if (`HNL_DIFFERS(out_req.buffer, WBUF_OUTPUT)
              || `HNL_DIFFERS(out_req.bytes, payload_bytes[burst_slot])
              || `HNL_DIFFERS(out_req.addr, AXI_ADDR_W'(out_addr[burst_slot]
                 + longint'(burst_block * payload_bytes[burst_slot])))) begin
            $error("slot %0d block %0d: payload write at %h of %0d bytes", burst_slot, burst_block,
                   out_req.addr, out_req.bytes);
            errors++;
          end
        end
      end

      // Data beats
      if (out_data_valid && out_data_ready) begin
        if (!in_burst) begin
          $error("write data without a request");
          errors++;
        end else if (burst_status) begin
          if (`HNL_DIFFERS(out_data.data[31:0], 32'(status_expected[burst_slot][burst_block]))) begin
            $error("slot %0d block %0d: status %h, model %h", burst_slot, burst_block,
                   out_data.data[31:0], status_expected[burst_slot][burst_block]);
            errors++;
          end
          blocks_status[burst_slot]++;
          if (out_data.last !== 1'b1) begin
            $error("status beat without last");
            errors++;
          end
          in_burst = 1'b0;
          response_queue.push_back('{cycle + 2 + ($urandom % 40), 1'b0, burst_slot, 1'b1,
                                   status_expected[burst_slot][burst_block][1:0] == BLK_CRC_PASS});
        end else begin
          automatic int bad = 0;
          automatic int bytes = payload_bytes[burst_slot];
          for (int b = 0; b < BEAT_BYTES; b++) begin
            automatic int index = burst_beat * BEAT_BYTES + b;
            if (index < bytes && `HNL_DIFFERS(
                    out_data.data[b*8+:8], 8'(payload_expected[burst_slot][burst_block*bytes+index])
                )) begin
              bad++;
            end
          end
          if (bad != 0) begin
            $error("slot %0d block %0d beat %0d: %0d payload bytes differ", burst_slot,
                   burst_block, burst_beat, bad);
            errors++;
          end
          burst_beat++;
          if (`HNL_DIFFERS(out_data.last, (burst_beat * BEAT_BYTES >= bytes))) begin
            $error("slot %0d block %0d: last flag on beat %0d", burst_slot, burst_block,
                   burst_beat - 1);
            errors++;
          end
          if (out_data.last) begin
            blocks_payload[burst_slot]++;
            in_burst = 1'b0;
            response_queue.push_back('{cycle + 2 + ($urandom % 40),
                                     burst_block == error_block[burst_slot], burst_slot, 1'b0, 1'b0
                                     });
          end
        end
      end

      // Responses in order
      out_resp_valid <= 1'b0;
      if (response_queue.size() != 0 && response_queue[0].due <= cycle) begin
        automatic response_t response = response_queue.pop_front();
        out_resp_valid <= 1'b1;
        out_resp.error <= response.error;
        out_resp.out_of_bounds <= 1'b0;
        if (!response.status) begin
          payload_ok[response.slot] = !response.error;
        end else if (!response.error && payload_ok[response.slot]) begin
          blocks_ok[response.slot]++;
          if (response.pass) passes_ok[response.slot]++;
        end
      end

      out_req_ready  <= chance(70);
      out_data_ready <= chance(70);
    end
  end

  // ---------------------------------------------------------------------------
  // Job manager: dispatch, stop and completion
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    logic [NUM_SLOTS-1:0] ready_nxt;
    hnl_stop_e [NUM_SLOTS-1:0] stop_nxt;
    if (!rst_n) begin
      done_ready <= '0;
      slot_stop  <= '{default: STOP_NONE};
    end else begin
      stop_nxt = slot_stop;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (done_valid[slot] && done_ready[slot]) begin
          check_done(slot, done[slot]);
          done_seen[slot] = 1'b1;
          job_held[slot]  = 1'b0;
          stop_nxt[slot]  = STOP_NONE;
        end
        ready_nxt[slot] = chance(50);
        if (stop_after_calls[slot] > 0 && calls_seen[slot] >= stop_after_calls[slot]
            && !done_seen[slot]) begin
          stop_nxt[slot] = stop_reason[slot];
        end

        // Stop a chosen number of cycles after the last write of the first sweep of the
        // chosen window, so that the stop meets its verdict
        if (dut.call_done[slot]) begin
          if (abort_window[slot] >= 0 && abort_write_cycle[slot] < 0
              && call_writes[slot] == abort_last_call[slot]) begin
            abort_write_cycle[slot] = cycle;
          end
          call_writes[slot]++;
        end
        if (abort_window[slot] >= 0 && !done_seen[slot] && !abort_placed[slot]) begin
          if (abort_write_cycle[slot] >= 0
              && cycle - abort_write_cycle[slot] == longint'(abort_offset[slot])) begin
            abort_placed[slot] = 1'b1;
            abort_target[slot] = window_target[slot];
            abort_sweep[slot]  = window_sweep[slot];
            $display("[%0d] slot %0d: %s %0d cycles after the last write of block %0d, sweep %0d",
                     cycle, slot, abort_kind[slot].name(), abort_offset[slot], window_target[slot],
                     window_sweep[slot]);
          end
        end
        if (abort_window[slot] >= 0 && abort_placed[slot] && !done_seen[slot]) begin
          stop_nxt[slot] = abort_kind[slot];
        end
      end
      done_ready <= ready_nxt;
      slot_stop  <= stop_nxt;
    end
  end

  // A whole job matches the model's access count, and a stopped one stays below it. A
  // length error has made only the permutation copy, and an empty profile nothing.
  function automatic bit accesses_match(hnl_job_status_e status, logic [COUNT_W-1:0] seen,
                                        longint whole_job, int copy_rows);
    if ($isunknown(seen)) return 1'b0;
    case (status)
      JOB_OK: return longint'(seen) == whole_job;
      JOB_ABORTED, JOB_BUS_ERROR: return longint'(seen) <= whole_job;
      JOB_LENGTH_ERROR: return longint'(seen) == longint'(copy_rows);
      default: return seen == '0;
    endcase
  endfunction

  task automatic check_done(int slot, hnl_job_result_t result);
    int blocks;
    int calls;
    longint accesses;
    accesses = mem_accesses[slot];
    blocks = blocks_ok[slot];
    calls = calls_seen[slot];
    case (expect_status[slot])
      JOB_OK: begin
        calls = call_component[slot].size();
        if (blocks != chain_len[slot] || blocks_status[slot] != blocks
            || blocks_payload[slot] != blocks) begin
          $error("slot %0d: %0d blocks written whole, %0d payloads, %0d status words, expected %0d",
                 slot, blocks, blocks_payload[slot], blocks_status[slot], chain_len[slot]);
          errors++;
        end
      end
      JOB_ABORTED, JOB_BUS_ERROR: begin
        if (abort_window[slot] >= 0) begin
          check_verdict_abort(slot, blocks);
        end else if (expect_status[slot] == JOB_BUS_ERROR) begin
          if (blocks >= chain_len[slot]) begin
            $error("slot %0d: bus error after the last block", slot);
            errors++;
          end
        end else if (blocks >= chain_len[slot] || blocks_status[slot] != blocks) begin
          $error("slot %0d: abort left %0d of %0d blocks written", slot, blocks, chain_len[slot]);
          errors++;
        end
      end
      default: begin
        calls = 0;
        if (blocks_payload[slot] != 0 || blocks_status[slot] != 0) begin
          $error("slot %0d: writes from a job that never started", slot);
          errors++;
        end
      end
    endcase
    $display("[%0d] slot %0d: job %0d done, status %s, %0d blocks, %0d calls, %0d passes", cycle,
             slot, result.job_id, result.status.name(), result.blocks, result.calls,
             result.crc_passes);
    if (`HNL_DIFFERS(result.job_id, job_id[slot]) || `HNL_DIFFERS(result.status, expect_status[slot])
        || `HNL_DIFFERS(result.blocks, COUNT_W'(blocks))
        || `HNL_DIFFERS(result.calls, COUNT_W'(calls))
        || `HNL_DIFFERS(result.crc_passes, COUNT_W'(passes_ok[slot]))
        || !accesses_match(result.status, result.mem_accesses, accesses, groups[slot])) begin
      $error(
          "slot %0d: completion %p, expected job %0d status %s blocks %0d calls %0d passes %0d accesses %0d",
          slot, result, job_id[slot], expect_status[slot].name(), blocks, calls, passes_ok[slot],
          accesses);
      errors++;
    end
    if (calls_seen[slot] != calls) begin
      $error("slot %0d: %0d calls seen at the engine, expected %0d", slot, calls_seen[slot], calls);
      errors++;
    end
  endtask

  // A verdict in progress completes, and its window is written when it ends there
  task automatic check_verdict_abort(int slot, int blocks);
    int target;
    int sweeps;
    int window_calls;
    int expected_blocks;
    int expected_calls;
    target = abort_target[slot];
    if (!abort_placed[slot]) begin
      $error("slot %0d: stop during a verdict never placed", slot);
      errors++;
      return;
    end
    if (target != abort_window[slot] || abort_sweep[slot] != 1) begin
      $error("slot %0d: stop placed in block %0d sweep %0d, chosen block %0d sweep 1", slot,
             target, abort_sweep[slot], abort_window[slot]);
      errors++;
    end
    expected_calls = 0;
    for (int b = 0; b < target; b++) begin
      expected_calls += int'(status_expected[slot][b][BLK_CALLS_LSB+:BLK_CALLS_W]);
    end
    sweeps = int'(status_expected[slot][target][BLK_SWEEPS_LSB+:BLK_SWEEPS_W]);
    window_calls = int'(status_expected[slot][target][BLK_CALLS_LSB+:BLK_CALLS_W]);
    expected_calls += abort_sweep[slot] * (window_calls / sweeps);
    expected_blocks = (sweeps == abort_sweep[slot]) ? target + 1 : target;
    if (blocks != expected_blocks || blocks_status[slot] != blocks
        || calls_seen[slot] != expected_calls) begin
      $error("slot %0d: verdict abort at block %0d left %0d blocks, %0d calls, expected %0d, %0d",
             slot, target, blocks, calls_seen[slot], expected_blocks, expected_calls);
      errors++;
    end
  endtask

  // Bytes of every buffer the job needs
  function automatic hnl_job_t make_job(int slot, int out_shortfall);
    hnl_job_t job;
    longint   columns;
    columns = chain_len[slot] + msc[slot];
    job = '0;
    job.job_id = job_id[slot];
    job.op = OP_DECODE;
    job.profile = PROFILE_IDX_W'(slot + 2);
    job.flag_et = early[slot];
    job.chain_len = CHAIN_W'(chain_len[slot]);
    job.tag = 32'hC0DE_0000 + 32'(job_seq);
    job.in_addr = AXI_ADDR_W'(64'h30_0000_0000);
    job.out_addr = AXI_ADDR_W'(out_addr[slot]);
    job.status_addr = AXI_ADDR_W'(status_addr[slot]);
    job.in_len = 32
        '(chain_len[slot] * t_len[slot] + columns * (field(slot, "kept0") + field(slot, "kept1")));
    job.out_len = 32'(chain_len[slot] * payload_bytes[slot] - out_shortfall);
    job.status_len = 32'(4 * chain_len[slot]);
    return job;
  endfunction

  task automatic start_job(int slot, hnl_job_status_e status, int out_shortfall,
                           bit at_once = 1'b0);
    while (job_held[slot]) @(negedge clk);
    job_seq++;
    job_id[slot] = JOB_ID_W'(job_seq);
    out_addr[slot] = OUT_BASE + slot * SLOT_STRIDE + 3 + job_seq * 64'h1_0000;
    status_addr[slot] = STATUS_BASE + slot * SLOT_STRIDE + job_seq * 64'h1_0000;
    calls_seen[slot] = 0;
    call_writes[slot] = 0;
    abort_write_cycle[slot] = -1;
    abort_placed[slot] = 1'b0;
    beats_seen[slot] = 0;
    blocks_payload[slot] = 0;
    blocks_status[slot] = 0;
    blocks_ok[slot] = 0;
    passes_ok[slot] = 0;
    payload_ok[slot] = 1'b1;
    done_seen[slot] = 1'b0;
    expect_status[slot] = status;
    if (!at_once) @(negedge clk);
    while (!slot_free[slot] || dispatch_lock) @(negedge clk);
    dispatch_lock  = 1'b1;
    dispatch_job   = make_job(slot, out_shortfall);
    dispatch_valid = NUM_SLOTS'(1 << slot);
    job_held[slot] = 1'b1;
    @(negedge clk);
    dispatch_valid = '0;
    dispatch_lock  = 1'b0;
    $display("[%0d] slot %0d: dispatched job %0d (%s)", cycle, slot, job_id[slot], case_name[slot]);
  endtask

  // Stop a slot a number of cycles after the last write of the chosen window's first sweep
  string verdict_stop_cases[] = '{"verdict_short", "verdict_default"};

  task automatic choose_verdict_stop(int slot, int window, int offset, hnl_stop_e kind);
    abort_window[slot] = window;
    abort_offset[slot] = offset;
    abort_kind[slot] = kind;
    abort_last_call[slot] = -1;
    foreach (call_target[slot][call]) begin
      if (call_target[slot][call] == window && call_sweep[slot][call] == 1) begin
        abort_last_call[slot] = call;
      end
    end
    if (abort_last_call[slot] < 0) begin
      $fatal(1, "slot %0d: no first sweep in window %0d", slot, window);
    end
  endtask

  task automatic wait_done(int slot);
    while (!done_seen[slot]) @(posedge clk);
  endtask

  // Run a job on the free slot while every load of the held slot waits at the front end.
  // The free slot must load, decode and complete, and the held slot make no call.
  task automatic run_beside_held(int held, int cycles);
    automatic int free = 1 - held;
    automatic longint start = cycle;
    while (!done_seen[free] && (cycle - start < cycles)) @(posedge clk);
    if (!done_seen[free]) begin
      $error("slot %0d: job not done %0d cycles after slot %0d's loads were held back (%0d of %0d calls, %0d blocks)",
             free, cycles, held, calls_seen[free], call_component[free].size(), blocks_status[free]);
      errors++;
    end else begin
      $display("[%0d] slot %0d: done %0d cycles after slot %0d's loads were held back", cycle, free,
               cycle - start, held);
    end
    if (calls_seen[held] != 0) begin
      $error("slot %0d: %0d calls while its loads were held back", held, calls_seen[held]);
      errors++;
    end
    @(negedge clk);
    hold_loads = '0;
    wait_done(held);
    wait_done(free);
  endtask

  // Start a job on each slot and wait for both to complete
  task automatic run_jobs(hnl_job_status_e status0 = JOB_OK, hnl_job_status_e status1 = JOB_OK,
                          int slot1_shortfall = 0);
    fork
      start_job(0, status0, 0);
      start_job(1, status1, slot1_shortfall);
    join
    wait_done(0);
    wait_done(1);
  endtask

  // Load a case into each slot and run both
  task automatic run_cases(string case0, string case1, hnl_job_status_e status0 = JOB_OK,
                           hnl_job_status_e status1 = JOB_OK);
    load_case(0, case0);
    load_case(1, case1);
    run_jobs(status0, status1);
  endtask

  // ---------------------------------------------------------------------------
  // Engine busy fraction while both slots decode
  // ---------------------------------------------------------------------------

  longint first_call_cycle;
  longint last_call_cycle;
  int measured_calls;

  always @(posedge clk) begin
    if (rst_n && measuring && dut.engine_call_valid && dut.engine_call_ready
        && calls_seen[0] >= 8 && calls_seen[1] >= 8
        && calls_seen[0] < call_component[0].size() - 4
        && calls_seen[1] < call_component[1].size() - 4) begin
      if (measured_calls == 0) first_call_cycle = cycle;
      last_call_cycle = cycle;
      measured_calls++;
    end
  end

  task automatic report_busy(int interval);
    real cycles_per_call;
    real fraction;
    real target;
    if (measured_calls < 10) begin
      $error("only %0d calls measured with both slots busy", measured_calls);
      errors++;
      return;
    end
    cycles_per_call = real'(last_call_cycle - first_call_cycle) / real'(measured_calls - 1);
    fraction = real'(interval) / cycles_per_call;
    target = 648.0 / (648.0 + 31.0);
    $display(
        "engine busy fraction with both slots loaded: %0.3f (%0.2f cycles per call over %0d calls, target one call every %0d cycles, pass above %0.3f)",
        fraction, cycles_per_call, measured_calls, interval, target);
    if (fraction < target) begin
      $error("engine busy fraction %0.3f below %0.3f", fraction, target);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  // Run the profile store and front end, restarting them at every reset
  event restart_servers;

  initial begin
    forever begin
      fork
        begin : servers
          fork
            copy_server();
            load_server();
            end_server();
          join
        end
      join_none
      @(restart_servers);
      disable servers;
    end
  end

  // Gate the core clock and memories for a while
  task automatic sleep_core(int cycles);
    @(negedge clk);
    if (busy !== 1'b0) begin
      $error("core busy when it should sleep");
      errors++;
    end
    clk_en = 1'b0;
    mem_en = 1'b0;
    repeat (cycles) @(negedge clk);
    clk_en = 1'b1;
    mem_en = 1'b1;
    @(negedge clk);
  endtask

  // Reset the core and the models around it; the caller acts in the first cycle after
  task automatic reset_core();
    @(negedge clk);
    rst_n = 1'b0;
    ->restart_servers;
    job_held = '{default: 1'b0};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial run_scenarios();

  // Hold assertions off for the first edge, which samples registers before reset loads them
  initial begin
    $assertoff;
    @(negedge clk);
    $asserton;
  end

  task automatic run_scenarios();
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "build/core/cases";
    job_seq = 0;
    dispatch_lock = 1'b0;
    measuring = 1'b0;
    measured_calls = 0;
    hold_load_ends = 1'b0;
    hold_loads = '0;
    dispatch_valid = '0;
    dispatch_job = '0;
    clk_en = 1'b1;
    mem_en = 1'b1;
    rst_n = 1'b0;
    foreach (stop_after_calls[slot]) stop_after_calls[slot] = 0;
    foreach (abort_window[slot]) abort_window[slot] = -1;
    foreach (stop_reason[slot]) stop_reason[slot] = STOP_ABORT;
    foreach (profile_empty[slot]) profile_empty[slot] = 1'b0;
    foreach (job_id[slot]) job_id[slot] = '1;
    foreach (error_block[slot]) error_block[slot] = -1;
    foreach (load_error_transmission[slot]) load_error_transmission[slot] = -1;
    reset_core();

    // Empty profile and a short output buffer complete before any transfer
    $display("[%0d] scenario: empty profile and length error", cycle);
    load_case(0, "abort_b");
    load_case(1, "abort_b");
    profile_empty[0] = 1'b1;
    run_jobs(JOB_PROFILE_EMPTY, JOB_LENGTH_ERROR, 1);
    profile_empty[0] = 1'b0;

    // Two default chains, one per slot, with early termination off
    $display("[%0d] scenario: two default chains", cycle);
    measuring = 1'b1;
    run_cases("pair_a", "pair_b");
    measuring = 1'b0;
    report_busy((n_par[0] + 7) / 8);

    // Sleep while idle, then wake for the next jobs
    sleep_core(100);

    // Shortest chains with m_sc=2 and the minimum window
    $display("[%0d] scenario: chain ends with m_sc=2 and w=3", cycle);
    run_cases("short_a", "short_b");

    // Two profiles at once, early termination on, one without CRC
    $display("[%0d] scenario: two profiles with early termination", cycle);
    run_cases("mixed_a", "mixed_b");

    // Load ends held back and let out in bursts, as the front end reports loads that
    // wait on their HARQ write responses, while parity words of later loads stream in.
    // Slot 1 starts its first calls while slot 0 is still loading.
    $display("[%0d] scenario: load ends in bursts beside a first call", cycle);
    load_case(0, "mixed_a");
    load_case(1, "pair_b");
    hold_load_ends = 1'b1;
    fork
      start_job(0, JOB_OK, 0);
      begin
        repeat (4) @(negedge clk);
        start_job(1, JOB_OK, 0);
      end
    join
    wait_done(0);
    wait_done(1);
    hold_load_ends = 1'b0;

    // Hold back every load of one slot, as the front end does for a stream job whose
    // packet has not come. The other slot's job is dispatched while the held slot's first
    // load waits, then the other way round with the free slot already decoding, and last
    // with both slots held until one is let go.
    $display("[%0d] scenario: loads of one slot held back by the front end", cycle);
    load_case(0, "pair_b");
    load_case(1, "short_b");
    @(negedge clk);
    hold_loads = 2'b01;
    start_job(0, JOB_OK, 0);
    while (load_req_wait !== 1'b1) @(negedge clk);
    start_job(1, JOB_OK, 0);
    run_beside_held(0, HELD_LOAD_CYCLES);

    load_case(0, "pair_a");
    load_case(1, "abort_b");
    start_job(0, JOB_OK, 0);
    while (calls_seen[0] < 8) @(negedge clk);
    hold_loads = 2'b10;
    start_job(1, JOB_OK, 0);
    run_beside_held(1, HELD_LOAD_CYCLES);

    // Both slots held, as two stream jobs whose packets have not come, then slot 1's
    // packet comes first
    load_case(0, "short_a");
    load_case(1, "abort_b");
    @(negedge clk);
    hold_loads = 2'b11;
    fork
      start_job(0, JOB_OK, 0);
      start_job(1, JOB_OK, 0);
    join
    while (dut.load_valid !== 2'b11) @(negedge clk);
    repeat (200) @(negedge clk);
    hold_loads = 2'b01;
    run_beside_held(0, HELD_LOAD_CYCLES);

    // Abort at a call boundary in the middle of a window, the other slot running
    $display("[%0d] scenario: abort with unfinished target blocks", cycle);
    stop_after_calls[0] = 30 + $urandom % 40;
    run_cases("abort_a", "abort_b", JOB_ABORTED);
    stop_after_calls[0] = 0;

    // Chosen early-termination profile on both slots at the study's operating point
    $display("[%0d] scenario: chosen early-termination profile on both slots", cycle);
    run_cases("chosen_a", "chosen_b");

    // Smallest decision rings with every early-termination bit set
    $display("[%0d] scenario: smallest windows with every early-termination bit", cycle);
    run_cases("ring_a", "ring_b");
    run_cases("ring_c", "ring_d");

    // First sweep reverse set with early termination off
    $display("[%0d] scenario: first sweep reverse with early termination off", cycle);
    run_cases("reverse_off", "pair_b");

    // Verdicts of two profiles whose passes overlap, one per slot
    $display("[%0d] scenario: overlapping verdicts of T=1024 with CRC-32 and T=400", cycle);
    overlap_cycles = 0;
    run_cases("wide_a", "wide_b");
    $display("[%0d] both slots in a CRC pass for %0d cycles", cycle, overlap_cycles);
    if (overlap_cycles == 0) begin
      $error("the verdicts of the two slots never overlapped");
      errors++;
    end

    // Stop in every cycle from the first sweep's last write to the first cycle a call
    // could follow its verdict: slot 0 at block L-2, where both CRC states run, and
    // slot 1 at block L-1, where the target is checked alone. Aborts and bus errors
    // alternate between the slots.
    foreach (verdict_stop_cases[index]) begin
      $display("[%0d] scenario: stops during the verdicts of %s", cycle, verdict_stop_cases[index]);
      load_case(0, verdict_stop_cases[index]);
      load_case(1, verdict_stop_cases[index]);
      for (int offset = 0; offset <= groups[0] + 5; offset++) begin
        automatic bit bus_error = (offset % 2) != 0;
        choose_verdict_stop(0, chain_len[0] - 2, offset, bus_error ? STOP_BUS_ERROR : STOP_ABORT);
        choose_verdict_stop(1, chain_len[1] - 1, offset, bus_error ? STOP_ABORT : STOP_BUS_ERROR);
        run_jobs(bus_error ? JOB_BUS_ERROR : JOB_ABORTED, bus_error ? JOB_ABORTED : JOB_BUS_ERROR);
      end
    end
    foreach (abort_window[slot]) abort_window[slot] = -1;
    foreach (stop_reason[slot]) stop_reason[slot] = STOP_ABORT;

    // The aborted slot takes the next job cleanly
    load_case(0, "abort_b");
    start_job(0, JOB_OK, 0);
    wait_done(0);
    wait_done(1);

    // Largest profiles: k=4, J=6, m=63, T=1024 beside k=3, w=6
    $display("[%0d] scenario: profiles at the limits", cycle);
    run_cases("limit_a", "limit_b");

    // Bus-error stop at a call boundary in the middle of a window, the other slot running
    $display("[%0d] scenario: bus-error stop with unfinished target blocks", cycle);
    stop_after_calls[0] = 30 + $urandom % 40;
    stop_reason[0] = STOP_BUS_ERROR;
    run_cases("abort_a", "abort_b", JOB_BUS_ERROR);
    stop_after_calls[0] = 0;
    stop_reason[0] = STOP_ABORT;

    // Error response on a block write, and a failed load on the other slot
    $display("[%0d] scenario: bus errors", cycle);
    error_block[0] = 1;
    load_error_transmission[1] = 4;
    run_cases("abort_a", "pair_b", JOB_BUS_ERROR, JOB_BUS_ERROR);
    error_block[0] = -1;
    load_error_transmission[1] = -1;

    // Reset in mid-traffic, then dispatch in the first cycle after it
    $display("[%0d] scenario: reset under traffic", cycle);
    load_case(0, "pair_a");
    load_case(1, "pair_b");
    fork
      start_job(0, JOB_OK, 0);
      start_job(1, JOB_OK, 0);
    join
    while (calls_seen[0] < 40) @(posedge clk);
    reset_core();
    load_case(0, "abort_b");
    fork
      start_job(0, JOB_OK, 0, 1'b1);
      start_job(1, JOB_OK, 0);
    join
    wait_done(0);
    wait_done(1);

    repeat (20) @(posedge clk);
    report_verdicts();
    if (busy !== 1'b0) begin
      $error("core still busy after every job completed");
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL: core test, %0d errors", errors);
    $display("PASS: core test, %0d cycles", cycle);
    $finish;
  endtask

endmodule
