// Threshold engine testbench

`include "hnl_tb_check.svh"

module tb;

  import hnl_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int DRAIN_CYCLES = 40;
  localparam int WATCHDOG_FACTOR = 20;
  localparam int WATCHDOG_SLACK = 4000;
  localparam int MAX_REPORTS = 8;
  localparam int LANE_IN_BITS = 14;
  localparam int LANE_OUT_BITS = 9;
  localparam int NUM_TAP_FIELDS = K_MAX * J_MAX;
  localparam int NUM_CALL_FIELDS = 13;
  localparam int PERCENT = 100;

  // Definite-mode timing of a default call: latency from the last input beat to the
  // last output beat, and the cycles a call back to back
  localparam string LATENCY_CASE = "default_single";
  localparam int LATENCY_CYCLES = 11;
  localparam string RATE_CASE = "b2b_default";
  localparam int RATE_CYCLES = 27;

  typedef logic [LANES*LANE_IN_BITS-1:0] in_bits_t;
  typedef logic [PAR_STEPS_PER_WORD*LLR_W-1:0] par_bits_t;
  typedef logic [LANES*LANE_OUT_BITS-1:0] out_bits_t;

  typedef struct packed {
    logic slot;
    hnl_comp_e comp;
    logic last;
    logic [LANES-1:0] feedback_changed;
    out_bits_t lanes;
  } expect_t;

  // Design under test
  logic clk;
  logic rst_n;
  logic call_valid;
  logic call_ready;
  hnl_eng_call_t call;
  logic in_valid;
  logic in_ready;
  hnl_eng_in_t in_beat;
  logic par_valid;
  logic par_ready;
  hnl_eng_par_t par_beat;
  logic out_valid;
  hnl_eng_out_t out_beat;
  logic idle;

  hnl_engine u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_call_valid(call_valid),
      .o_call_ready(call_ready),
      .i_call      (call),
      .i_in_valid  (in_valid),
      .o_in_ready  (in_ready),
      .i_in        (in_beat),
      .i_par_valid (par_valid),
      .o_par_ready (par_ready),
      .i_par       (par_beat),
      .o_out_valid (out_valid),
      .o_out       (out_beat),
      .o_idle      (idle)
  );

  // Watch the code memory: the two row rings, their write pointers and read selects
  localparam int MEMBER_RING_BITS = hnl_engine_pkg::HIST_ROWS * hnl_engine_pkg::MEMBER_ROW_BITS;
  localparam int CHECK_RING_BITS = hnl_engine_pkg::HIST_ROWS * hnl_engine_pkg::CHECK_ROW_BITS;
  localparam int POINTER_BITS = 2 * hnl_engine_pkg::HIST_ROWS;
  localparam int SELECT_BITS = 2 * hnl_engine_pkg::SEL_COPIES * hnl_engine_pkg::NUM_TAPS * $bits(
      hnl_engine_pkg::hnl_eng_window_sel_t
  ) + hnl_engine_pkg::HIST_ROWS;

  typedef logic [MEMBER_RING_BITS+CHECK_RING_BITS+POINTER_BITS+SELECT_BITS-1:0] code_memory_t;

  code_memory_t code_memory;
  code_memory_t code_memory_last;
  longint code_memory_toggles;
  longint code_memory_rows;

  assign code_memory = {
    u_dut.u_syndrome.u_ring.slots_r,
    u_dut.u_message.u_ring.slots_r,
    u_dut.u_syndrome.u_ring.write_slot_r,
    u_dut.u_message.u_ring.write_slot_r,
    u_dut.u_member.member_sels_r,
    u_dut.u_member.vote_sel_r,
    u_dut.u_check.check_sels_r
  };

  // Case contents
  string case_name;
  string case_mode;
  int in_stall;
  int par_stall;
  int call_gap;
  int measure;
  hnl_eng_call_t calls[$];
  int ideal_cycles[$];
  int rate_cycles[$];
  hnl_eng_in_t in_beats[$];
  hnl_eng_par_t par_beats[$];
  bit par_zero_weight[$];
  expect_t expected[$];
  longint last_out_cycle[$];
  longint last_in_cycle[$];

  // Progress
  bit running;
  int calls_sent;
  int calls_done;
  int in_sent;
  int par_sent;
  int out_seen;
  int case_failures;
  int reports;
  longint cycle;
  int cases_passed;
  int cases_failed;
  bit check_timing;
  bit latency_checked;
  bit rate_checked;

  // Feedback events seen at the ports, for the cover points
  logic feedback_decision_beat;
  logic feedback_zero_weight_word;

  hnl_engine_fb_cover u_fb_cover (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_call_valid        (call_valid),
      .i_call_ready        (call_ready),
      .i_call_feedback     (call.feedback),
      .i_decision_changed  (feedback_decision_beat),
      .i_zero_weight_parity(feedback_zero_weight_word)
  );

  // Stall generators, identical in every simulator
  logic [31:0] call_rng;
  logic [31:0] in_rng;
  logic [31:0] par_rng;

  function automatic logic [31:0] xorshift(logic [31:0] state);
    logic [31:0] next;
    next = state ^ (state << 13);
    next = next ^ (next >> 17);
    next = next ^ (next << 5);
    return next;
  endfunction

  function automatic bit chance(logic [31:0] state, int percent);
    return int'(state % PERCENT) < percent;
  endfunction

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Count code memory bits that change, and the rows written into it
  always @(posedge clk) begin
    code_memory_last <= code_memory;
    if (rst_n && running) begin
      code_memory_toggles <= code_memory_toggles + longint'($countones(
          code_memory ^ code_memory_last
      ));
      if (u_dut.u_syndrome.i_row.valid) begin
        code_memory_rows <= code_memory_rows + 1;
      end
    end
  end

  // Present calls in order
  always @(posedge clk) begin
    call_rng <= xorshift(call_rng);
    if (!running) begin
      call_valid <= 1'b0;
    end else begin
      if (call_valid && call_ready) begin
        calls_sent <= calls_sent + 1;
        call_valid <= 1'b0;
      end
      if (!(call_valid && !call_ready)) begin
        automatic int next = calls_sent + int'(call_valid && call_ready);
        automatic bit allowed = (case_mode != "single") || (calls_done == next);
        if (next < calls.size() && allowed && !chance(call_rng, call_gap)) begin
          call_valid <= 1'b1;
          call <= calls[next];
        end
      end
    end
  end

  // Present input beats with random stalls
  always @(posedge clk) begin
    in_rng <= xorshift(in_rng);
    if (!running) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        in_sent  <= in_sent + 1;
        in_valid <= 1'b0;
        if (in_beat.last) begin
          last_in_cycle.push_back(cycle);
        end
      end
      if (!(in_valid && !in_ready)) begin
        automatic int next = in_sent + int'(in_valid && in_ready);
        if (next < in_beats.size() && !chance(in_rng, in_stall)) begin
          in_valid <= 1'b1;
          in_beat  <= in_beats[next];
        end
      end
    end
  end

  // Present parity words with random stalls
  always @(posedge clk) begin
    par_rng <= xorshift(par_rng);
    if (!running) begin
      par_valid <= 1'b0;
      feedback_zero_weight_word <= 1'b0;
    end else begin
      feedback_zero_weight_word <= 1'b0;
      if (par_valid && par_ready) begin
        par_sent <= par_sent + 1;
        par_valid <= 1'b0;
        feedback_zero_weight_word <= par_zero_weight[par_sent];
      end
      if (!(par_valid && !par_ready)) begin
        automatic int next = par_sent + int'(par_valid && par_ready);
        if (next < par_beats.size() && !chance(par_rng, par_stall)) begin
          par_valid <= 1'b1;
          par_beat  <= par_beats[next];
        end
      end
    end
  end

  // Refuse transfers in reset
  always @(posedge clk) begin
    if (!rst_n && {call_valid && call_ready, in_valid && in_ready, par_valid && par_ready,
                   out_valid} !== '0) begin
      report_failure("transfer or unknown handshake while in reset");
    end
  end

  // Compare every output beat with the model
  always @(posedge clk) begin
    feedback_decision_beat <= 1'b0;
    if (rst_n && running && out_valid) begin
      if (out_seen >= expected.size()) begin
        report_failure($sformatf("output beat %0d past the last expected", out_seen));
      end else begin
        check_beat(out_seen, expected[out_seen]);
        feedback_decision_beat <= feedback_decision_seen(expected[out_seen]);
        if (expected[out_seen].last) begin
          last_out_cycle.push_back(cycle);
          calls_done <= calls_done + 1;
        end
      end
      out_seen <= out_seen + 1;
    end
  end

  // A beat holds a decision that feedback changed, and the engine gave it
  function automatic bit feedback_decision_seen(expect_t want);
    logic [LANES-1:0] want_xhat;
    for (int lane = 0; lane < LANES; lane++) begin
      want_xhat[lane] = want.lanes[lane*LANE_OUT_BITS+EXT_W];
    end
    return want.feedback_changed != '0 && ((out_beat.xhat ^ want_xhat) & want.feedback_changed) == '0;
  endfunction

  task automatic report_failure(string message);
    case_failures++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $error("%s: %s", case_name, message);
    end
  endtask

  task automatic check_beat(int index, expect_t want);
    logic signed [EXT_W-1:0] want_ext;
    logic want_xhat;
    logic want_written;
    logic signed [EXT_W-1:0] got_ext;
    logic got_xhat;
    logic got_written;
    if (out_beat.slot !== want.slot || out_beat.comp !== want.comp
        || out_beat.last !== want.last) begin
      report_failure($sformatf(
                     "beat %0d tag slot %0d comp %0d last %0d, expected %0d %0d %0d",
                     index,
                     out_beat.slot,
                     out_beat.comp,
                     out_beat.last,
                     want.slot,
                     want.comp,
                     want.last
                     ));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      {want_written, want_xhat, want_ext} = want.lanes[lane*LANE_OUT_BITS+:LANE_OUT_BITS];
      got_ext = out_beat.ext[lane];
      got_xhat = out_beat.xhat[lane];
      got_written = out_beat.written[lane];
      if (got_ext !== want_ext || got_xhat !== want_xhat || got_written !== want_written) begin
        report_failure($sformatf(
                       "beat %0d lane %0d ext %0d xhat %0b written %0b, expected %0d %0b %0b",
                       index,
                       lane,
                       got_ext,
                       got_xhat,
                       got_written,
                       want_ext,
                       want_xhat,
                       want_written
                       ));
      end
    end
  endtask

  // Read one case file
  task automatic load_case(string path);
    int fd;
    int code;
    int count;
    string tag;
    int fields[NUM_CALL_FIELDS];
    int erased;
    int changed;
    int taps[NUM_TAP_FIELDS];
    in_bits_t in_bits;
    par_bits_t par_bits;
    out_bits_t out_bits;
    hnl_eng_call_t record;
    int beats;
    int words;
    calls.delete();
    ideal_cycles.delete();
    rate_cycles.delete();
    in_beats.delete();
    par_beats.delete();
    par_zero_weight.delete();
    expected.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    code = $fscanf(
        fd,
        "%s %s %s %d %d %d %d %d",
        tag,
        case_name,
        case_mode,
        in_stall,
        par_stall,
        call_gap,
        measure,
        count
    );
    if (code != 8 || tag != "case") begin
      $fatal(1, "%s: bad header", path);
    end
    for (int index = 0; index < count; index++) begin
      code = $fscanf(fd, "%s", tag);
      for (int field = 0; field < NUM_CALL_FIELDS; field++) begin
        code += $fscanf(fd, "%d", fields[field]);
      end
      for (int tap = 0; tap < NUM_TAP_FIELDS; tap++) begin
        code += $fscanf(fd, "%d", taps[tap]);
      end
      if (code != 1 + NUM_CALL_FIELDS + NUM_TAP_FIELDS || tag != "C") begin
        $fatal(1, "%s: bad call record %0d", path, index);
      end
      record = '0;
      record.slot = fields[0][0];
      record.comp = hnl_comp_e'(fields[1][0]);
      record.k = K_W'(fields[2]);
      record.m = M_W'(fields[3]);
      record.j = J_W'(fields[4]);
      record.offset = OFFSET_W'(fields[5]);
      record.scale = SCALE_W'(fields[6]);
      record.t_len = T_W'(fields[7]);
      record.steps = STEP_W'(fields[8]);
      record.n_par = STEP_W'(fields[9]);
      record.feedback = fields[12][0];
      for (int stream = 0; stream < K_MAX; stream++) begin
        for (int position = 0; position < J_MAX; position++) begin
          record.taps[stream][position] = TAP_W'(taps[stream*J_MAX+position]);
        end
      end
      calls.push_back(record);
      ideal_cycles.push_back(fields[10]);
      rate_cycles.push_back(fields[11]);
      beats = fields[7] / LANES;
      words = (fields[9] + PAR_STEPS_PER_WORD - 1) / PAR_STEPS_PER_WORD;
      for (int beat = 0; beat < beats; beat++) begin
        hnl_eng_in_t in_record;
        code = $fscanf(fd, "%s %h", tag, in_bits);
        if (code != 2 || tag != "I") begin
          $fatal(1, "%s: bad input beat %0d of call %0d", path, beat, index);
        end
        for (int lane = 0; lane < LANES; lane++) begin
          {in_record.known_zero[lane], in_record.llr[lane], in_record.apriori[lane]} =
              in_bits[lane*LANE_IN_BITS+:LANE_IN_BITS];
        end
        in_record.last = (beat == beats - 1);
        in_beats.push_back(in_record);
      end
      for (int word = 0; word < words; word++) begin
        hnl_eng_par_t par_record;
        code = $fscanf(fd, "%s %h %d", tag, par_bits, erased);
        if (code != 3 || tag != "P") begin
          $fatal(1, "%s: bad parity word %0d of call %0d", path, word, index);
        end
        par_record.llr  = par_bits;
        par_record.last = (word == words - 1);
        par_beats.push_back(par_record);
        par_zero_weight.push_back(record.feedback && erased != 0);
      end
      for (int beat = 0; beat < beats; beat++) begin
        expect_t want;
        code = $fscanf(fd, "%s %h %h", tag, out_bits, changed);
        if (code != 3 || tag != "E") begin
          $fatal(1, "%s: bad expected beat %0d of call %0d", path, beat, index);
        end
        want.slot = record.slot;
        want.comp = record.comp;
        want.last = (beat == beats - 1);
        want.lanes = out_bits;
        want.feedback_changed = LANES'(changed);
        expected.push_back(want);
      end
    end
    $fclose(fd);
  endtask

  // Print the latency range of a case's calls, and check it against the specified figure
  task automatic report_latency();
    longint shortest;
    longint longest;
    longint latency;
    shortest = 0;
    longest  = 0;
    foreach (last_out_cycle[index]) begin
      latency = last_out_cycle[index] - last_in_cycle[index];
      if (index == 0 || latency < shortest) shortest = latency;
      if (index == 0 || latency > longest) longest = latency;
    end
    $display("engine: case %s last input beat to last output beat %0d to %0d cycles", case_name,
             shortest, longest);
    if (check_timing && case_name == LATENCY_CASE) begin
      latency_checked = 1'b1;
      if (shortest != LATENCY_CYCLES || longest != LATENCY_CYCLES || feedback_calls() != 0) begin
        report_failure(
            $sformatf(
            "definite latency %0d to %0d cycles, specified %0d", shortest, longest, LATENCY_CYCLES
            ));
      end
    end
  endtask

  // Compare the cycles between the first and last call ends with the ideal
  task automatic report_busy();
    longint row_total;
    longint rate_total;
    longint span;
    row_total  = 0;
    rate_total = 0;
    for (int index = 1; index < calls.size(); index++) begin
      row_total += longint'(ideal_cycles[index]);
      rate_total += longint'(rate_cycles[index]);
    end
    span = last_out_cycle[calls.size()-1] - last_out_cycle[0];
    $display(
        "engine: case %s busy fraction %0.3f against ceil(N/8), %0.3f against 16/k steps a cycle",
        case_name, real'(row_total) / real'(span), real'(rate_total) / real'(span));
    $display("engine: case %s %0d cycles for %0d calls, ceil(N/8) sum %0d, %0.1f cycles a call",
             case_name, span, calls.size() - 1, row_total, real'(span) / real'(calls.size() - 1));
    if (check_timing && case_name == RATE_CASE) begin
      rate_checked = 1'b1;
      if (span != longint'(RATE_CYCLES) * longint'(calls.size() - 1) || feedback_calls() != 0) begin
        report_failure($sformatf(
                       "definite calls back to back %0.1f cycles a call, specified %0d",
                       real'(span) / real'(calls.size() - 1),
                       RATE_CYCLES
                       ));
      end
    end
  endtask

  // Print the code memory bits that changed per row
  task automatic report_code_memory(longint toggles_before, longint rows_before);
    longint toggles;
    longint rows;
    toggles = code_memory_toggles - toggles_before;
    rows = code_memory_rows - rows_before;
    if (rows != 0) begin
      $display("engine: case %s code memory %0.1f bit changes a row over %0d rows", case_name,
               real'(toggles) / real'(rows), rows);
    end
  endtask

  function automatic int feedback_calls();
    int count;
    count = 0;
    foreach (calls[index]) count += int'(calls[index].feedback);
    return count;
  endfunction

  // Run one case to completion or time-out
  task automatic run_case(string path, int seed);
    longint limit;
    longint start;
    longint ideal_total;
    longint toggles_before;
    longint rows_before;
    load_case(path);
    toggles_before = code_memory_toggles;
    rows_before = code_memory_rows;
    $display("engine: case %s, %0d calls (%0d in feedback mode), %0d beats, %s, stalls %0d/%0d %%",
             case_name, calls.size(), feedback_calls(), expected.size(), case_mode, in_stall,
             par_stall);
    ideal_total = 0;
    foreach (ideal_cycles[index]) ideal_total += longint'(ideal_cycles[index]);
    limit = longint'(WATCHDOG_FACTOR) * (ideal_total + longint'(in_beats.size())
        + longint'(par_beats.size()))
        + longint'(WATCHDOG_SLACK);

    // Reset between cases
    running = 1'b0;
    rst_n = 1'b0;
    calls_sent = 0;
    calls_done = 0;
    in_sent = 0;
    par_sent = 0;
    out_seen = 0;
    case_failures = 0;
    reports = 0;
    last_out_cycle.delete();
    last_in_cycle.delete();
    call_rng = 32'h9E37_79B9 ^ 32'(seed);
    in_rng   = 32'h85EB_CA6B ^ 32'(seed);
    par_rng  = 32'hC2B2_AE35 ^ 32'(seed);
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    running <= 1'b1;

    // Reset in mid-call once, then run every call again from the start
    if (case_mode == "reset") begin
      start = cycle;
      while (out_seen < expected.size() / 2 && cycle - start < limit) begin
        @(posedge clk);
      end
      $display("engine: case %s reset after %0d output beats", case_name, out_seen);
      rst_n   <= 1'b0;
      running <= 1'b0;
      repeat (2) @(posedge clk);
      calls_sent = 0;
      calls_done = 0;
      in_sent = 0;
      par_sent = 0;
      out_seen = 0;
      last_out_cycle.delete();
      last_in_cycle.delete();

      // Offer the first call, beat and word while still in reset
      running <= 1'b1;
      repeat (RESET_CYCLES) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      if (calls_sent != 0 || (call_valid && call_ready) !== 1'b1) begin
        report_failure("call not taken in the first cycle after reset");
      end
    end

    // Wait for the last output beat
    start = cycle;
    while (calls_done < calls.size() && cycle - start < limit) begin
      @(posedge clk);
    end
    if (calls_done < calls.size()) begin
      report_failure(
          $sformatf(
          "watchdog: %0d of %0d calls done after %0d cycles", calls_done, calls.size(), limit));
    end
    repeat (DRAIN_CYCLES) @(posedge clk);
    if (out_seen != expected.size()) begin
      report_failure($sformatf("%0d output beats, expected %0d", out_seen, expected.size()));
    end
    if (idle !== 1'b1) begin
      report_failure("engine not idle after its last call");
    end

    // Report the latency of single calls from the last input beat to the last output beat
    if (case_mode == "single" && last_out_cycle.size() == calls.size()) begin
      report_latency();
    end

    // Report the busy fraction of back-to-back calls
    if (measure != 0 && last_out_cycle.size() == calls.size() && calls.size() > 1) begin
      report_busy();
    end
    report_code_memory(toggles_before, rows_before);
    running <= 1'b0;
    @(posedge clk);
    if (case_failures == 0) begin
      cases_passed++;
      $display("engine: case %s passed", case_name);
    end else begin
      cases_failed++;
      $display("engine: case %s FAILED with %0d mismatches", case_name, case_failures);
    end
  endtask

  // Run every listed case
  initial begin
    string list;
    string path;
    int fd;
    int seed;
    rst_n = 1'b0;
    running = 1'b0;
    feedback_decision_beat = 1'b0;
    feedback_zero_weight_word = 1'b0;
    cycle = 0;
    code_memory_toggles = 0;
    code_memory_rows = 0;
    cases_passed = 0;
    cases_failed = 0;
    check_timing = $test$plusargs("check_timing");
    latency_checked = 1'b0;
    rate_checked = 1'b0;
    if (!$value$plusargs("cases=%s", list)) begin
      list = "build/engine/cases.txt";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    fd = $fopen(list, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", list);
    end
    while ($fscanf(
        fd, "%s", path
    ) == 1) begin
      run_case(path, seed);
    end
    $fclose(fd);
    if (cases_passed + cases_failed == 0) begin
      $fatal(1, "no engine case ran");
    end
    if (code_memory_rows == 0) begin
      $fatal(1, "no row entered the code memory");
    end
    $display("engine: code memory %0.1f bit changes a row over %0d rows of every case",
             real'(code_memory_toggles) / real'(code_memory_rows), code_memory_rows);
    $display("engine: %0d passed, %0d failed", cases_passed, cases_failed);

    // Fail a run that was to check the timing but never reached the two cases
    if (check_timing && !(latency_checked && rate_checked)) begin
      $fatal(1, "definite timing not checked: %s %s, %s %s", LATENCY_CASE,
             latency_checked ? "checked" : "missing", RATE_CASE,
             rate_checked ? "checked" : "missing");
    end
    if (check_timing) begin
      $display(
          "engine: definite timing checked, %0d cycles of latency (%s), %0d cycles a call back to back (%s)",
          LATENCY_CYCLES, LATENCY_CASE, RATE_CYCLES, RATE_CASE);
    end
    if (cases_failed != 0) begin
      $fatal(1, "engine test failed");
    end
    $finish;
  end

endmodule
