// Encoder testbench

`include "hnl_tb_check.svh"

module enc_tb;
  import hnl_pkg::*;

  localparam int MEM_BYTES = 1 << 14;
  localparam int MAX_COLUMNS = 128;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int STEADY_SKIP = 8;
  localparam int NONE = -1;

  // Clock and reset
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic dispatch_valid;
  hnl_job_t dispatch_job;
  logic enc_free;
  hnl_stop_e stop;
  logic done_valid;
  logic done_ready;
  hnl_job_result_t done_result;
  logic copy_req_valid;
  hnl_copy_req_t copy_req;
  logic copy_req_ready;
  logic copy_head_valid;
  hnl_copy_head_t copy_head;
  logic copy_perm_valid;
  hnl_copy_perm_t copy_perm;
  logic rd_req_valid;
  hnl_dma_req_t rd_req;
  logic rd_req_ready;
  logic rd_data_valid;
  hnl_dma_rdata_t rd_data;
  logic rd_data_ready;
  logic wr_req_valid;
  hnl_dma_wreq_t wr_req;
  logic wr_req_ready;
  logic wr_data_valid;
  hnl_dma_wdata_t wr_data;
  logic wr_data_ready;
  logic wr_resp_valid;
  hnl_dma_wresp_t wr_resp;

  hnl_encoder u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_dispatch_valid (dispatch_valid),
      .i_dispatch_job   (dispatch_job),
      .o_free           (enc_free),
      .i_stop           (stop),
      .o_done_valid     (done_valid),
      .i_done_ready     (done_ready),
      .o_done_result    (done_result),
      .o_copy_req_valid (copy_req_valid),
      .o_copy_req       (copy_req),
      .i_copy_req_ready (copy_req_ready),
      .i_copy_head_valid(copy_head_valid),
      .i_copy_head      (copy_head),
      .i_copy_perm_valid(copy_perm_valid),
      .i_copy_perm      (copy_perm),
      .o_rd_req_valid   (rd_req_valid),
      .o_rd_req         (rd_req),
      .i_rd_req_ready   (rd_req_ready),
      .i_rd_data_valid  (rd_data_valid),
      .i_rd_data        (rd_data),
      .o_rd_data_ready  (rd_data_ready),
      .o_wr_req_valid   (wr_req_valid),
      .o_wr_req         (wr_req),
      .i_wr_req_ready   (wr_req_ready),
      .o_wr_data_valid  (wr_data_valid),
      .o_wr_data        (wr_data),
      .i_wr_data_ready  (wr_data_ready),
      .i_wr_resp_valid  (wr_resp_valid),
      .i_wr_resp        (wr_resp)
  );

  // Case data
  longint field[string];
  logic [7:0] tap_mem[K_MAX*J_MAX];
  logic [PERM_W-1:0] perm_mem[T_MAX];
  logic [7:0] in_mem[MEM_BYTES];
  logic [7:0] exp_mem[MEM_BYTES];
  logic [7:0] out_mem[MEM_BYTES];
  int out_writes[MEM_BYTES];
  int column_start[MAX_COLUMNS+1];

  // Case figures
  string name;
  int chain_len;
  int t_len;
  int groups;
  int columns;
  int stream_bytes;
  int latency;
  int stall;
  int read_error_block;
  int write_error_request;
  longint in_base;
  longint in_limit;
  longint out_base;
  longint out_limit;
  logic [JOB_ID_W-1:0] job_id;
  bit job_active;

  // Counters and results
  int errors;
  int cases_run;
  int read_requests;
  int write_requests;
  int ok_bytes_end;
  bit write_failed;
  bit request_seen;
  longint request_cycle[MAX_COLUMNS];

  // Read client model
  typedef struct {
    int offset;
    int bytes;
    longint due;
    int index;
  } read_req_t;

  read_req_t read_queue[$];
  int read_beat;
  bit read_hold;

  // Write client model
  typedef struct {
    int offset;
    int bytes;
    int beat;
    int index;
  } write_req_t;

  typedef struct {
    longint due;
    bit error;
  } write_resp_t;

  write_req_t  write_queue[$];
  write_resp_t resp_queue [$];

  function automatic void fail(string message);
    errors++;
    $display("enc_tb: ERROR %s", message);
    if ($test$plusargs("first_failure")) $fatal(1, "enc_tb: stopped at the first failure");
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int value(string key);
    if (!field.exists(key)) $fatal(1, "enc_tb: case has no field %s", key);
    return int'(field[key]);
  endfunction

  // Read the case fields, tables and memories
  task automatic load_case(string dir);
    int fd;
    int code;
    string key;
    longint number;
    field.delete();
    fd = $fopen({dir, "/case.txt"}, "r");
    if (fd == 0) $fatal(1, "enc_tb: cannot open %s/case.txt", dir);
    forever begin
      code = $fscanf(fd, "%s %h\n", key, number);
      if (code != 2) $fatal(1, "enc_tb: unparsed line in %s/case.txt", dir);
      if (key == "end") break;
      field[key] = number;
    end
    $fclose(fd);
    for (int i = 0; i < MEM_BYTES; i++) begin
      in_mem[i] = 8'h00;
      exp_mem[i] = 8'h00;
      out_mem[i] = 8'h00;
      out_writes[i] = 0;
    end
    chain_len = value("chain_len");
    t_len = value("t_len");
    groups = value("groups");
    columns = chain_len + value("msc");
    stream_bytes = value("stream_bytes");
    if ((stream_bytes > MEM_BYTES) || (value("in_bytes") > MEM_BYTES)) begin
      $fatal(1, "enc_tb: case is larger than the %0d byte memories", MEM_BYTES);
    end
    if (columns > MAX_COLUMNS) begin
      $fatal(1, "enc_tb: case has %0d columns, the testbench keeps %0d", columns, MAX_COLUMNS);
    end
    $readmemh({dir, "/taps.hex"}, tap_mem);
    $readmemh({dir, "/perm.hex"}, perm_mem, 0, t_len - 1);
    $readmemh({dir, "/input.hex"}, in_mem, 0, value("in_bytes") - 1);
    $readmemh({dir, "/expected.hex"}, exp_mem, 0, stream_bytes - 1);

    // Bit position where each transmission starts
    column_start[0] = 0;
    for (int t = 0; t < columns; t++) begin
      column_start[t+1] = column_start[t] + value("kept0") + value("kept1") +
          ((t < chain_len) ? t_len : 0);
    end
  endtask

  function automatic hnl_copy_head_t make_head();
    hnl_copy_head_t head;
    head = '0;
    head.empty = value("empty") != 0;
    head.profile.fields.k = K_W'(value("k"));
    head.profile.fields.m = M_W'(value("m"));
    head.profile.fields.j = J_W'(value("j"));
    for (int i = 0; i < K_MAX; i++) begin
      for (int t = 0; t < J_MAX; t++) begin
        head.profile.fields.taps[i][t] = TAP_W'(tap_mem[i*J_MAX+t]);
      end
    end
    head.profile.fields.msc = MSC_W'(value("msc"));
    head.profile.fields.w = WIN_W'(value("w"));
    head.profile.fields.t_len = T_W'(t_len);
    head.profile.fields.iv = IV_W'(value("iv"));
    head.profile.fields.ih = IH_W'(value("ih"));
    head.profile.fields.min_sweeps = IH_W'(value("min_sweeps"));
    head.profile.fields.offset = OFFSET_W'(value("offset"));
    head.profile.fields.scale = SCALE_W'(value("scale"));
    head.profile.fields.punct_period = PUNCT_PERIOD_W'(value("punct_period"));
    head.profile.fields.punct_mask[0] = 32'(field["mask0"]);
    head.profile.fields.punct_mask[1] = 32'(field["mask1"]);
    head.profile.fields.crc_sel = hnl_crc_sel_e'(value("crc_sel"));
    head.profile.fields.crc_poly = 32'(field["crc_poly"]);
    head.profile.fields.crc_init = 32'(field["crc_init"]);
    head.profile.derived.steps = STEP_W'(value("steps"));
    head.profile.derived.n_par = STEP_W'(value("n_par"));
    head.profile.derived.groups = GROUP_W'(groups);
    for (int s = 0; s <= SUBBLOCKS_MAX; s++) begin
      head.profile.derived.sub_start[s] = GROUP_W'(value($sformatf("sub%0d", s)));
    end
    head.profile.derived.buf_rows = (GROUP_W + 1)'(value("buf_rows"));
    head.profile.derived.crc_len = 6'(value("crc_len"));
    head.profile.derived.payload_bits = T_W'(value("payload_bits"));
    head.profile.derived.kept[0] = STEP_W'(value("kept0"));
    head.profile.derived.kept[1] = STEP_W'(value("kept1"));
    head.profile.derived.par_words = 6'(value("par_words"));
    return head;
  endfunction

  function automatic hnl_job_t make_job();
    hnl_job_t job;
    job = '0;
    job.job_id = JOB_ID_W'(value("job_id"));
    job.queue = QUEUE_W'(value("job_id"));
    job.ring_idx = RING_IDX_W'(3 * value("job_id"));
    job.op = OP_ENCODE;
    job.profile = PROFILE_IDX_W'(value("profile_index"));
    job.chain_len = CHAIN_W'(chain_len);
    job.tag = 32'hE0C0_0000 | 32'(value("job_id"));
    job.in_addr = AXI_ADDR_W'(field["in_addr"]);
    job.out_addr = AXI_ADDR_W'(field["out_addr"]);
    job.status_addr = AXI_ADDR_W'(64'h3_0000_0000);
    job.in_len = 32'(value("in_len"));
    job.out_len = 32'(value("out_len"));
    return job;
  endfunction

  // Profile store: take the copy request, then send the head and the permutation
  task automatic serve_copy();
    hnl_copy_head_t head;
    head = make_head();
    do @(negedge clk); while (!copy_req_valid);
    repeat ($urandom_range(3)) @(negedge clk);
    if (`HNL_DIFFERS(copy_req.profile, PROFILE_IDX_W'(value("profile_index")))) begin
      fail($sformatf("copy of profile %0d, job names %0d", copy_req.profile, value("profile_index")
           ));
    end
    copy_req_ready = 1'b1;
    @(negedge clk);
    copy_req_ready = 1'b0;
    repeat (1 + $urandom_range(2)) @(negedge clk);
    copy_head = head;
    copy_head_valid = 1'b1;
    @(negedge clk);
    copy_head_valid = 1'b0;
    if (!head.empty) begin
      for (int g = 0; g < groups; g++) begin
        repeat ($urandom_range(1)) @(negedge clk);
        copy_perm.group = GROUP_W'(g);
        copy_perm.last  = g == groups - 1;
        for (int lane = 0; lane < LANES; lane++) begin
          copy_perm.entries[lane] = perm_mem[g*LANES+lane];
        end
        copy_perm_valid = 1'b1;
        @(negedge clk);
        copy_perm_valid = 1'b0;
      end
    end
  endtask

  // Read client: requests queue up, beats come back in order after the latency
  task automatic read_client_cycle();
    rd_req_ready = !chance(stall);
    if (rd_req_valid && rd_req_ready) begin
      longint addr;
      addr = longint'(rd_req.addr);
      if (!job_active) fail("read request outside a job");
      if (`HNL_DIFFERS(rd_req.job_id, job_id)) fail("read request with a wrong job id");
      if ($isunknown({rd_req.addr, rd_req.bytes}) || (addr < in_base)
          || (addr + longint'(rd_req.bytes) > in_limit)) begin
        fail($sformatf("read of %0d bytes at %h outside the input", rd_req.bytes, rd_req.addr));
      end else begin
        read_queue.push_back('{offset: int'(addr - in_base), bytes: int'(rd_req.bytes),
                             due: cycle + longint'(latency), index: read_requests});
      end
      read_requests++;
    end

    if (!read_hold) begin
      rd_data_valid = 1'b0;
      if ((read_queue.size() != 0) && (read_queue[0].due <= cycle) && !chance(stall)) begin
        read_req_t head;
        int count;
        head  = read_queue[0];
        count = head.bytes - BEAT_BYTES * read_beat;
        if (count > BEAT_BYTES) count = BEAT_BYTES;
        rd_data.data = {8{$urandom()}};
        for (int i = 0; i < count; i++) begin
          rd_data.data[8*i+:8] = in_mem[head.offset+BEAT_BYTES*read_beat+i];
        end
        rd_data.bytes = BEAT_BYTE_W'(count);
        rd_data.last  = head.bytes <= BEAT_BYTES * (read_beat + 1);
        rd_data.error = head.index == read_error_block;
        if (rd_data.error) rd_data.data = {32{8'hEE}};
        rd_data_valid = 1'b1;
      end
    end
    read_hold = rd_data_valid && !rd_data_ready;
    if (rd_data_valid && rd_data_ready) begin
      read_beat++;
      if (rd_data.last) begin
        void'(read_queue.pop_front());
        read_beat = 0;
      end
    end
  endtask

  // Write client: requests, then their beats, then one response each in order
  task automatic write_client_cycle();
    // Time each request from its first cycle, before the random ready delays it
    if (wr_req_valid && !request_seen && (write_requests < MAX_COLUMNS)) begin
      request_cycle[write_requests] = cycle;
    end
    request_seen = wr_req_valid;
    wr_req_ready = !chance(stall);
    if (wr_req_valid && wr_req_ready) begin
      longint addr;
      addr = longint'(wr_req.addr);
      request_seen = 1'b0;
      if (!job_active) fail("write request outside a job");
      if (`HNL_DIFFERS(wr_req.job_id, job_id)) fail("write request with a wrong job id");
      if (`HNL_DIFFERS(wr_req.buffer, WBUF_OUTPUT)) begin
        fail("write request to a buffer other than the output");
      end
      if ($isunknown({wr_req.addr, wr_req.bytes}) || (addr < out_base)
          || (addr + longint'(wr_req.bytes) > out_limit) || (wr_req.bytes == 0)) begin
        fail($sformatf("write of %0d bytes at %h outside the output", wr_req.bytes, wr_req.addr));
      end
      write_queue.push_back('{offset: int'(addr - out_base), bytes: int'(wr_req.bytes), beat: 0,
                            index: write_requests});
      write_requests++;
    end

    wr_data_ready = (write_queue.size() != 0) && !chance(stall);
    if (wr_data_valid && wr_data_ready) begin
      write_req_t head;
      int count;
      bit last;
      head  = write_queue[0];
      count = head.bytes - BEAT_BYTES * head.beat;
      if (count > BEAT_BYTES) count = BEAT_BYTES;
      last = head.bytes <= BEAT_BYTES * (head.beat + 1);
      if (`HNL_DIFFERS(wr_data.last, last)) begin
        fail($sformatf(
             "write beat %0d of request %0d has last=%0d", head.beat, head.index, wr_data.last));
      end
      if (head.index != write_error_request) begin
        for (int i = 0; i < count; i++) begin
          int offset;
          offset = head.offset + BEAT_BYTES * head.beat + i;
          if ((offset >= 0) && (offset < MEM_BYTES)) begin
            out_mem[offset] = wr_data.data[8*i+:8];
            out_writes[offset]++;
          end
        end
      end
      write_queue[0].beat++;
      if (last) begin
        void'(write_queue.pop_front());
        resp_queue.push_back('{due: cycle + longint'(latency),
                             error: head.index == write_error_request});
        if ((write_error_request == NONE) || (head.index < write_error_request)) begin
          ok_bytes_end = head.offset + head.bytes;
        end else begin
          write_failed = 1'b1;
        end
      end
    end

    wr_resp_valid = 1'b0;
    if ((resp_queue.size() != 0) && (resp_queue[0].due <= cycle)) begin
      wr_resp.error = resp_queue[0].error;
      wr_resp.out_of_bounds = 1'b0;
      wr_resp_valid = 1'b1;
      void'(resp_queue.pop_front());
    end
  endtask

  // Drive both memory clients at the falling edge, away from the DUT's edge
  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        rd_req_ready = 1'b0;
        rd_data_valid = 1'b0;
        rd_data = '0;
        read_queue.delete();
        read_beat = 0;
        read_hold = 1'b0;
        wr_req_ready = 1'b0;
        wr_data_ready = 1'b0;
        request_seen = 1'b0;
        wr_resp_valid = 1'b0;
        wr_resp = '0;
        write_queue.delete();
        resp_queue.delete();
      end else begin
        read_client_cycle();
        write_client_cycle();
      end
    end
  end

  // Check a stream that ended early: a prefix of whole transmissions
  task automatic check_stopped(int blocks);
    int written_end;
    int stop_column;
    int full_bytes;
    int partial_bits;
    int expected_blocks;
    written_end = 0;
    for (int i = 0; i < MEM_BYTES; i++) begin
      if (out_writes[i] != 0) written_end = i + 1;
      if (out_writes[i] > 1) fail($sformatf("output byte %0d written %0d times", i, out_writes[i]));
    end
    stop_column = NONE;
    for (int c = 0; c <= columns; c++) begin
      if ((column_start[c] + 7) / 8 == written_end) stop_column = c;
    end
    if (stop_column == NONE) begin
      fail($sformatf("stream stops at byte %0d, off every transmission boundary", written_end));
      return;
    end
    full_bytes   = column_start[stop_column] / 8;
    partial_bits = column_start[stop_column] % 8;
    for (int i = 0; i < written_end; i++) begin
      if ((out_writes[i] == 0) && !write_failed)
        fail($sformatf("output byte %0d never written", i));
      if ((out_writes[i] !== 0) && (i < full_bytes) && (out_mem[i] !== exp_mem[i])) begin
        fail($sformatf("output byte %0d is %h, model %h", i, out_mem[i], exp_mem[i]));
      end
      if ((out_writes[i] != 0) && (i == full_bytes)
          && `HNL_DIFFERS(out_mem[i], (exp_mem[i] & 8'((1 << partial_bits) - 1)))) begin
        fail($sformatf(
             "closing byte %0d is %h, model %h over %0d bits",
             i,
             out_mem[i],
             exp_mem[i],
             partial_bits
             ));
      end
    end
    if (write_error_request != NONE) begin
      expected_blocks = 0;
      for (int t = 0; t < chain_len; t++) begin
        if (column_start[t+1] <= 8 * ok_bytes_end) expected_blocks = t + 1;
      end
    end else begin
      expected_blocks = (stop_column < chain_len) ? stop_column : chain_len;
    end
    if (blocks != expected_blocks) begin
      fail($sformatf("%0d blocks reported, %0d written", blocks, expected_blocks));
    end
    if ((read_error_block != NONE) && (stop_column > read_error_block)) begin
      fail($sformatf(
           "column %0d sent after the read error in block %0d", stop_column, read_error_block));
    end
    $display("enc_tb:   stopped after %0d of %0d transmissions, %0d blocks", stop_column, columns,
             blocks);
  endtask

  // Compare a whole stream with the model
  task automatic check_stream(int blocks);
    int mismatches;
    mismatches = 0;
    for (int i = 0; i < MEM_BYTES; i++) begin
      if ((i < stream_bytes) && (out_writes[i] != 1)) begin
        fail($sformatf("output byte %0d written %0d times", i, out_writes[i]));
      end else if ((i >= stream_bytes) && (out_writes[i] != 0)) begin
        fail($sformatf("output byte %0d past the stream was written", i));
      end
      if ((i < stream_bytes) && (out_mem[i] !== exp_mem[i])) begin
        if (mismatches < 8) begin
          fail($sformatf("output byte %0d is %h, model %h", i, out_mem[i], exp_mem[i]));
        end
        mismatches++;
      end
    end
    if (mismatches != 0) fail($sformatf("%0d of %0d bytes differ", mismatches, stream_bytes));
    if (blocks != chain_len) fail($sformatf("%0d blocks reported for %0d", blocks, chain_len));
  endtask

  // Report the rate of the whole job and the column interval once the pipeline is full. The
  // median interval is checked, because memory stalls move single requests by a cycle or two.
  task automatic report_rate(longint cycles);
    real bits;
    bits = real'(chain_len) * real'(t_len);
    $display("enc_tb:   %0d information bits in %0d cycles, %.2f bits a cycle", chain_len * t_len,
             cycles, bits / real'(cycles));
    if (chain_len > 2 * STEADY_SKIP) begin
      longint intervals[$];
      real mean;
      longint median;
      for (int c = STEADY_SKIP; c < chain_len - 1; c++) begin
        intervals.push_back(request_cycle[c+1] - request_cycle[c]);
      end
      intervals.sort();
      median = intervals[intervals.size()/2];
      mean = real'(request_cycle[chain_len-1] - request_cycle[STEADY_SKIP])
          / real'(intervals.size());
      $display(
          "enc_tb:   steady state %.2f cycles a column (median %0d), %.2f information bits a cycle",
          mean, median, real'(t_len) / mean);
      if ((value("rate_check") != 0) && (median > longint'(groups))) begin
        fail($sformatf(
             "%s: median %0d cycles a column, the target is %0d (16 bits a cycle)",
             name,
             median,
             groups
             ));
      end
    end
  endtask

  // Run one job as the job manager
  task automatic run_case(string dir);
    hnl_job_result_t result;
    longint start_cycle;
    int stop_at;
    int reset_at;
    bit taken;
    name = dir;
    for (int i = dir.len() - 1; i >= 0; i--) begin
      if (dir[i] == "/") begin
        name = dir.substr(i + 1, dir.len() - 1);
        break;
      end
    end
    load_case(dir);
    latency = value("latency");
    stall = value("stall");
    read_error_block = value("read_error");
    write_error_request = value("write_error");
    in_base = field["in_addr"];
    in_limit = in_base + field["in_len"];
    out_base = field["out_addr"];
    out_limit = out_base + field["out_len"];
    job_id = JOB_ID_W'(value("job_id"));
    read_requests = 0;
    write_requests = 0;
    ok_bytes_end = 0;
    write_failed = 1'b0;
    stop_at = value("stop_at");
    reset_at = value("reset_at");
    result = '0;
    $display("enc_tb: case %s: L=%0d T=%0d k=%0d m=%0d m_sc=%0d C=%0d", name, chain_len, t_len,
             value("k"), value("m"), value("msc"), value("crc_len"));

    // Dispatch to the free encoder
    while (!enc_free) @(negedge clk);
    dispatch_job = make_job();
    dispatch_valid = 1'b1;
    job_active = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    dispatch_valid = 1'b0;
    taken = 1'b0;

    fork
      serve_copy();
    join_none

    // Take the result after a random wait, or stop, reset or time out
    while (!taken) begin
      if ((stop_at != 0) && (cycle - start_cycle >= longint'(stop_at))) begin
        stop = (value("stop") == 2) ? STOP_BUS_ERROR : STOP_ABORT;
      end
      if ((reset_at != 0) && (cycle - start_cycle >= longint'(reset_at))) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        break;
      end
      if (cycle - start_cycle > longint'(WATCHDOG_CYCLES)) begin
        $fatal(1, "enc_tb: case %s hung for %0d cycles", name, WATCHDOG_CYCLES);
      end
      done_ready = !chance(stall);
      if (done_valid && done_ready) begin
        result = done_result;
        taken  = 1'b1;
      end
      @(negedge clk);
    end
    done_ready = 1'b0;
    stop = STOP_NONE;

    if (reset_at != 0) begin
      disable fork;
      copy_req_ready  = 1'b0;
      copy_head_valid = 1'b0;
      copy_perm_valid = 1'b0;
    end else begin
      wait fork;
    end
    job_active = 1'b0;
    cases_run++;

    if (reset_at != 0) begin
      if (enc_free !== 1'b0) fail("encoder free while the reset is still being taken");
      @(negedge clk);
      if (enc_free !== 1'b1) fail("encoder not free in the first cycle after reset");
      $display("enc_tb:   reset at cycle %0d of the job", reset_at);
      return;
    end

    if (`HNL_DIFFERS(result.job_id, job_id)) fail($sformatf("result for job %0d", result.job_id));
    if (`HNL_DIFFERS(result.status, value("expect"))) begin
      fail($sformatf("%s: status %0d, expected %0d", name, result.status, value("expect")));
    end
    if (`HNL_DIFFERS(result.crc_passes, 0) || `HNL_DIFFERS(result.calls, 0)
        || `HNL_DIFFERS(result.mem_accesses, 0)) begin
      fail("decoder counts in an encoder result");
    end
    $display("enc_tb:   status %s, %0d blocks, %0d reads, %0d writes, %0d cycles",
             result.status.name(), result.blocks, read_requests, write_requests,
             cycle - start_cycle);
    if ($isunknown(result.blocks)) fail($sformatf("%s: block count %b", name, result.blocks));

    case (result.status)
      JOB_OK: begin
        check_stream(int'(result.blocks));
        report_rate(cycle - start_cycle);
      end
      JOB_ABORTED, JOB_BUS_ERROR: check_stopped(int'(result.blocks));
      default: begin
        if ((read_requests != 0) || (write_requests != 0)) fail("transfers in a refused job");
        if (`HNL_DIFFERS(result.blocks, 0)) fail("blocks reported for a refused job");
      end
    endcase
  endtask

  // Run every case of the list
  initial begin
    string list;
    string dir;
    int fd;
    int code;
    errors = 0;
    cases_run = 0;
    cycle = 0;
    job_active = 1'b0;
    rst_n = 1'b0;
    dispatch_valid = 1'b0;
    dispatch_job = '0;
    stop = STOP_NONE;
    done_ready = 1'b0;
    copy_req_ready = 1'b0;
    copy_head_valid = 1'b0;
    copy_head = '0;
    copy_perm_valid = 1'b0;
    copy_perm = '0;
    if (!$value$plusargs("cases=%s", list))
      $fatal(1, "enc_tb: give the case list with +cases=FILE");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    fd = $fopen(list, "r");
    if (fd == 0) $fatal(1, "enc_tb: cannot open %s", list);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s\n", dir);
      if (code == 1) run_case(dir);
    end
    $fclose(fd);

    if (cases_run == 0) fail("no cases run");
    if (errors != 0) $fatal(1, "enc_tb: FAIL, %0d errors in %0d cases", errors, cases_run);
    $display("enc_tb: PASS, %0d cases", cases_run);
    $finish;
  end

endmodule
