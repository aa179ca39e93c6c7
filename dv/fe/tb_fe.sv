// Front-end unit testbench

`timescale 1ns / 1ps

`include "hnl_tb_check.svh"

module tb_fe;

  import hnl_pkg::*;
  import hnl_dma_pkg::*;

  localparam int CORES = NUM_CORES;
  localparam int MAX_ROUNDS = 4;
  localparam int TIMEOUT_CYCLES = 2000000;

  // Each core needs an eighth of the 10.2 input bytes a cycle. A waiting core may
  // trail that share by one load of the largest size, because loads are taken whole.
  localparam int RATE_TENTHS = 102;
  localparam int SHARE_SLACK = 3198;

  typedef struct {
    logic [SLOT_ID_W-1:0] slot_id;
    hnl_fe_context_t ctx;
  } ctx_item_t;

  typedef struct {
    hnl_load_req_t req;
    bit error;
    int in_bytes;
  } load_item_t;

  typedef struct {
    int slot;
    bit error;
  } done_item_t;

  typedef struct {
    logic [XHAT_ROW_W-1:0] xhat_row;
    logic [LANES*LLR_W-1:0] llr;
  } sys_item_t;

  typedef struct {
    longint addr;
    byte unsigned value;
  } harq_item_t;

  typedef struct {
    int t_len;
    int kept_sum;
  } job_shape_t;

  logic clk;
  logic rst_n;

  // Front end and cores
  logic fe_ctx_valid[CORES];
  logic fe_ctx_ready[CORES];
  hnl_fe_context_t fe_ctx[CORES];
  logic [SLOT_ID_W-1:0] fe_ctx_slot[CORES];
  logic load_valid[CORES];
  logic load_ready[CORES];
  logic load_wait[CORES];
  hnl_load_req_t load_req[CORES];
  logic sys_valid[CORES];
  hnl_sys_write_t sys_wr[CORES];
  logic par_valid[CORES];
  logic par_ready[CORES];
  hnl_par_write_t par_wr[CORES];
  logic done_valid[CORES];
  logic done_slot[CORES];
  logic done_error[CORES];
  logic fe_idle;

  // Stream port, held idle
  logic done_stream[CORES];
  logic llr_tready;
  logic [NUM_STREAM_CHANNELS-1:0] llr_request;
  logic [NUM_STREAM_CHANNELS-1:0] stream_bound;
  logic [NUM_STREAM_CHANNELS-1:0][31:0] stream_dropped;

  // DMA clients
  `include "hnl_tb_dma_nets.svh"
  logic wr_req_valid[NUM_WR_DIRECT];
  logic wr_req_ready[NUM_WR_DIRECT];
  hnl_dma_wreq_t wr_req[NUM_WR_DIRECT];
  logic wr_data_valid[NUM_WR_DIRECT];
  logic wr_data_ready[NUM_WR_DIRECT];
  hnl_dma_wdata_t wr_data[NUM_WR_DIRECT];
  logic wr_resp_valid[NUM_WR_DIRECT];
  hnl_dma_wresp_t wr_resp[NUM_WR_DIRECT];

  // Parsed case
  ctx_item_t ctx_list[MAX_ROUNDS][CORES][$];
  load_item_t load_list[MAX_ROUNDS][CORES][$];
  sys_item_t exp_sys[MAX_ROUNDS][int];
  logic [PAR_WORD_W-1:0] exp_par[MAX_ROUNDS][int];
  harq_item_t exp_harq[MAX_ROUNDS][$];
  job_shape_t shapes[int];
  hnl_bounds_t case_bounds[int];
  int rounds;

  // Running state
  ctx_item_t ctx_todo[CORES][$];
  load_item_t load_todo[CORES][$];
  done_item_t done_wait[CORES][$];
  int outstanding[CORES];
  int max_outstanding;
  int par_ready_percent;
  int round;
  `include "hnl_tb_phase.svh"
  longint cycle;
  longint first_load_cycle;
  longint last_done_cycle;
  longint input_bytes;
  int loads_done;
  int sys_seen;
  int par_seen;
  bit share_check;
  longint core_bytes[CORES];
  longint share_deficit;
  bit share_failed[CORES];

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  hnl_front_end #(
      .NUM_CORES_P(CORES)
  ) u_fe (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_fe_ctx_valid(fe_ctx_valid),
      .o_fe_ctx_ready(fe_ctx_ready),
      .i_fe_ctx(fe_ctx),
      .i_fe_ctx_slot(fe_ctx_slot),
      .i_load_req_valid(load_valid),
      .o_load_req_ready(load_ready),
      .o_load_req_wait(load_wait),
      .i_load_req(load_req),
      .o_sys_wr_valid(sys_valid),
      .o_sys_wr(sys_wr),
      .o_par_wr_valid(par_valid),
      .i_par_wr_ready(par_ready),
      .o_par_wr(par_wr),
      .o_load_done_valid(done_valid),
      .o_load_done_slot(done_slot),
      .o_load_done_error(done_error),
      .o_load_done_stream(done_stream),
      .i_llr_tvalid(1'b0),
      .o_llr_tready(llr_tready),
      .i_llr_tdata('0),
      .i_llr_tkeep('0),
      .i_llr_tlast(1'b0),
      .i_llr_tdest('0),
      .i_llr_tuser(1'b0),
      .o_llr_request(llr_request),
      .i_bind_valid(1'b0),
      .i_bind_channel('0),
      .i_bind_job('0),
      .o_bound(stream_bound),
      .i_release_valid(1'b0),
      .i_release_job('0),
      .i_job_stop('0),
      .i_skip_valid(1'b0),
      .i_skip_channel('0),
      .o_stream_dropped(stream_dropped),
      .o_in_req_valid(rd_req_valid[RD_CLIENT_FE_INPUT]),
      .i_in_req_ready(rd_req_ready[RD_CLIENT_FE_INPUT]),
      .o_in_req(rd_req[RD_CLIENT_FE_INPUT]),
      .i_in_data_valid(rd_data_valid[RD_CLIENT_FE_INPUT]),
      .o_in_data_ready(rd_data_ready[RD_CLIENT_FE_INPUT]),
      .i_in_data(rd_data[RD_CLIENT_FE_INPUT]),
      .o_harq_rd_req_valid(rd_req_valid[RD_CLIENT_FE_HARQ]),
      .i_harq_rd_req_ready(rd_req_ready[RD_CLIENT_FE_HARQ]),
      .o_harq_rd_req(rd_req[RD_CLIENT_FE_HARQ]),
      .i_harq_rd_data_valid(rd_data_valid[RD_CLIENT_FE_HARQ]),
      .o_harq_rd_data_ready(rd_data_ready[RD_CLIENT_FE_HARQ]),
      .i_harq_rd_data(rd_data[RD_CLIENT_FE_HARQ]),
      .o_harq_wr_req_valid(wr_req_valid[WR_DIRECT_FE_HARQ]),
      .i_harq_wr_req_ready(wr_req_ready[WR_DIRECT_FE_HARQ]),
      .o_harq_wr_req(wr_req[WR_DIRECT_FE_HARQ]),
      .o_harq_wr_data_valid(wr_data_valid[WR_DIRECT_FE_HARQ]),
      .i_harq_wr_data_ready(wr_data_ready[WR_DIRECT_FE_HARQ]),
      .o_harq_wr_data(wr_data[WR_DIRECT_FE_HARQ]),
      .i_harq_wr_resp_valid(wr_resp_valid[WR_DIRECT_FE_HARQ]),
      .i_harq_wr_resp(wr_resp[WR_DIRECT_FE_HARQ]),
      .o_idle(fe_idle)
  );

  // Clients the front end does not use stay idle
  assign rd_req_valid[RD_CLIENT_DESC] = 1'b0;
  assign rd_req[RD_CLIENT_DESC] = '0;
  assign rd_data_ready[RD_CLIENT_DESC] = 1'b1;
  assign rd_req_valid[RD_CLIENT_ENC_INPUT] = 1'b0;
  assign rd_req[RD_CLIENT_ENC_INPUT] = '0;
  assign rd_data_ready[RD_CLIENT_ENC_INPUT] = 1'b1;

  for (genvar client = 0; client < NUM_WR_DIRECT; client++) begin : g_idle_writes
    if (client != WR_DIRECT_FE_HARQ) begin : g_idle
      assign wr_req_valid[client] = 1'b0;
      assign wr_req[client] = '0;
      assign wr_data_valid[client] = 1'b0;
      assign wr_data[client] = '0;
    end
  end

  for (genvar core = 0; core < CORES; core++) begin : g_idle_blocks
    assign blk_req_valid[core] = 1'b0;
    assign blk_req[core] = '0;
    assign blk_data_valid[core] = 1'b0;
    assign blk_data[core] = '0;
  end

  hnl_dma #(
      .NUM_CORES_P(CORES)
  ) u_dma (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_wr_req_valid(wr_req_valid),
      .o_wr_req_ready(wr_req_ready),
      .i_wr_req(wr_req),
      .i_wr_data_valid(wr_data_valid),
      .o_wr_data_ready(wr_data_ready),
      .i_wr_data(wr_data),
      .o_wr_resp_valid(wr_resp_valid),
      .o_wr_resp(wr_resp),
      `include "hnl_tb_dma_connect.svh"
  );

  `include "hnl_tb_axi_mem.svh"

  // ---------------------------------------------------------------------------
  // Case file
  // ---------------------------------------------------------------------------

  function automatic int sys_key(int core, int slot, int row);
    return (core << 11) | (slot << 10) | row;
  endfunction

  function automatic int par_key(int core, int addr);
    return (core << 10) | addr;
  endfunction

  // Read the case: memory image, error blocks, bounds, contexts, loads and results
  task automatic load_case(string path);
    int handle;
    string line;
    int current;
    longint addr;
    int count;
    logic [511:0] data;
    case_bounds.delete();
    handle = $fopen(path, "r");
    if (handle == 0) begin
      fail($sformatf("cannot open case file %s", path));
      return;
    end
    for (int index = 0; index < MAX_ROUNDS; index++) begin
      for (int core = 0; core < CORES; core++) begin
        ctx_list[index][core].delete();
        load_list[index][core].delete();
      end
      exp_sys[index].delete();
      exp_par[index].delete();
      exp_harq[index].delete();
    end
    shapes.delete();
    current = 0;
    rounds = 0;
    while ($fgets(line, handle) > 0) begin
      case (line.substr(0, 0))
        "R": begin
          void'($sscanf(line, "R %d", current));
          rounds = current + 1;
        end
        "M": begin
          void'($sscanf(line, "M %h %d %h", addr, count, data));
          for (int index = 0; index < count; index++) begin
            u_mem.write_byte(addr + index, data[index*8+:8]);
          end
        end
        "E": begin
          int resp;
          void'($sscanf(line, "E %h %d", addr, resp));
          u_mem.set_block_error(addr, 2'(resp));
        end
        "B": begin
          int job;
          hnl_bounds_t entry;
          void'($sscanf(line, "B %d %h %d", job, addr, count));
          entry.base = AXI_ADDR_W'(addr);
          entry.bytes = 32'(count);
          case_bounds[job] = entry;
        end
        "C": begin
          int core, slot_id, job, chain, combine, store, t_len, n_par, kept0, kept1, period;
          longint in_addr, harq_in, harq_out;
          logic [31:0] mask0, mask1;
          ctx_item_t item;
          void'($sscanf(line, "C %d %d %d %h %h %h %d %d %d %d %d %d %d %d %h %h", core, slot_id, job,
                        in_addr, harq_in, harq_out, chain, combine, store, t_len, n_par, kept0, kept1,
                        period, mask0, mask1));
          item.slot_id = SLOT_ID_W'(slot_id);
          item.ctx = '0;
          item.ctx.job.job_id = JOB_ID_W'(job);
          item.ctx.job.op = OP_DECODE;
          item.ctx.job.in_addr = AXI_ADDR_W'(in_addr);
          item.ctx.job.harq_in_addr = AXI_ADDR_W'(harq_in);
          item.ctx.job.harq_out_addr = AXI_ADDR_W'(harq_out);
          item.ctx.job.chain_len = CHAIN_W'(chain);
          item.ctx.job.flag_harq_combine = combine[0];
          item.ctx.job.flag_harq_store = store[0];
          item.ctx.profile.fields.t_len = T_W'(t_len);
          item.ctx.profile.fields.punct_period = PUNCT_PERIOD_W'(period);
          item.ctx.profile.fields.punct_mask[0] = mask0;
          item.ctx.profile.fields.punct_mask[1] = mask1;
          item.ctx.profile.derived.n_par = STEP_W'(n_par);
          item.ctx.profile.derived.kept[0] = STEP_W'(kept0);
          item.ctx.profile.derived.kept[1] = STEP_W'(kept1);
          ctx_list[current][core].push_back(item);
          shapes[slot_id].t_len = t_len;
          shapes[slot_id].kept_sum = kept0 + kept1;
        end
        "L": begin
          int core, slot_id, t, has_sys, row, xhat, par_upper, par_lower, error;
          load_item_t item;
          void'($sscanf(line, "L %d %d %d %d %d %d %d %d %d", core, slot_id, t, has_sys, row, xhat,
                        par_upper, par_lower, error));
          item.req = '0;
          item.req.slot_id = SLOT_ID_W'(slot_id);
          item.req.transmission = (CHAIN_W + 1)'(t);
          item.req.has_systematic = has_sys[0];
          item.req.sys_row_base = STORE_ROW_W'(row);
          item.req.xhat_row_base = XHAT_ROW_W'(xhat);
          item.req.par_upper_base = PAR_ADDR_W'(par_upper);
          item.req.par_lower_base = PAR_ADDR_W'(par_lower);
          item.error = error[0];
          item.in_bytes = (has_sys ? shapes[slot_id].t_len : 0) + shapes[slot_id].kept_sum;
          load_list[current][core].push_back(item);
        end
        "S": begin
          int core, slot, row, xhat;
          sys_item_t item;
          void'($sscanf(line, "S %d %d %d %d %h", core, slot, row, xhat, item.llr));
          item.xhat_row = XHAT_ROW_W'(xhat);
          exp_sys[current][sys_key(core, slot, row)] = item;
        end
        "P": begin
          int core, word;
          logic [PAR_WORD_W-1:0] value;
          void'($sscanf(line, "P %d %d %h", core, word, value));
          exp_par[current][par_key(core, word)] = value;
        end
        "H": begin
          harq_item_t item;
          void'($sscanf(line, "H %h %d %h", addr, count, data));
          for (int index = 0; index < count; index++) begin
            item.addr = addr + index;
            item.value = data[index*8+:8];
            exp_harq[current].push_back(item);
            u_mem.memory.delete(item.addr);
          end
        end
        default: begin
        end
      endcase
    end
    $fclose(handle);
  endtask

  // ---------------------------------------------------------------------------
  // Core models
  // ---------------------------------------------------------------------------

  task automatic core_model(int core);
    bit ctx_taken;
    bit load_taken;
    load_item_t current;
    ctx_taken = 1'b0;
    load_taken = 1'b0;
    forever begin
      if (ctx_taken) begin
        fe_ctx_valid[core] = 1'b0;
        ctx_taken = 1'b0;
      end
      if (load_taken) begin
        load_valid[core] = 1'b0;
        load_taken = 1'b0;
      end
      if (!fe_ctx_valid[core] && (ctx_todo[core].size() > 0)) begin
        ctx_item_t item;
        item = ctx_todo[core].pop_front();
        fe_ctx_valid[core] = 1'b1;
        fe_ctx[core] = item.ctx;
        fe_ctx_slot[core] = item.slot_id;
      end else if (!fe_ctx_valid[core] && !load_valid[core] && (ctx_todo[core].size() == 0)
                   && (load_todo[core].size() > 0) && (outstanding[core] < max_outstanding)) begin
        current = load_todo[core].pop_front();
        load_valid[core] = 1'b1;
        load_req[core] = current.req;
      end
      par_ready[core] = (int'($urandom_range(99)) < par_ready_percent);
      #4;
      if (fe_ctx_valid[core] && fe_ctx_ready[core]) begin
        ctx_taken = 1'b1;
      end
      if (load_wait[core] !== 1'b0) begin
        fail($sformatf("core %0d: memory load of slot %0d held back", core, load_req[core].slot_id));
      end
      if (load_valid[core] && load_ready[core]) begin
        done_item_t item;
        load_taken = 1'b1;
        outstanding[core]++;
        item.slot = int'(current.req.slot_id[0]);
        item.error = current.error;
        done_wait[core].push_back(item);
        input_bytes += current.in_bytes;
        core_bytes[core] += current.in_bytes;
        if (first_load_cycle < 0) first_load_cycle = cycle;
      end
      if (sys_valid[core]) begin
        check_sys(core, sys_wr[core]);
      end
      if (par_valid[core] && par_ready[core]) begin
        check_par(core, par_wr[core]);
      end
      if (done_valid[core]) begin
        check_done(core);
      end
      @(negedge clk);
    end
  endtask

  function automatic void check_sys(int core, hnl_sys_write_t write);
    int key;
    key = sys_key(core, int'(write.slot), int'(write.row));
    if ($isunknown({write.slot, write.row}) || !exp_sys[round].exists(key)) begin
      fail($sformatf("core %0d: unexpected SYS write slot %0d row %0d", core, write.slot, write.row));
      return;
    end
    if (write.llr !== exp_sys[round][key].llr || write.xhat_row !== exp_sys[round][key].xhat_row) begin
      fail($sformatf("core %0d slot %0d row %0d: SYS %h xhat row %0d, expected %h row %0d", core, write.slot,
                     write.row, write.llr, write.xhat_row, exp_sys[round][key].llr,
                     exp_sys[round][key].xhat_row));
    end
    exp_sys[round].delete(key);
    sys_seen++;
  endfunction

  function automatic void check_par(int core, hnl_par_write_t write);
    int key;
    key = par_key(core, int'(write.addr));
    if ($isunknown(write.addr) || !exp_par[round].exists(key)) begin
      fail($sformatf("core %0d: unexpected PAR write at %0d", core, write.addr));
      return;
    end
    if (write.data !== exp_par[round][key]) begin
      fail($sformatf("core %0d PAR word %0d: %h, expected %h", core, write.addr, write.data,
                     exp_par[round][key]));
    end
    exp_par[round].delete(key);
    par_seen++;
  endfunction

  function automatic void check_done(int core);
    done_item_t item;
    if (done_wait[core].size() == 0) begin
      fail($sformatf("core %0d: load done with no load outstanding", core));
      return;
    end
    item = done_wait[core].pop_front();
    outstanding[core]--;
    loads_done++;
    last_done_cycle = cycle;
    if (`HNL_DIFFERS(done_slot[core], item.slot) || `HNL_DIFFERS(done_error[core], item.error)) begin
      fail($sformatf("core %0d: load done slot %0d error %0b, expected slot %0d error %0b", core,
                     done_slot[core], done_error[core], item.slot, item.error));
    end
  endfunction

  // Check the input share of every core that shows a load
  always @(posedge clk) begin
    if (share_check && first_load_cycle >= 0) begin
      for (int core = 0; core < CORES; core++) begin
        longint deficit;
        deficit = (cycle - first_load_cycle) * RATE_TENTHS / (10 * CORES) - core_bytes[core];
        if (load_valid[core] === 1'b1 && load_wait[core] === 1'b0 && !share_failed[core]) begin
          if (deficit > share_deficit) share_deficit = deficit;
          if (deficit > SHARE_SLACK) begin
            share_failed[core] = 1'b1;
            fail($sformatf("core %0d: %0d input bytes taken in %0d cycles, %0d short of its share of 10.2 a cycle",
                           core, core_bytes[core], cycle - first_load_cycle, deficit));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic clear_ports();
    for (int core = 0; core < CORES; core++) begin
      fe_ctx_valid[core] = 1'b0;
      fe_ctx[core] = '0;
      fe_ctx_slot[core] = '0;
      load_valid[core] = 1'b0;
      load_req[core] = '0;
      par_ready[core] = 1'b0;
      ctx_todo[core].delete();
      load_todo[core].delete();
      done_wait[core].delete();
      outstanding[core] = 0;
    end
    bounds_wr_valid = 1'b0;
    bounds_wr_job = '0;
    bounds_wr_buf = WBUF_HARQ;
    bounds_wr = '0;
  endtask

  function automatic void check_quiet();
    logic busy;
    busy = 1'b0;
    for (int core = 0; core < CORES; core++) begin
      busy |= fe_ctx_ready[core] || load_ready[core] || load_wait[core] || sys_valid[core] || par_valid[core]
          || done_valid[core];
    end
    busy |= rd_data_ready[RD_CLIENT_FE_INPUT] || rd_data_ready[RD_CLIENT_FE_HARQ] || wr_req_ready[WR_DIRECT_FE_HARQ]
        || wr_data_ready[WR_DIRECT_FE_HARQ] || rd_req_ready[RD_CLIENT_FE_INPUT] || rd_req_ready[RD_CLIENT_FE_HARQ];
    busy |= rd_req_valid[RD_CLIENT_FE_INPUT] || rd_req_valid[RD_CLIENT_FE_HARQ]
        || wr_req_valid[WR_DIRECT_FE_HARQ] || wr_data_valid[WR_DIRECT_FE_HARQ];
    if (busy !== 1'b0) fail("a front-end port is active or unknown during reset");
  endfunction

  task automatic write_bounds();
    foreach (case_bounds[job]) begin
      bounds_wr_valid = 1'b1;
      bounds_wr_job = JOB_ID_W'(job);
      bounds_wr_buf = WBUF_HARQ;
      bounds_wr = case_bounds[job];
      @(negedge clk);
    end
    bounds_wr_valid = 1'b0;
  endtask

  task automatic start_cores();
    for (int core = 0; core < CORES; core++) begin
      automatic int index = core;
      fork
        core_model(index);
      join_none
    end
  endtask

  function automatic bit round_done();
    for (int core = 0; core < CORES; core++) begin
      if (ctx_todo[core].size() != 0 || load_todo[core].size() != 0 || outstanding[core] != 0
          || fe_ctx_valid[core] || load_valid[core]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic run_round(int index, string name);
    int cycles;
    round = index;
    for (int core = 0; core < CORES; core++) begin
      ctx_todo[core] = ctx_list[index][core];
      load_todo[core] = load_list[index][core];
    end
    cycles = 0;
    while (!(round_done() && fe_idle && dma_idle) && cycles < TIMEOUT_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    @(negedge clk);
    if (cycles >= TIMEOUT_CYCLES) begin
      fail($sformatf("%s round %0d: loads did not finish in %0d cycles", name, index, TIMEOUT_CYCLES));
    end
    if (exp_sys[index].size() != 0) begin
      fail($sformatf("%s round %0d: %0d SYS rows never written", name, index, exp_sys[index].size()));
    end
    if (exp_par[index].size() != 0) begin
      fail($sformatf("%s round %0d: %0d PAR words never written", name, index, exp_par[index].size()));
    end
    check_harq(index, name);
  endtask

  task automatic check_harq(int index, string name);
    int mismatches;
    mismatches = 0;
    foreach (exp_harq[index][item]) begin
      if (u_mem.read_byte(exp_harq[index][item].addr) !== exp_harq[index][item].value) begin
        mismatches++;
        if (mismatches <= 8) begin
          fail($sformatf("%s: HARQ byte 0x%0h holds 0x%02h, expected 0x%02h", name, exp_harq[index][item].addr,
                         u_mem.read_byte(exp_harq[index][item].addr), exp_harq[index][item].value));
        end
      end
    end
    if (mismatches > 8) fail($sformatf("%s: %0d HARQ bytes differ", name, mismatches));
  endtask

  task automatic finish_phase(string name);
    check_bus_faults(name);
    close_phase(name, $sformatf("%0d loads, %0d SYS rows, %0d PAR words", loads_done, sys_seen, par_seen));
    loads_done = 0;
    sys_seen = 0;
    par_seen = 0;
  endtask

  // Run a whole case, optionally with a reset part-way through its first round
  task automatic run_case(string name, string path, int reset_after);
    $display("phase %s: %s", name, path);
    u_mem.clear_errors();
    load_case(path);
    if (reset_after > 0) begin
      write_bounds();
      start_cores();
      round = 0;
      for (int core = 0; core < CORES; core++) begin
        ctx_todo[core] = ctx_list[0][core];
        load_todo[core] = load_list[0][core];
      end
      repeat (reset_after) @(posedge clk);
      disable fork;
      @(negedge clk);
      clear_ports();
      apply_reset(2 + $urandom_range(4));
      load_case(path);
      loads_done = 0;
      sys_seen = 0;
      par_seen = 0;
    end

    // Contexts from the first cycle after reset; HARQ bounds go in meanwhile
    start_cores();
    fork
      write_bounds();
    join_none
    first_load_cycle = -1;
    input_bytes = 0;
    share_deficit = 0;
    for (int core = 0; core < CORES; core++) begin
      core_bytes[core] = 0;
      share_failed[core] = 1'b0;
    end
    for (int index = 0; index < rounds; index++) begin
      run_round(index, name);
    end
    disable fork;
    @(negedge clk);
    clear_ports();
  endtask

  task automatic configure(int latency_min, int latency_max, int stall, int par_percent, int outstanding_max);
    u_mem.latency_min = latency_min;
    u_mem.latency_max = latency_max;
    u_mem.stall_percent = stall;
    par_ready_percent = par_percent;
    max_outstanding = outstanding_max;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    string random_case;
    string throughput_case;
    string periods_case;
    real rate;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", random_case)) random_case = "";
    if (!$value$plusargs("throughput=%s", throughput_case)) throughput_case = "";
    if (!$value$plusargs("periods=%s", periods_case)) periods_case = "";
    void'($urandom(seed));
    $display("tb_fe: seed %0d", seed);
    clk = 1'b0;
    cycle = 0;
    failures = 0;
    phase_failures = 0;
    clear_ports();
    rst_n = 1'b0;
    if (random_case == "" || throughput_case == "" || periods_case == "") begin
      fail("case files not given (+cases=, +throughput= and +periods=)");
    end

    // Random profiles, HARQ and errors on a quiet bus
    configure(1, 4, 0, 100, 2);
    apply_reset(4);
    run_case("quiet", random_case, 0);
    finish_phase("quiet");

    // The same under long latency, stalls and store backpressure
    configure(1, 200, 30, 60, 4);
    apply_reset(3);
    run_case("stalls", random_case, 0);
    finish_phase("stalls");

    // Reset in the middle of the loads, then the whole case again
    configure(1, 100, 30, 75, 3);
    apply_reset(3);
    run_case("reset", random_case, 400 + $urandom_range(1500));
    finish_phase("reset");

    // Sustained rate with the default profile, as the decoder needs it, and
    // each core's share of it while the core waits
    configure(200, 200, 30, 75, 4);
    apply_reset(3);
    share_check = 1'b1;
    run_case("throughput", throughput_case, 0);
    share_check = 1'b0;
    rate = real'(input_bytes) / real'(last_done_cycle - first_load_cycle);
    $display("tb_fe: front end took %0d input bytes in %0d cycles, %.2f bytes a cycle (at least 10.2 needed)",
             input_bytes, last_done_cycle - first_load_cycle, rate);
    if (rate < 10.2) fail($sformatf("throughput %.2f bytes a cycle is below 10.2", rate));
    $display("tb_fe: a waiting core trailed its input share by at most %0d bytes (at most %0d allowed)",
             share_deficit, SHARE_SLACK);
    finish_phase("throughput");

    // Every puncture period, so every repeat of a stored keep mask, under stalls
    configure(1, 100, 30, 60, 4);
    apply_reset(3);
    run_case("periods", periods_case, 0);
    finish_phase("periods");

    finish_test("tb_fe");
  end

endmodule
