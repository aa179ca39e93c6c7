// Completion ring checks at the ports

module hnl_cpl_ring_checks
  import hnl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [AXIL_ADDR_W-1:0] i_s_awaddr,
    input logic                   i_s_awvalid,
    input logic                   i_s_awready,
    input logic [AXIL_DATA_W-1:0] i_s_wdata,
    input logic [            3:0] i_s_wstrb,
    input logic                   i_s_wvalid,
    input logic                   i_s_wready,
    input logic [            1:0] i_s_bresp,
    input logic                   i_s_bvalid,
    input logic                   i_s_bready,
    input logic [AXIL_ADDR_W-1:0] i_s_araddr,
    input logic                   i_s_arvalid,
    input logic                   i_s_arready,
    input logic [AXIL_DATA_W-1:0] i_s_rdata,
    input logic [            1:0] i_s_rresp,
    input logic                   i_s_rvalid,
    input logic                   i_s_rready,

    input logic [  AXI_ID_W-1:0] i_awid,
    input logic [AXI_ADDR_W-1:0] i_awaddr,
    input logic [ AXI_LEN_W-1:0] i_awlen,
    input logic                  i_awvalid,
    input logic                  i_awready,
    input logic [AXI_DATA_W-1:0] i_wdata,
    input logic                  i_wvalid,
    input logic                  i_wready,
    input logic [  AXI_ID_W-1:0] i_bid,
    input logic [           1:0] i_bresp,
    input logic                  i_bvalid,
    input logic                  i_bready,
    input logic [  AXI_ID_W-1:0] i_arid,
    input logic [AXI_ADDR_W-1:0] i_araddr,
    input logic [ AXI_LEN_W-1:0] i_arlen,
    input logic                  i_arvalid,
    input logic                  i_arready,
    input logic [  AXI_ID_W-1:0] i_rid,
    input logic [           1:0] i_rresp,
    input logic                  i_rlast,
    input logic                  i_rvalid,
    input logic                  i_rready
);

  localparam int POSITION_MOD = 1 << RING_IDX_W;
  localparam int HALF_RING = POSITION_MOD / 2;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    int beats_left;
    bit first;
  } burst_t;

  typedef struct {
    int queue;
    int position;
  } record_t;

  typedef struct {
    int queue;
    int next;
    int next_index;
    bit error;
  } desc_read_t;

  // Ring registers as software wrote them
  logic [AXI_ADDR_W-1:0] desc_base[NUM_QUEUES];
  int desc_log2[NUM_QUEUES];
  logic [AXI_ADDR_W-1:0] cpl_base[NUM_QUEUES];
  int cpl_log2[NUM_QUEUES];

  // Descriptor indices and the positions they took at fetch, records answered OKAY, and
  // the lowest failed position
  int desc_head[NUM_QUEUES];
  int desc_tail[NUM_QUEUES];
  int next_position[NUM_QUEUES];
  int position_of[NUM_QUEUES][int];
  bit written_ok[NUM_QUEUES][int];
  int head_seen[NUM_QUEUES];
  int cpl_tail[NUM_QUEUES];
  int failed_at[NUM_QUEUES];
  bit failed[NUM_QUEUES];
  bit untracked[NUM_QUEUES];
  int desc_reads_open[NUM_QUEUES];

  desc_read_t desc_reads[$];
  burst_t write_bursts[$];
  logic [AXI_DATA_W-1:0] write_beats[$];
  record_t record_answers[$];
  logic [AXIL_ADDR_W-1:0] reg_write_addr[$];
  logic [AXIL_DATA_W-1:0] reg_write_data[$];
  logic [3:0] reg_write_strobe[$];
  logic [AXIL_ADDR_W-1:0] reg_read_addr[$];

  int records_checked = 0;
  int positions_shown = 0;
  int errors = 0;

  function automatic int wrap(int value);
    return value & (POSITION_MOD - 1);
  endfunction

  function automatic bit at_or_after(int position, int base);
    return wrap(position - base) < HALF_RING;
  endfunction

  function automatic logic [31:0] strobed(logic [31:0] old, logic [31:0] value, logic [3:0] strobe);
    for (int b = 0; b < 4; b++) if (strobe[b]) old[8*b+:8] = value[8*b+:8];
    return old;
  endfunction

  function automatic int queue_of_desc(logic [AXI_ADDR_W-1:0] addr);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (addr >= desc_base[q] && addr < desc_base[q] + (AXI_ADDR_W'(DESC_BYTES) << desc_log2[q])) return q;
    end
    return -1;
  endfunction

  function automatic int queue_of_record(logic [AXI_ADDR_W-1:0] addr);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (addr >= cpl_base[q] && addr < cpl_base[q] + (AXI_ADDR_W'(CPL_BYTES) << cpl_log2[q])) return q;
    end
    return -1;
  endfunction

  task automatic fail(string message);
    $error("%m: %s", message);
    errors++;
  endtask

  task automatic clear_all();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      desc_base[q] = '0;
      desc_log2[q] = 0;
      cpl_base[q] = '0;
      cpl_log2[q] = 0;
      desc_head[q] = 0;
      desc_tail[q] = 0;
      next_position[q] = 0;
      position_of[q].delete();
      written_ok[q].delete();
      head_seen[q] = 0;
      cpl_tail[q] = 0;
      failed_at[q] = 0;
      failed[q] = 1'b0;
      untracked[q] = 1'b0;
      desc_reads_open[q] = 0;
    end
    desc_reads.delete();
    write_bursts.delete();
    write_beats.delete();
    record_answers.delete();
    reg_write_addr.delete();
    reg_write_data.delete();
    reg_write_strobe.delete();
    reg_read_addr.delete();
  endtask

  // Take a register write that was answered OKAY
  task automatic register_written(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strobe);
    int q;
    int offset;
    if (addr < REG_QUEUE_BASE || addr >= REG_QUEUE_BASE + AXIL_ADDR_W'(NUM_QUEUES * QUEUE_STRIDE)) return;
    q = (int'(addr) - int'(REG_QUEUE_BASE)) / QUEUE_STRIDE;
    offset = (int'(addr) - int'(REG_QUEUE_BASE)) % QUEUE_STRIDE;
    case (offset)
      int'(Q_DESC_BASE_LO):
      desc_base[q][31:0] = strobed(desc_base[q][31:0], data, strobe) & 32'hFFFF_FFC0;
      int'(Q_DESC_BASE_HI): desc_base[q][39:32] = 8'(strobed({24'd0, desc_base[q][39:32]}, data, strobe));
      int'(Q_DESC_SIZE): desc_log2[q] = int'(strobed(32'(desc_log2[q]), data, strobe) & 32'hF);
      int'(Q_CPL_BASE_LO): cpl_base[q][31:0] = strobed(cpl_base[q][31:0], data, strobe) & 32'hFFFF_FFE0;
      int'(Q_CPL_BASE_HI): cpl_base[q][39:32] = 8'(strobed({24'd0, cpl_base[q][39:32]}, data, strobe));
      int'(Q_CPL_SIZE): cpl_log2[q] = int'(strobed(32'(cpl_log2[q]), data, strobe) & 32'hF);
      int'(Q_DESC_TAIL): desc_tail[q] = int'(strobed(32'(desc_tail[q]), data, strobe) & 32'hFFFF);
      int'(Q_CPL_TAIL): cpl_tail[q] = int'(strobed(32'(cpl_tail[q]), data, strobe) & 32'hFFFF);
      int'(Q_CTRL): begin
        if (strobe[0] && data[Q_CTRL_ABORT_BIT]) begin
          desc_head[q] = desc_tail[q];

          // A descriptor read that an abort meets may be discarded without a position
          if (desc_reads_open[q] != 0) begin
            untracked[q] = 1'b1;
            $display("%m: queue %0d aborted with a descriptor read open, its positions are no longer followed",
                     q);
          end
        end
        if (strobe[0] && data[Q_CTRL_ENABLE_BIT] && failed[q]) begin
          next_position[q] = failed_at[q];
          foreach (written_ok[q][position]) begin
            if (at_or_after(position, failed_at[q])) written_ok[q].delete(position);
          end
          failed[q] = 1'b0;
        end
      end
      default: ;
    endcase
  endtask

  // The head may pass only positions whose records were answered OKAY
  task automatic head_read(int q, int head);
    if (untracked[q]) return;
    if (!at_or_after(head, head_seen[q])) begin
      fail($sformatf("queue %0d head read %0d after %0d", q, head, head_seen[q]));
      return;
    end
    while (head_seen[q] != head) begin
      if (!written_ok[q].exists(head_seen[q])) begin
        fail($sformatf("queue %0d head %0d passes position %0d, whose record has no OKAY response", q, head,
                       head_seen[q]));
      end else begin
        written_ok[q].delete(head_seen[q]);
      end
      positions_shown++;
      head_seen[q] = wrap(head_seen[q] + 1);
    end
  endtask

  // A record goes to the ring slot of the position its job took at fetch
  task automatic record_written(logic [AXI_ADDR_W-1:0] addr, int beats, logic [AXI_DATA_W-1:0] data);
    int q;
    int ring_index;
    record_t record;
    logic [AXI_ADDR_W-1:0] expected;
    q = queue_of_record(addr);
    record.queue = q;
    record.position = -1;
    if (q < 0) begin
      fail($sformatf("record write at %h lies in no completion ring", addr));
    end else if (addr[4:0] != '0 || beats != 1) begin
      fail($sformatf("record write at %h of %0d beats is not one aligned record", addr, beats));
    end else if (!untracked[q]) begin
      ring_index = int'(data[CPL_STATUS*8+CPL_STATUS_RING_IDX_LSB+:RING_IDX_W]);
      if (!position_of[q].exists(ring_index)) begin
        fail($sformatf("queue %0d record of descriptor %0d, which was never fetched", q, ring_index));
      end else begin
        record.position = position_of[q][ring_index];
        position_of[q].delete(ring_index);
        expected = cpl_base[q] + AXI_ADDR_W'(int'(record.position & ((1 << cpl_log2[q]) - 1)) * CPL_BYTES);
        if (addr != expected) begin
          fail($sformatf("queue %0d record of descriptor %0d written at %h, its position %0d is at %h", q,
                         ring_index, addr, record.position, expected));
        end
        if (wrap(record.position - cpl_tail[q]) >= (1 << cpl_log2[q])) begin
          fail($sformatf("queue %0d record at position %0d overwrites one not acknowledged, tail %0d", q,
                         record.position, cpl_tail[q]));
        end
        records_checked++;
      end
    end
    record_answers.push_back(record);
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_all();
    end else begin

      // Register writes and reads
      if (i_s_awvalid && i_s_awready) reg_write_addr.push_back(i_s_awaddr);
      if (i_s_wvalid && i_s_wready) begin
        reg_write_data.push_back(i_s_wdata);
        reg_write_strobe.push_back(i_s_wstrb);
      end
      if (i_s_bvalid && i_s_bready) begin
        if (reg_write_addr.size() == 0 || reg_write_data.size() == 0) begin
          fail("register write answered with no address or data");
        end else begin
          automatic logic [AXIL_ADDR_W-1:0] addr = reg_write_addr.pop_front();
          automatic logic [31:0] data = reg_write_data.pop_front();
          automatic logic [3:0] strobe = reg_write_strobe.pop_front();
          if (i_s_bresp == AXI_RESP_OKAY) register_written(addr, data, strobe);
        end
      end
      if (i_s_arvalid && i_s_arready) reg_read_addr.push_back(i_s_araddr);

      // Descriptor fetches take positions in order
      if (i_arvalid && i_arready && i_arid == AXI_ID_W'(RD_CLIENT_DESC)) begin
        automatic int q = queue_of_desc(i_araddr);
        automatic desc_read_t read = '{queue: q, next: 0, next_index: 0, error: 1'b0};
        if (q < 0) begin
          fail($sformatf("descriptor read at %h lies in no descriptor ring", i_araddr));
        end else begin
          automatic int slot = int'((i_araddr - desc_base[q]) >> $clog2(DESC_BYTES));
          automatic int count = (int'(i_arlen) + 2) * BEAT_BYTES / DESC_BYTES;
          if (slot != (desc_head[q] & ((1 << desc_log2[q]) - 1)) && !untracked[q]) begin
            untracked[q] = 1'b1;
            fail($sformatf("queue %0d read descriptor slot %0d where index %0d was next", q, slot, desc_head[q]));
          end
          for (int d = 0; d < count; d++) begin
            position_of[q][desc_head[q]] = next_position[q];
            next_position[q] = wrap(next_position[q] + 1);
            desc_head[q] = wrap(desc_head[q] + 1);
          end
          desc_reads_open[q]++;
          read.next = next_position[q];
          read.next_index = desc_head[q];
        end
        desc_reads.push_back(read);
      end
      if (i_rvalid && i_rready && i_rid == AXI_ID_W'(RD_CLIENT_DESC) && desc_reads.size() != 0) begin
        if (i_rresp != AXI_RESP_OKAY) desc_reads[0].error = 1'b1;
        if (i_rlast) begin
          automatic desc_read_t read = desc_reads.pop_front();
          if (read.queue >= 0) begin
            desc_reads_open[read.queue]--;

            // Reads of the queue behind a failed one are discarded and take no position
            if (read.error) begin
              foreach (desc_reads[k]) begin
                if (desc_reads[k].queue == read.queue) begin
                  desc_reads_open[read.queue]--;
                  desc_reads[k].queue = -1;
                end
              end
              next_position[read.queue] = read.next;
              desc_head[read.queue] = read.next_index;
            end
          end
        end
      end

      // Write bursts and their data, in address order
      if (i_awvalid && i_awready) begin
        write_bursts.push_back('{id: i_awid, addr: i_awaddr, beats_left: int'(i_awlen) + 1, first: 1'b1});
      end
      if (i_wvalid && i_wready) write_beats.push_back(i_wdata);
      while (write_bursts.size() != 0 && write_beats.size() != 0) begin
        automatic logic [AXI_DATA_W-1:0] beat = write_beats.pop_front();
        if (write_bursts[0].id == AXI_ID_W'(WR_CLIENT_CPL) && write_bursts[0].first) begin
          record_written(write_bursts[0].addr, write_bursts[0].beats_left, beat);
        end
        write_bursts[0].first = 1'b0;
        write_bursts[0].beats_left--;
        if (write_bursts[0].beats_left == 0) void'(write_bursts.pop_front());
      end

      // Record responses
      if (i_bvalid && i_bready && i_bid == AXI_ID_W'(WR_CLIENT_CPL)) begin
        if (record_answers.size() == 0) begin
          fail("record write response with no record written");
        end else begin
          automatic record_t record = record_answers.pop_front();
          if (record.queue >= 0 && record.position >= 0) begin
            if (i_bresp == AXI_RESP_OKAY) begin
              written_ok[record.queue][record.position] = 1'b1;
            end else if (!failed[record.queue] || !at_or_after(record.position, failed_at[record.queue])) begin
              failed_at[record.queue] = record.position;
              failed[record.queue] = 1'b1;
            end
          end
        end
      end

      // Head reads
      if (i_s_rvalid && i_s_rready) begin
        if (reg_read_addr.size() == 0) begin
          fail("register read data with no address");
        end else begin
          automatic logic [AXIL_ADDR_W-1:0] addr = reg_read_addr.pop_front();
          if (i_s_rresp == AXI_RESP_OKAY && addr >= REG_QUEUE_BASE
              && addr < REG_QUEUE_BASE + AXIL_ADDR_W'(NUM_QUEUES * QUEUE_STRIDE)
              && (int'(addr) - int'(REG_QUEUE_BASE)) % QUEUE_STRIDE == int'(Q_CPL_HEAD)) begin
            head_read((int'(addr) - int'(REG_QUEUE_BASE)) / QUEUE_STRIDE, int'(i_s_rdata[RING_IDX_W-1:0]));
          end
        end
      end
    end
  end

  // Report what was followed
  final
    $display("%m: %0d record positions and %0d head steps checked, %0d errors", records_checked,
             positions_shown, errors);

endmodule

bind hnl_scpcc_top hnl_cpl_ring_checks u_cpl_ring_checks (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_s_awaddr(i_s_axil_awaddr),
    .i_s_awvalid(i_s_axil_awvalid),
    .i_s_awready(o_s_axil_awready),
    .i_s_wdata(i_s_axil_wdata),
    .i_s_wstrb(i_s_axil_wstrb),
    .i_s_wvalid(i_s_axil_wvalid),
    .i_s_wready(o_s_axil_wready),
    .i_s_bresp(o_s_axil_bresp),
    .i_s_bvalid(o_s_axil_bvalid),
    .i_s_bready(i_s_axil_bready),
    .i_s_araddr(i_s_axil_araddr),
    .i_s_arvalid(i_s_axil_arvalid),
    .i_s_arready(o_s_axil_arready),
    .i_s_rdata(o_s_axil_rdata),
    .i_s_rresp(o_s_axil_rresp),
    .i_s_rvalid(o_s_axil_rvalid),
    .i_s_rready(i_s_axil_rready),
    .i_awid(o_m_axi_awid),
    .i_awaddr(o_m_axi_awaddr),
    .i_awlen(o_m_axi_awlen),
    .i_awvalid(o_m_axi_awvalid),
    .i_awready(i_m_axi_awready),
    .i_wdata(o_m_axi_wdata),
    .i_wvalid(o_m_axi_wvalid),
    .i_wready(i_m_axi_wready),
    .i_bid(i_m_axi_bid),
    .i_bresp(i_m_axi_bresp),
    .i_bvalid(i_m_axi_bvalid),
    .i_bready(o_m_axi_bready),
    .i_arid(o_m_axi_arid),
    .i_araddr(o_m_axi_araddr),
    .i_arlen(o_m_axi_arlen),
    .i_arvalid(o_m_axi_arvalid),
    .i_arready(i_m_axi_arready),
    .i_rid(i_m_axi_rid),
    .i_rresp(i_m_axi_rresp),
    .i_rlast(i_m_axi_rlast),
    .i_rvalid(i_m_axi_rvalid),
    .i_rready(o_m_axi_rready)
);
