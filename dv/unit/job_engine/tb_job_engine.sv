module tb_job_engine;
  import mk_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int TEST_TIMEOUT = 60000;
  localparam int VALID_TABLES = 64;
  localparam int BAD_TABLES = 16;

  logic clk;
  logic rst_n;
  logic running;
  string test_name;
  logic outstanding;
  logic busy;
  logic cache_invalidate;
  int cycle;

  mk_ring_if ring ();
  mk_abort_if abort_request ();
  mk_table_if table_port ();
  mk_job_if jobs ();
  mk_job_event_if events_streamer ();
  mk_job_event_if events_port0 ();
  mk_job_event_if events_port1 ();
  mk_job_event_if events_writer ();
  mk_axi_read_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) descriptor_read ();
  mk_axi_write_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) completion_write ();
  mk_log_if log ();

  mk_job_engine dut (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .ring(ring),
      .abort_request(abort_request),
      .table_port(table_port),
      .jobs(jobs),
      .events_streamer(events_streamer),
      .events_port0(events_port0),
      .events_port1(events_port1),
      .events_writer(events_writer),
      .descriptor_read(descriptor_read),
      .completion_write(completion_write),
      .log(log),
      .cache_invalidate(cache_invalidate),
      .outstanding(outstanding),
      .busy(busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired in %s", test_name);
  end

  // knobs, changed by the tests

  int   read_latency_max;
  int   write_latency_max;
  int   ready_chance;
  int   start_ready_chance;
  int   consumer_lag_max;
  logic consumer_stop;
  int   bag_delay_max;
  int   close_delay_max;
  int   error_chance;
  int   flag_chance;
  int   write_error_chance;
  int   hold_jobs;
  int   scatter_chance;
  logic read_error_armed;
  seq_t read_error_seq;
  logic write_error_armed;
  seq_t write_error_seq;

  // descriptors and what is known about each job

  typedef struct {
    logic [15:0][31:0] words;
    logic expect_valid;
    logic [INVALID_CAUSES-1:0] cause;
    // engine side
    logic started;
    slot_t slot;
    logic read;
    int read_edge;
    // simulated job
    logic sim_done;
    int sim_done_edge;
    int written;
    int flagged;
    logic write_failed;
    status_e error_status;
    int error_edge;
    // aborts
    logic abort_taken;
    int abort_edge;
    logic held;
    int held_edge;
    logic queue_aborted;
    logic queue_unfetched;
    int queue_edge;
    logic record_seen;
    // scatter-add
    logic invalidated;
  } job_info_t;

  job_info_t job_info[seq_t];
  table_desc_t tables[TABLE_COUNT];

  address_t submit_base;
  address_t complete_base;
  seq_t posted;
  seq_t records_seen;
  seq_t expected_fetch;
  int jobs_started;
  int scatter_starts;
  int adagrad_starts;
  int invalidates;
  int logs_expected[$];
  log_entry_t logs_seen[$];

  function automatic row_bytes_t reference_row_bytes(dim_t dim, row_format_e format);
    case (format)
      FORMAT_FP32: return row_bytes_t'(4 * int'(dim));
      FORMAT_FP16, FORMAT_BF16: return row_bytes_t'(2 * int'(dim));
      FORMAT_INT8: return row_bytes_t'(int'(dim) + 8);
      FORMAT_INT4: return row_bytes_t'((int'(dim) + 1) / 2 + 4);
      default: return '0;
    endcase
  endfunction

  // descriptor checks written from the specification
  function automatic logic [INVALID_CAUSES-1:0] reference_causes(logic [15:0][31:0] words);
    logic [INVALID_CAUSES-1:0] cause;
    table_desc_t entry;
    logic [31:0] control;
    logic [63:0] index_base;
    logic [63:0] offset_base;
    logic [63:0] weight_base;
    logic [63:0] output_base;
    logic [127:0] table_end;
    logic [127:0] momentum_end;
    logic scatter;
    logic adagrad;
    int index_bytes;
    int output_bytes;
    control = words[0];
    scatter = control[24:23] == 2'd1;
    adagrad = control[24:23] == 2'd2;
    entry = tables[control[9:0]];
    index_base = {words[3], words[2]};
    offset_base = {words[5], words[4]};
    weight_base = {words[7], words[6]};
    output_base = {words[9], words[8]};
    index_bytes = control[20] ? 8 : 4;
    output_bytes = int'(entry.dim) * (control[19:18] == 2'd0 ? 4 : 2);
    table_end = 128'(entry.base) + 128'(entry.rows) * 128'(entry.pitch);
    momentum_end = 128'(entry.momentum_base) + 128'(entry.rows) * 128'd4;
    cause = '0;
    cause[1] = entry.dim < 8 || entry.dim > 1024;
    cause[2] = entry.format > 4 || ((scatter || adagrad) && entry.format inside {3, 4});
    cause[3] = entry.base % 4 != 0 || entry.pitch % 4 != 0
        || int'(entry.pitch) < int'(reference_row_bytes(entry.dim, entry.format)) ||
        index_base % index_bytes != 0 || offset_base % index_bytes != 0 ||
        (control[17:16] == 2'd1 && weight_base % 4 != 0) || output_base % 4 != 0 ||
        words[10] % 4 != 0 || longint'(words[10]) < longint'(output_bytes) ||
        (adagrad && entry.momentum_base % 4 != 0);
    cause[4] = index_base[63:48] != 0 || offset_base[63:48] != 0 || weight_base[63:48] != 0
        || output_base[63:48] != 0 || table_end >= (128'(1) << 48)
        || (adagrad && momentum_end >= (128'(1) << 48));
    cause[5] = control[19:18] == 2'd3 || control[15:10] != 0 || control[31:25] != 0
        || control[24:23] == 2'd3 || (scatter && control[17:16] == 2'd3)
        || (adagrad && control[17:16] > 2'd1);
    return cause;
  endfunction

  function automatic table_desc_t random_table(logic good);
    table_desc_t entry;
    entry.format = row_format_e'($urandom_range(4));
    entry.dim = dim_t'($urandom_range(1024, 8));
    entry.pitch = 16
        '((int'(reference_row_bytes(entry.dim, entry.format)) + 3) / 4 * 4 + 4 * $urandom_range(3));
    entry.rows = 48'($urandom_range(1 << 20));
    entry.base = {16'($urandom_range(255)), $urandom} & ~48'h3;
    entry.cacheable = 1'($urandom);
    entry.momentum_base = {16'($urandom_range(255)), $urandom} & ~48'h3;
    if (!good) begin
      case ($urandom_range(
          5
      ))
        0: entry.dim = dim_t'($urandom_range(7));
        1: entry.dim = dim_t'($urandom_range(2047, 1025));
        2: entry.format = row_format_e'($urandom_range(7, 5));
        3: entry.pitch = entry.pitch - 16'(4 * $urandom_range(1, 2));
        4: entry.base = entry.base | 48'($urandom_range(3, 1));
        default: begin
          entry.rows  = 48'hFFFF_FFFF_FFF0;
          entry.pitch = 16'h100;
        end
      endcase
    end
    return entry;
  endfunction

  function automatic logic [15:0][31:0] random_descriptor(int bags_max);
    logic [15:0][31:0] words;
    logic index64 = 1'($urandom);
    logic [1:0] pool = 2'($urandom);
    logic [1:0] output_format = 2'($urandom_range(2));
    int table_number = $urandom_range(VALID_TABLES - 1);
    int output_bytes = int'(tables[table_number].dim) * (output_format == 2'd0 ? 4 : 2);
    words = '0;
    for (int word = 0; word < 16; word++) words[word] = $urandom;
    words[0] = 32'(table_number) | 32'(pool) << 16 | 32'(output_format) << 18
        | 32'(index64) << 20 | 32'($urandom_range(1)) << 21 | 32'($urandom_range(1)) << 22 |
        32'($urandom_range(99) < scatter_chance) << 23;
    words[1] = 32'($urandom_range(bags_max));
    words[2] = $urandom & (index64 ? ~32'h7 : ~32'h3);
    words[3] = 32'($urandom_range(16'hFFFF));
    words[4] = $urandom & (index64 ? ~32'h7 : ~32'h3);
    words[5] = 32'($urandom_range(16'hFFFF));
    words[6] = $urandom & ~32'h3;
    words[7] = 32'($urandom_range(16'hFFFF));
    words[8] = $urandom & ~32'h3;
    words[9] = 32'($urandom_range(16'hFFFF));
    words[10] = 32'((output_bytes + 3) / 4 * 4 + 4 * $urandom_range(64));
    return words;
  endfunction

  function automatic logic [15:0][31:0] busy_descriptor(int bags_max);
    logic [15:0][31:0] words = random_descriptor(bags_max);
    words[1] = 32'($urandom_range(bags_max, 1));
    return words;
  endfunction

  function automatic logic [15:0][31:0] broken_descriptor(int bags_max);
    logic [15:0][31:0] words = random_descriptor(bags_max);
    repeat ($urandom_range(
        2, 1
    )) begin
      case ($urandom_range(
          11
      ))
        0: words[0][9:0] = 10'(VALID_TABLES + $urandom_range(BAD_TABLES - 1));
        1: words[0][19:18] = 2'd3;
        2: words[0][10+$urandom_range(5)] = 1'b1;
        3: words[0][24+$urandom_range(7)] = 1'b1;
        4: words[2][$urandom_range(2)] = 1'b1;
        5: words[4][$urandom_range(2)] = 1'b1;
        6: begin
          words[0][17:16] = $urandom_range(1) ? 2'd1 : 2'd0;
          words[6][$urandom_range(1)] = 1'b1;
        end
        7: words[8][$urandom_range(1)] = 1'b1;
        8: words[10] = words[10] | 32'($urandom_range(3, 1));
        9: words[10] = 32'($urandom_range(4));
        10: words[2*$urandom_range(4, 1)+1][16+$urandom_range(15)] = 1'b1;
        default: words[0][9:0] = 10'(VALID_TABLES + $urandom_range(BAD_TABLES - 1));
      endcase
    end
    return words;
  endfunction

  // memory and the control manager

  logic [CTL_DATA_WIDTH-1:0] memory[address_t];
  logic read_reset;

  typedef struct {
    address_t address;
    int due;
    logic error;
  } read_t;

  read_t reads[$];
  int read_beat;
  logic read_taken;
  logic address_seen;
  int address_edge;

  // read address and data
  initial begin
    descriptor_read.arready = 1'b0;
    descriptor_read.rvalid = 1'b0;
    descriptor_read.rid = '0;
    descriptor_read.rdata = '0;
    descriptor_read.rresp = '0;
    descriptor_read.rlast = 1'b0;
    read_beat = 0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        reads.delete();
        read_beat = 0;
        read_taken = 1'b0;
        address_seen = 1'b0;
        descriptor_read.arready = 1'b0;
        descriptor_read.rvalid = 1'b0;
        continue;
      end
      // a new read address shows the edge its fetch was decided
      if (descriptor_read.arvalid && !address_seen) begin
        address_seen = 1'b1;
        address_edge = cycle;
      end
      descriptor_read.arready = $urandom_range(99) < ready_chance;
      if (descriptor_read.rvalid && !read_taken) continue;
      read_taken = 1'b0;
      descriptor_read.rvalid = 1'b0;
      if (reads.size() != 0 && cycle >= reads[0].due) begin
        automatic address_t beat_address = reads[0].address + address_t'(32 * read_beat);
        descriptor_read.rvalid = 1'b1;
        descriptor_read.rid = CTL_ID_DESCRIPTOR;
        descriptor_read.rdata = memory.exists(beat_address) ? memory[beat_address] : {8{$urandom}};
        descriptor_read.rresp = reads[0].error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        descriptor_read.rlast = read_beat == 1;
      end
    end
  end

  // bookkeeping at the edge
  always @(posedge clk) begin
    if (rst_n && descriptor_read.arvalid && descriptor_read.arready) begin
      automatic read_t read;
      automatic int ring_index;
      automatic seq_t seq;
      if (descriptor_read.arlen !== 8'd1 || descriptor_read.arsize !== 3'd5
          || descriptor_read.arburst !== AXI_BURST_INCR || descriptor_read.arid !== 4'd0) begin
        $fatal(1, "descriptor read attributes");
      end
      if (descriptor_read.araddr[5:0] !== '0 || descriptor_read.araddr < submit_base
          || descriptor_read.araddr >= submit_base + (48'd64 << ring.submit_log2_size)) begin
        $fatal(1, "descriptor read at %h outside the ring", descriptor_read.araddr);
      end
      ring_index = int'((descriptor_read.araddr - submit_base) >> 6);
      // the next posted descriptor that had no abort before this fetch was decided
      seq = expected_fetch;
      while (job_info.exists(
          seq
      ) && ((job_info[seq].held && job_info[seq].held_edge < address_edge) ||
            (job_info[seq].queue_aborted && job_info[seq].queue_edge < address_edge))) begin
        seq++;
      end
      if (int'(seq[15:0] & ((16'd1 << ring.submit_log2_size) - 1'b1)) != ring_index) begin
        show_state();
        $fatal(1, "descriptor read at ring index %0d, expected descriptor %0d", ring_index, seq);
      end
      if (!job_info.exists(
              seq
          ) || seq - ring.submit_head >= ring.submit_tail - ring.submit_head) begin
        show_state();
        $fatal(1, "descriptor %0d read before it was posted (%s)", seq, test_name);
      end
      if (job_info[seq].held && job_info[seq].held_edge < address_edge) begin
        $fatal(1, "descriptor %0d read after its abort was held", seq);
      end
      if (job_info[seq].queue_aborted && job_info[seq].queue_edge < address_edge) begin
        $fatal(1, "descriptor %0d read after a queue abort", seq);
      end
      address_seen = 1'b0;
      job_info[seq].read = 1'b1;
      job_info[seq].read_edge = address_edge;
      expected_fetch = seq + 1;
      read.address = descriptor_read.araddr;
      read.due = cycle + $urandom_range(read_latency_max);
      read.error = read_error_armed && seq == read_error_seq;
      reads.push_back(read);
    end
    if (rst_n && descriptor_read.rvalid && descriptor_read.rready) begin
      read_taken = 1'b1;
      if (descriptor_read.rlast) begin
        void'(reads.pop_front());
        read_beat <= 0;
      end else begin
        read_beat <= 1;
      end
    end
  end

  // completion writes
  typedef struct {
    address_t address;
    logic [CTL_DATA_WIDTH-1:0] data;
    int due;
    logic error;
    logic failed;
  } write_t;

  address_t write_addresses[$];
  logic [CTL_DATA_WIDTH-1:0] write_data[$];
  write_t responses[$];
  seq_t write_seq;
  logic response_taken;
  logic failed_due;
  logic halt_possible;
  int failed_pulses;

  initial begin
    completion_write.awready = 1'b0;
    completion_write.wready = 1'b0;
    completion_write.bvalid = 1'b0;
    completion_write.bid = '0;
    completion_write.bresp = '0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        write_addresses.delete();
        write_data.delete();
        responses.delete();
        response_taken = 1'b0;
        completion_write.awready = 1'b0;
        completion_write.wready = 1'b0;
        completion_write.bvalid = 1'b0;
        continue;
      end
      completion_write.awready = $urandom_range(99) < ready_chance;
      completion_write.wready  = $urandom_range(99) < ready_chance;
      if (completion_write.bvalid && !response_taken) continue;
      response_taken = 1'b0;
      completion_write.bvalid = 1'b0;
      if (responses.size() != 0 && cycle >= responses[0].due) begin
        completion_write.bvalid = 1'b1;
        completion_write.bid = CTL_ID_COMPLETION;
        completion_write.bresp = responses[0].error ? AXI_RESP_DECERR : AXI_RESP_OKAY;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && completion_write.awvalid && completion_write.awready) begin
      if (completion_write.awlen !== 8'd0 || completion_write.awsize !== 3'd5
          || completion_write.awburst !== AXI_BURST_INCR || completion_write.awid !== 4'd0) begin
        $fatal(1, "completion write attributes");
      end
      write_addresses.push_back(completion_write.awaddr);
    end
    if (rst_n && completion_write.wvalid && completion_write.wready) begin
      if (completion_write.wstrb !== '1 || !completion_write.wlast) $fatal(1, "completion strobes");
      write_data.push_back(completion_write.wdata);
    end
    // the job error pulse follows the response of a failed job's record, until the queue halts
    if (rst_n && !halt_possible && ring.job_failed !== failed_due) begin
      $fatal(1, "job_failed %b, expected %b after record %0d", ring.job_failed, failed_due,
             write_seq);
    end
    if (rst_n && ring.job_failed) failed_pulses++;
    failed_due = 1'b0;
    if (read_error_armed || write_error_armed) halt_possible = 1'b1;
    if (rst_n && completion_write.bvalid && completion_write.bready) begin
      automatic write_t response = responses.pop_front();
      failed_due = response.failed && !response.error;
      response_taken = 1'b1;
    end
    if (rst_n && write_addresses.size() != 0 && write_data.size() != 0) begin
      automatic write_t write;
      write.address = write_addresses.pop_front();
      write.data = write_data.pop_front();
      write.due = cycle + $urandom_range(write_latency_max);
      write.error = write_error_armed && write_seq == write_error_seq;
      check_record(write.address, write.data, write.failed);
      memory[write.address] = write.data;
      responses.push_back(write);
      write_seq++;
    end
  end

  // record check

  function automatic logic no_work(logic [15:0][31:0] words);
    return words[0][24:23] == 2'd2 ? words[12] == 0 : words[1] == 0;
  endfunction

  function automatic logic abort_status(status_e status);
    return status inside {STATUS_ABORTED, STATUS_INDEX_ERROR, STATUS_READ_ERROR,
        STATUS_OFFSET_ERROR, STATUS_ARRAY_ERROR};
  endfunction

  task automatic check_record(address_t address, logic [CTL_DATA_WIDTH-1:0] data,
                              output logic failed);
    completion_t record;
    job_info_t info;
    seq_t seq = write_seq;
    status_e natural_status;
    logic natural_allowed;
    logic aborted_allowed;
    logic [31:0] natural_tag;
    record = completion_t'(data[$bits(completion_t)-1:0]);
    failed = !(record.status inside {STATUS_OK, STATUS_OK_FLAGGED});
    if (address !== complete_base + address_t'(32 * int'(seq[15:0]
        & ((16'd1 << ring.complete_log2_size) - 1'b1)))) begin
      $fatal(1, "record %0d written at %h", seq, address);
    end
    if (seq - ring.complete_head >= 32'd1 << ring.complete_log2_size) begin
      $fatal(1, "record %0d written into a full completion ring", seq);
    end
    if (!job_info.exists(seq)) $fatal(1, "record %0d for a job never posted", seq);
    info = job_info[seq];
    if (info.record_seen) $fatal(1, "record %0d written twice", seq);
    job_info[seq].record_seen = 1'b1;
    if (data[CTL_DATA_WIDTH-1:160] !== '0 || record.reserved_cause !== '0
        || record.reserved_status !== '0) begin
      $fatal(1, "record %0d reserved bits %h", seq, data);
    end
    if (record.seq !== seq) $fatal(1, "record seq %0d, expected %0d", record.seq, seq);
    if ($test$plusargs("records")) begin
      $display("record %0d status %0d causes %b tag %h", seq, record.status, record.invalid_cause,
               record.tag);
    end

    // outcome without a software abort
    natural_tag = info.words[11];
    if (!info.expect_valid) natural_status = STATUS_INVALID;
    else if (no_work(info.words)) natural_status = STATUS_OK;
    else if (info.error_edge >= 0) natural_status = info.error_status;
    else if (info.write_failed) natural_status = STATUS_WRITE_ERROR;
    else if (info.flagged != 0) natural_status = STATUS_OK_FLAGGED;
    else natural_status = STATUS_OK;

    // a software abort wins unless an error came at an earlier edge, and a queue abort may meet
    // the commit of a job that had already finished
    aborted_allowed = info.abort_taken || info.held || info.queue_aborted;
    natural_allowed = !info.abort_taken && !info.held && !info.queue_aborted;
    if (info.queue_aborted && !info.queue_unfetched && !info.abort_taken && !info.held) begin
      natural_allowed = info.started ? info.sim_done_edge <= info.queue_edge
          : !info.expect_valid || no_work(info.words);
    end
    if (info.error_edge >= 0) begin
      if (info.abort_taken && info.error_edge <= info.abort_edge) natural_allowed = 1'b1;
      if (info.abort_taken && info.error_edge < info.abort_edge) aborted_allowed = 1'b0;
      if (info.queue_aborted && info.error_edge <= info.queue_edge) natural_allowed = 1'b1;
      if (info.queue_aborted && !info.abort_taken && info.error_edge < info.queue_edge) begin
        aborted_allowed = 1'b0;
      end
    end

    if (record.status == natural_status && natural_allowed) begin
      if (record.tag !== natural_tag) $fatal(1, "record %0d tag %h", seq, record.tag);
      if (record.invalid_cause !== 8'(natural_status == STATUS_INVALID ? info.cause : '0)) begin
        $fatal(1, "record %0d causes %b, expected %b", seq, record.invalid_cause, info.cause);
      end
    end else if (record.status == STATUS_ABORTED && aborted_allowed) begin
      if (record.tag !== (info.held || info.queue_unfetched ? 32'h0 : natural_tag)) begin
        $fatal(1, "aborted record %0d tag %h", seq, record.tag);
      end
      if (record.invalid_cause !== '0) $fatal(1, "aborted record %0d with causes", seq);
    end else begin
      $fatal(1, "record %0d status %0d (natural %0d allowed %b, aborted allowed %b)", seq,
             record.status, natural_status, natural_allowed, aborted_allowed);
    end
    // a scatter-add or adagrad job that ran to its end reports its bag count, and an adagrad job
    // of no positions does so without starting
    if ((info.started && info.words[0][24:23] == 2'd1) || info.words[0][24:23] == 2'd2) begin
      info.written = record.status inside {STATUS_OK, STATUS_OK_FLAGGED, STATUS_WRITE_ERROR}
          ? int'(info.words[1]) : 0;
    end
    if (record.flagged_rows !== 32'(info.flagged)
        || record.bags_written !== 32'(info.written)) begin
      $fatal(1, "record %0d counts %0d %0d, expected %0d %0d", seq, record.flagged_rows,
             record.bags_written, info.flagged, info.written);
    end
    if (info.started && !info.sim_done) $fatal(1, "record %0d before its job ended", seq);
    if (record.status == STATUS_INVALID)
      logs_expected.push_back(int'(LOG_INVALID) << 8 | 32'(record.invalid_cause));
    if (abort_status(record.status))
      logs_expected.push_back(int'(LOG_ABORT) << 8 | int'(record.status));
  endtask

  // table snapshots

  initial begin
    table_port.request_ready = 1'b0;
    table_port.response_valid = 1'b0;
    table_port.response = '0;
    forever begin
      @(negedge clk);
      table_port.response_valid = 1'b0;
      table_port.request_ready  = rst_n && $urandom_range(99) < ready_chance;
      if (table_port.request_valid && table_port.request_ready) begin
        automatic logic [TABLE_ID_WIDTH-1:0] table_number = table_port.request_table;
        @(negedge clk);
        table_port.request_ready = 1'b0;
        repeat ($urandom_range(
            2
        )) begin
          if (table_port.request_valid) $fatal(1, "second snapshot before the response");
          @(negedge clk);
        end
        table_port.response_valid = rst_n;
        table_port.response = tables[table_number];
      end
    end
  end

  // streamer, ports and writer

  typedef struct {
    logic running;
    seq_t seq;
    int bags;
    int sent;
    int open;
    logic done_sent;
    logic error_sent;
    int error_at;
    int hold_until;
    logic scatter;
    logic adagrad;
    logic [1:0] ports_done;
  } sim_t;

  sim_t sim[JOB_SLOTS];
  seq_t last_started;

  always @(posedge clk) begin
    // the pulse comes with the first cycle of the start request
    if (rst_n && cache_invalidate) begin
      automatic job_t job = jobs.job[jobs.start_slot];
      invalidates++;
      if (!jobs.start_valid || !writes_rows(
              job
          ) || job_info[job.seq].started || job_info[job.seq].invalidated) begin
        $fatal(1, "invalidate pulse without a scatter start");
      end
      job_info[job.seq].invalidated = 1'b1;
    end
    if (rst_n && jobs.start_valid && jobs.start_ready) begin
      automatic slot_t slot = jobs.start_slot;
      automatic job_t job = jobs.job[slot];
      automatic job_info_t info;
      if (!job_info.exists(job.seq)) $fatal(1, "start of unknown job %0d", job.seq);
      info = job_info[job.seq];
      if (jobs_started != 0 && job.seq - last_started > 32'h7FFF_FFFF) begin
        $fatal(1, "job %0d started after job %0d", job.seq, last_started);
      end
      if (!info.expect_valid) $fatal(1, "invalid job %0d started", job.seq);
      if (info.held) $fatal(1, "held job %0d started", job.seq);
      if (info.queue_aborted && !info.read) $fatal(1, "unread job %0d started", job.seq);
      if (sim[slot].running) $fatal(1, "slot %0d started twice", slot);
      // job fields from the descriptor and the table
      if (job.table_desc !== tables[info.words[0][9:0]] || job.pool !== info.words[0][17:16]
          || job.output_format !== info.words[0][19:18] || job.index64 !== info.words[0][20]
          || job.range_rule !== info.words[0][21] || job.irq_on_completion !== info.words[0][22]
          || job.scatter !== (info.words[0][24:23] == 2'd1)
          || job.adagrad !== (info.words[0][24:23] == 2'd2) || job.positions !== info.words[12]
          || job.learning_rate !== info.words[13] || job.epsilon !== info.words[14]
          || job.bags !== info.words[1] || job.index_base !== {info.words[3][15:0], info.words[2]}
          || job.offset_base !== {info.words[5][15:0], info.words[4]}
          || job.weight_base !== {info.words[7][15:0], info.words[6]}
          || job.output_base !== {info.words[9][15:0], info.words[8]}
          || job.output_stride !== info.words[10] || job.tag !== info.words[11]) begin
        $fatal(1, "job %0d fields in slot %0d", job.seq, slot);
      end
      // a scatter-add job runs alone, with the invalidate pulse of its start
      for (int other = 0; other < JOB_SLOTS; other++) begin
        if (other != int'(slot) && jobs.active[other] && (writes_rows(
                job
            ) || writes_rows(
                jobs.job[other]
            ))) begin
          $fatal(1, "job %0d started beside job %0d in slot %0d", job.seq, jobs.job[other].seq,
                 other);
        end
      end
      if (writes_rows(job) && !info.invalidated)
        $fatal(1, "scatter or adagrad job %0d started without invalidate", job.seq);
      if (writes_rows(job)) scatter_starts++;
      if (job.adagrad) adagrad_starts++;
      job_info[job.seq].started = 1'b1;
      job_info[job.seq].slot = slot;
      last_started = job.seq;
      jobs_started++;
      sim[slot].running = 1'b1;
      sim[slot].seq = job.seq;
      sim[slot].bags = job.adagrad ? 1 + int'(job.positions % 4) : int'(job.bags);
      sim[slot].sent = 0;
      sim[slot].open = 0;
      sim[slot].done_sent = 1'b0;
      sim[slot].error_sent = 1'b0;
      sim[slot].error_at = $urandom_range(99) < error_chance ? $urandom_range(int'(job.bags)) : -1;
      sim[slot].hold_until = cycle + hold_jobs;
      sim[slot].scatter = writes_rows(job);
      sim[slot].adagrad = job.adagrad;
      sim[slot].ports_done = '0;
    end
  end

  task automatic clear_events();
    events_streamer.bags_sent = '0;
    events_streamer.bags_discarded = '0;
    events_streamer.bags_written = '0;
    events_streamer.rows_flagged = '0;
    events_streamer.index_error = '0;
    events_streamer.read_error = '0;
    events_streamer.write_error = '0;
    events_streamer.stream_done = '0;
    events_streamer.offset_error = '0;
    events_streamer.array_error = '0;
    events_streamer.port_done = '0;
    events_port0.bags_sent = '0;
    events_port0.bags_discarded = '0;
    events_port0.bags_written = '0;
    events_port0.rows_flagged = '0;
    events_port0.index_error = '0;
    events_port0.read_error = '0;
    events_port0.write_error = '0;
    events_port0.stream_done = '0;
    events_port0.offset_error = '0;
    events_port0.array_error = '0;
    events_port0.port_done = '0;
    events_port1.bags_sent = '0;
    events_port1.bags_discarded = '0;
    events_port1.bags_written = '0;
    events_port1.rows_flagged = '0;
    events_port1.index_error = '0;
    events_port1.read_error = '0;
    events_port1.write_error = '0;
    events_port1.stream_done = '0;
    events_port1.offset_error = '0;
    events_port1.array_error = '0;
    events_port1.port_done = '0;
    events_writer.bags_sent = '0;
    events_writer.bags_discarded = '0;
    events_writer.bags_written = '0;
    events_writer.rows_flagged = '0;
    events_writer.index_error = '0;
    events_writer.read_error = '0;
    events_writer.write_error = '0;
    events_writer.stream_done = '0;
    events_writer.offset_error = '0;
    events_writer.array_error = '0;
    events_writer.port_done = '0;
  endtask

  // one step of every running job, sampled at the next edge
  initial begin
    clear_events();
    jobs.start_ready = 1'b0;
    forever begin
      @(negedge clk);
      clear_events();
      jobs.start_ready = rst_n && $urandom_range(99) < start_ready_chance;
      if (!rst_n) begin
        for (int slot = 0; slot < JOB_SLOTS; slot++) sim[slot].running = 1'b0;
        continue;
      end
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        automatic seq_t seq = sim[slot].seq;
        automatic logic stopped;
        if (!sim[slot].running) continue;
        if (!jobs.active[slot]) $fatal(1, "slot %0d freed while its job runs", slot);
        if (cycle < sim[slot].hold_until) continue;
        stopped = jobs.aborted[slot];
        // bags sent
        if (!stopped && sim[slot].sent < sim[slot].bags && $urandom_range(bag_delay_max) == 0) begin
          automatic
          int
          count = sim[slot].bags - sim[slot].sent >= 2 && $urandom_range(
              1
          ) == 1 ? 2 : 1;
          sim[slot].sent += count;
          // bags of a scatter-add job never reach the output writer, and the engine must not
          // wait for them whether or not the streamer counts them
          if (!sim[slot].scatter) begin
            events_streamer.bags_sent[slot] = 3'(count);
            sim[slot].open += count;
          end else if (!sim[slot].adagrad && $urandom_range(1) == 0) begin
            events_streamer.bags_sent[slot] = 3'(count);
          end
        end
        // bags closed, discarded once the job is aborted
        if (sim[slot].open > 0 && $urandom_range(close_delay_max) == 0) begin
          automatic int count = sim[slot].open >= 3 ? $urandom_range(3, 1) : 1;
          automatic int source = $urandom_range(2);
          if (stopped && $urandom_range(3) != 0) begin
            if (source == 0) events_port0.bags_discarded[slot] = 3'(count);
            else events_port1.bags_discarded[slot] = 3'(count);
          end else begin
            events_writer.bags_written[slot] = 3'(count);
            job_info[seq].written += count;
            if ($urandom_range(99) < write_error_chance) begin
              events_writer.write_error[slot] = 1'b1;
              job_info[seq].write_failed = 1'b1;
            end
          end
          sim[slot].open -= count;
        end
        // flagged rows
        if (!stopped && $urandom_range(99) < flag_chance) begin
          automatic int count = $urandom_range(3, 1);
          case ($urandom_range(
              2
          ))
            0: events_streamer.rows_flagged[slot] = 3'(count);
            1: events_port0.rows_flagged[slot] = 3'(count);
            default: events_port1.rows_flagged[slot] = 3'(count);
          endcase
          job_info[seq].flagged += count;
        end
        // one error under the abort rule, or an array or offset error
        if (!sim[slot].error_sent && sim[slot].error_at >= 0 && sim[slot].sent >= sim[slot].error_at
            && !sim[slot].done_sent) begin
          automatic status_e status;
          sim[slot].error_sent = 1'b1;
          case ($urandom_range(
              4
          ))
            0: begin
              events_streamer.index_error[slot] = 1'b1;
              status = STATUS_INDEX_ERROR;
            end
            1: begin
              events_port0.read_error[slot] = 1'b1;
              status = STATUS_READ_ERROR;
            end
            2: begin
              events_port1.read_error[slot] = 1'b1;
              status = STATUS_READ_ERROR;
            end
            3: begin
              events_streamer.offset_error[slot] = 1'b1;
              status = STATUS_OFFSET_ERROR;
            end
            default: begin
              events_streamer.array_error[slot] = 1'b1;
              status = STATUS_ARRAY_ERROR;
            end
          endcase
          if (!jobs.aborted[slot] && job_info[seq].error_edge < 0) begin
            job_info[seq].error_status = status;
            job_info[seq].error_edge   = cycle + 1;
          end
        end
        // row write errors of a scatter-add job, also after an abort
        if (sim[slot].scatter && sim[slot].ports_done != '1 && $urandom_range(
                99
            ) < write_error_chance) begin
          if ($urandom_range(1) == 0 && !sim[slot].ports_done[0]) begin
            events_port0.write_error[slot] = 1'b1;
            job_info[seq].write_failed = 1'b1;
          end else if (!sim[slot].ports_done[1]) begin
            events_port1.write_error[slot] = 1'b1;
            job_info[seq].write_failed = 1'b1;
          end
        end
        // each port drains a scatter-add job after its end of stream
        if (sim[slot].scatter && (sim[slot].sent == sim[slot].bags || stopped)) begin
          for (int port = 0; port < 2; port++) begin
            if (!sim[slot].ports_done[port] && $urandom_range(close_delay_max + 2) == 0) begin
              if (port == 0) events_port0.port_done[slot] = 1'b1;
              else events_port1.port_done[slot] = 1'b1;
              sim[slot].ports_done[port] = 1'b1;
            end
          end
        end
        // end of stream once nothing more will be sent
        if (!sim[slot].done_sent && (sim[slot].sent == sim[slot].bags || stopped)) begin
          events_streamer.stream_done[slot] = 1'b1;
          sim[slot].done_sent = 1'b1;
        end
        if (sim[slot].done_sent && sim[slot].open == 0
            && (!sim[slot].scatter || sim[slot].ports_done == '1)) begin
          sim[slot].running = 1'b0;
          job_info[seq].sim_done = 1'b1;
          job_info[seq].sim_done_edge = cycle + 1;
        end
      end
    end
  end

  // completion consumer and log monitor

  initial begin
    logic enabled_before;
    ring.complete_head = '0;
    enabled_before = 1'b0;
    forever begin
      @(negedge clk);
      // CQ_HEAD write rules: only while enabled, forward and up to CQ_TAIL. The old CQ_TAIL
      // still shows in the cycle the ring is enabled, so that cycle is skipped.
      if (!rst_n || consumer_stop || !ring.enable || !enabled_before) begin
        enabled_before = rst_n && ring.enable;
        continue;
      end
      if (ring.complete_head != ring.complete_tail && $urandom_range(consumer_lag_max) == 0) begin
        ring.complete_head = ring.complete_head +
            32'($urandom_range(int'(ring.complete_tail - ring.complete_head), 1));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && log.valid) logs_seen.push_back(log.entry);
  end

  // software side

  // the netlist of the gate-level check keeps none of these names
  task automatic show_state();
`ifndef MK_NETLIST
    $display("cycle %0d posted %0d tail %0d head %0d fetch %0d check %0d retire %0d ctail %0d",
             cycle, posted, ring.submit_tail, dut.head_seq, dut.fetch_seq, dut.check_seq,
             dut.retire_seq, dut.complete_tail);
    $display("  stage %0d active %b aborted %b reads %0d buffers %0d arvalid %b halted %b",
             dut.stage, jobs.active, jobs.aborted, dut.reads_outstanding, dut.buffers_used,
             dut.arvalid, dut.halted);
    for (int entry = 0; entry < 8; entry++) begin
      $display("  entry %0d state %0d marked %b slot %0d status %0d", entry,
               dut.window[entry].state, dut.window[entry].marked, dut.window[entry].slot,
               dut.window[entry].status);
    end
`else
    $display("cycle %0d posted %0d tail %0d head %0d ctail %0d active %b aborted %b", cycle, posted,
             ring.submit_tail, ring.submit_head, ring.complete_tail, jobs.active, jobs.aborted);
`endif
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      $display("  sim %0d running %b seq %0d bags %0d sent %0d open %0d done %b", slot,
               sim[slot].running, sim[slot].seq, sim[slot].bags, sim[slot].sent, sim[slot].open,
               sim[slot].done_sent);
    end
  endtask

  task automatic post_job(input logic [15:0][31:0] words);
    job_info_t info;
    int ring_index = int'(posted[15:0] & ((16'd1 << ring.submit_log2_size) - 1'b1));
    int start = cycle;
    if (posted - ring.submit_head >= 32'd1 << ring.submit_log2_size) ring.submit_tail = posted;
    while (posted - ring.submit_head >= 32'd1 << ring.submit_log2_size) begin
      @(negedge clk);
      if (cycle - start > TEST_TIMEOUT) begin
        show_state();
        $fatal(1, "submission ring never drained");
      end
    end
    words[11] = $urandom;
    info.words = words;
    info.started = 1'b0;
    info.slot = '0;
    info.read = 1'b0;
    info.read_edge = 0;
    info.sim_done = 1'b0;
    info.sim_done_edge = 0;
    info.written = 0;
    info.flagged = 0;
    info.write_failed = 1'b0;
    info.abort_taken = 1'b0;
    info.abort_edge = 0;
    info.held = 1'b0;
    info.held_edge = 0;
    info.queue_aborted = 1'b0;
    info.queue_unfetched = 1'b0;
    info.queue_edge = 0;
    info.record_seen = 1'b0;
    info.invalidated = 1'b0;
    info.cause = reference_causes(words);
    info.expect_valid = info.cause == '0;
    info.error_edge = -1;
    info.error_status = STATUS_OK;
    job_info[posted] = info;
    memory[submit_base+address_t'(64*ring_index)] = words[7:0];
    memory[submit_base+address_t'(64*ring_index+32)] = words[15:8];
    posted++;
  endtask

  task automatic ring_doorbell();
    ring.submit_tail = posted;
  endtask

  task automatic post_jobs(input int count, input int bags_max, input int broken_chance);
    for (int index = 0; index < count; index++) begin
      post_job($urandom_range(99) < broken_chance ? broken_descriptor(bags_max) : random_descriptor(
               bags_max));
      if ($urandom_range(3) == 0) ring_doorbell();
    end
    ring_doorbell();
  endtask

  // abort at the next edge and return the result
  task automatic send_abort(input logic queue, input seq_t seq, output abort_result_e result);
    seq_t head_at_edge;
    seq_t tail_at_edge;
    logic [2:0] held_at_edge;
    logic already_held;
    logic [JOB_SLOTS-1:0] active_at_edge;
    abort_request.valid = 1'b1;
    abort_request.queue = queue;
    abort_request.seq = seq;
    head_at_edge = ring.submit_head;
    tail_at_edge = ring.submit_tail;
    held_at_edge = abort_request.held_count;
    active_at_edge = jobs.active;
    already_held = job_info.exists(seq) && job_info[seq].held;
    @(negedge clk);
    if (!abort_request.ready) $fatal(1, "abort not answered in one cycle");
    result = abort_request.result;
    // the transfer completes at the next edge
    @(negedge clk);
    abort_request.valid = 1'b0;
    if (queue) begin
      if (result != ABORT_TAKEN) $fatal(1, "queue abort result %0d", result);
      for (seq_t job = write_seq; job != tail_at_edge; job++) begin
        if (!job_info.exists(job) || job_info[job].record_seen || job_info[job].queue_aborted)
          continue;
        job_info[job].queue_aborted = 1'b1;
        job_info[job].queue_edge = cycle;
        if (job - head_at_edge < tail_at_edge - head_at_edge) job_info[job].queue_unfetched = 1'b1;
      end
      return;
    end
    // the outcome against the ring position at the edge
    if (seq - head_at_edge < tail_at_edge - head_at_edge) begin
      automatic
      abort_result_e
      expected = already_held || held_at_edge < 3'(HELD_ABORTS) ? ABORT_HELD : ABORT_REJECTED;
      if (result != expected)
        $fatal(1, "abort of unfetched %0d: %0d, expected %0d", seq, result, expected);
      if (result == ABORT_HELD) begin
        job_info[seq].held = 1'b1;
        if (!already_held) job_info[seq].held_edge = cycle;
      end
    end else if (job_info.exists(seq) && head_at_edge - seq - 32'd1 < 32'd16) begin
      // fetched: taken unless committed
      if (result == ABORT_TAKEN) begin
        if (job_info[seq].record_seen) $fatal(1, "abort of written job %0d taken", seq);
        job_info[seq].abort_taken = 1'b1;
        job_info[seq].abort_edge  = cycle;
      end else if (result == ABORT_IGNORED) begin
        if (job_info[seq].started && active_at_edge[job_info[seq].slot] && !job_info[seq].sim_done
            && !job_info[seq].record_seen) begin
          $fatal(1, "abort of running job %0d ignored", seq);
        end
      end else begin
        $fatal(1, "abort of fetched %0d: %0d", seq, result);
      end
    end else if (result != ABORT_IGNORED) begin
      $fatal(1, "abort of %0d outside the ring: %0d", seq, result);
    end
  endtask

  task automatic wait_records(input int limit = TEST_TIMEOUT);
    int start = cycle;
    while (write_seq != posted || ring.complete_tail != posted || busy) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        show_state();
        $fatal(1, "records %0d of %0d after %0d cycles (busy %b)", write_seq, posted, limit, busy);
      end
    end
  endtask

  task automatic wait_halted();
    int start = cycle;
    while (!ring.halted) begin
      @(negedge clk);
      if (cycle - start > TEST_TIMEOUT) $fatal(1, "queue never halted");
    end
  endtask

  task automatic wait_idle();
    int start = cycle;
    while (ring.busy) begin
      @(negedge clk);
      if (cycle - start > TEST_TIMEOUT) begin
        show_state();
        $fatal(1, "engine never went idle");
      end
    end
  endtask

  task automatic check_logs();
    int expected[$] = logs_expected;
    foreach (logs_seen[index]) begin
      automatic log_entry_t entry = logs_seen[index];
      automatic int key;
      automatic int found[$];
      if (entry.source !== SOURCE_JOB_ENGINE) $fatal(1, "log source %0d", entry.source);
      if (entry.code == LOG_RING) continue;
      key   = int'(entry.code) << 8 | int'(entry.detail[7:0]);
      found = expected.find_first_index(item) with (item == key);
      if (found.size() == 0) $fatal(1, "unexpected log entry %h", entry);
      expected.delete(found[0]);
    end
    if (expected.size() != 0) $fatal(1, "%0d log entries missing", expected.size());
  endtask

  task automatic configure_ring(input int submit_log2, input int complete_log2);
    submit_base = {16'($urandom_range(255)), $urandom} & ~48'h3F;
    complete_base = {16'($urandom_range(255)), $urandom} & ~48'h1F;
    ring.submit_base = submit_base;
    ring.complete_base = complete_base;
    ring.submit_log2_size = 5'(submit_log2);
    ring.complete_log2_size = 5'(complete_log2);
    ring.submit_tail = '0;
    ring.complete_head = '0;
    ring.enable = 1'b1;
    posted = '0;
    write_seq = '0;
    halt_possible = 1'b0;
    expected_fetch = '0;
    jobs_started = 0;
    job_info.delete();
    logs_expected.delete();
    logs_seen.delete();
  endtask

  task automatic enable_ring(input int submit_log2, input int complete_log2);
    ring.enable = 1'b0;
    @(negedge clk);
    configure_ring(submit_log2, complete_log2);
    @(negedge clk);
    @(negedge clk);
    if (ring.submit_head !== '0 || ring.complete_tail !== '0 || ring.halted) begin
      $fatal(1, "ring pointers after enable");
    end
  endtask

  task automatic disable_ring();
    if (ring.busy) $fatal(1, "disable while busy");
    ring.enable = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic default_knobs();
    read_latency_max = 20;
    write_latency_max = 20;
    ready_chance = 70;
    start_ready_chance = 60;
    consumer_lag_max = 8;
    consumer_stop = 1'b0;
    bag_delay_max = 3;
    close_delay_max = 4;
    error_chance = 0;
    flag_chance = 0;
    write_error_chance = 0;
    hold_jobs = 0;
    scatter_chance = 0;
    read_error_armed = 1'b0;
    write_error_armed = 1'b0;
  endtask

  // tests

  task automatic test_basic();
    test_name = "basic";
    default_knobs();
    enable_ring(4, 4);
    post_jobs(40, 6, 0);
    wait_records();
    check_logs();
    if (jobs_started == 0) $fatal(1, "no job started");
    disable_ring();
  endtask

  task automatic test_order_and_prefetch();
    int most_fetched;
    test_name = "order_and_prefetch";
    default_knobs();
    enable_ring(5, 5);
    // the oldest job runs long, the others finish early and wait for it
    hold_jobs = 400;
    for (int job = 0; job < 12; job++) post_job(busy_descriptor(3));
    ring_doorbell();
    most_fetched = 0;
    repeat (300) begin
      @(negedge clk);
      if (int'(ring.submit_head) > most_fetched) most_fetched = int'(ring.submit_head);
      if (write_seq != 0) begin
        show_state();
        $fatal(1, "record written while the first job runs");
      end
    end
    if (most_fetched != 6) begin
      $fatal(1, "%0d descriptors fetched with every slot held", most_fetched);
    end
    hold_jobs = 0;
    wait_records();
    // records in ring order after out-of-order finishes
    hold_jobs = 0;
    for (int job = 0; job < 8; job++) begin
      post_job(busy_descriptor(job == 0 ? 20 : 1));
    end
    bag_delay_max = 2;
    ring_doorbell();
    wait_records();
    check_logs();
    disable_ring();
  endtask

  task automatic test_invalid();
    test_name = "invalid";
    default_knobs();
    enable_ring(6, 6);
    post_jobs(60, 4, 60);
    wait_records();
    check_logs();
    // a long job ahead of invalid descriptors keeps their records waiting
    hold_jobs = 300;
    post_job(busy_descriptor(2));
    for (int job = 0; job < 5; job++) post_job(broken_descriptor(2));
    ring_doorbell();
    repeat (200) begin
      @(negedge clk);
      if (write_seq != posted - 6) $fatal(1, "invalid record written ahead of an older job");
    end
    hold_jobs = 0;
    wait_records();
    // zero bags and the address limit at and below 2^48
    tables[VALID_TABLES-1].base = 48'hFFFF_FFFF_F000;
    tables[VALID_TABLES-1].rows = 48'd16;
    tables[VALID_TABLES-1].pitch = 16'h100;
    tables[VALID_TABLES-1].dim = 11'd8;
    tables[VALID_TABLES-1].format = FORMAT_FP32;
    for (int rows = 16; rows >= 15; rows--) begin
      tables[VALID_TABLES-1].rows = 48'(rows);
      for (int job = 0; job < 2; job++) begin
        logic [15:0][31:0] words = random_descriptor(0);
        words[0][9:0] = 10'(VALID_TABLES - 1);
        words[10] = 32'd64;
        post_job(words);
        if (job_info[posted-1].cause != (rows == 16 ? 6'b010000 : 6'b000000)) begin
          $fatal(1, "address limit case built wrong");
        end
      end
      ring_doorbell();
      wait_records();
    end
    check_logs();
    tables[VALID_TABLES-1] = random_table(1'b1);
    disable_ring();
  endtask

  task automatic test_completion_full();
    test_name = "completion_full";
    default_knobs();
    enable_ring(4, 1);
    consumer_stop = 1'b1;
    post_jobs(10, 3, 0);
    repeat (600) @(negedge clk);
    if (ring.complete_tail !== 32'd2) $fatal(1, "%0d records in a ring of two", ring.complete_tail);
    begin
      logic held_slot = 1'b0;
      for (seq_t seq = 2; seq < 6; seq++) begin
        if (job_info[seq].expect_valid && job_info[seq].words[1] != 0) held_slot = 1'b1;
      end
      if (held_slot && jobs.active == '0) $fatal(1, "finished jobs left their slots");
    end
    consumer_stop = 1'b0;
    wait_records();
    // the consumer lags behind all along
    consumer_lag_max = 60;
    post_jobs(30, 3, 10);
    wait_records();
    check_logs();
    disable_ring();
  endtask

  task automatic test_job_errors();
    test_name = "job_errors";
    default_knobs();
    enable_ring(5, 3);
    error_chance = 50;
    flag_chance = 10;
    write_error_chance = 5;
    scatter_chance = 20;
    post_jobs(80, 8, 5);
    wait_records();
    check_logs();
    disable_ring();
  endtask

  // abort at every offset around the commit of a job
  task automatic test_abort_at_commit();
    abort_result_e result;
    int taken;
    int ignored;
    test_name = "abort_at_commit";
    default_knobs();
    enable_ring(4, 4);
    close_delay_max = 0;
    bag_delay_max = 0;
    ready_chance = 100;
    start_ready_chance = 100;
    taken = 0;
    ignored = 0;
    for (int offset = -4; offset <= 4; offset++) begin
      seq_t seq = posted;
      post_job(random_descriptor(0));
      job_info[seq].words[1] = 32'd2;
      memory[submit_base+address_t'(64*int'(seq[3:0]))] = job_info[seq].words[7:0];
      ring_doorbell();
      while (!job_info[seq].sim_done) @(negedge clk);
      // the job finished at sim_done_edge and commits from the next edge
      while (cycle < job_info[seq].sim_done_edge + offset) @(negedge clk);
      send_abort(1'b0, seq, result);
      if (offset < 0 && result != ABORT_TAKEN) $fatal(1, "abort before commit %0d", result);
      if (offset > 2 && result != ABORT_IGNORED) $fatal(1, "abort after commit %0d", result);
      if (result == ABORT_TAKEN) taken++;
      if (result == ABORT_IGNORED) ignored++;
      wait_records();
    end
    if (taken == 0 || ignored == 0) $fatal(1, "commit race not met (%0d, %0d)", taken, ignored);
    check_logs();
    disable_ring();
  endtask

  task automatic test_abort_unfetched();
    abort_result_e result;
    test_name = "abort_unfetched";
    default_knobs();
    enable_ring(4, 4);
    // hold every slot so later descriptors stay unfetched
    hold_jobs = 500;
    for (int job = 0; job < 12; job++) post_job(busy_descriptor(2));
    ring_doorbell();
    repeat (60) @(negedge clk);
    if (ring.submit_head > 32'd8) $fatal(1, "too many fetched");
    // four held, the fifth rejected, repeats of a held one still held
    send_abort(1'b0, 32'd11, result);
    send_abort(1'b0, 32'd10, result);
    send_abort(1'b0, 32'd11, result);
    send_abort(1'b0, 32'd9, result);
    send_abort(1'b0, 32'd8, result);
    if (abort_request.held_count !== 3'd4 || !abort_request.held_full) $fatal(1, "held count");
    send_abort(1'b0, 32'd9, result);
    if (result != ABORT_HELD) $fatal(1, "held again");
    send_abort(1'b0, 32'd7, result);
    if (result != ABORT_REJECTED && int'(ring.submit_head) <= 7) $fatal(1, "fifth held abort");
    // not posted, and far away
    send_abort(1'b0, 32'd12, result);
    send_abort(1'b0, 32'h8000_0000, result);
    // a running job
    send_abort(1'b0, 32'd1, result);
    if (result != ABORT_TAKEN) $fatal(1, "running job abort %0d", result);
    hold_jobs = 0;
    wait_records();
    if (abort_request.held_count !== '0) $fatal(1, "held aborts left");
    // abort of a committed job
    send_abort(1'b0, 32'd2, result);
    if (result != ABORT_IGNORED) $fatal(1, "abort of a written job %0d", result);
    check_logs();
    // held aborts are dropped with the ring disabled
    running = 1'b0;
    post_jobs(2, 1, 0);
    repeat (10) @(negedge clk);
    send_abort(1'b0, posted - 1, result);
    if (result != ABORT_HELD || abort_request.held_count !== 3'd1) $fatal(1, "hold before disable");
    disable_ring();
    running = 1'b1;
    if (abort_request.held_count !== '0) $fatal(1, "held aborts kept while disabled");
  endtask

  task automatic test_queue_abort();
    abort_result_e result;
    test_name = "queue_abort";
    default_knobs();
    enable_ring(4, 4);
    hold_jobs = 300;
    post_jobs(12, 4, 10);
    repeat (80) @(negedge clk);
    send_abort(1'b0, 32'd10, result);
    // the queue abort and a doorbell in the same cycle: the new jobs run normally
    fork
      send_abort(1'b1, 32'd0, result);
      begin
        @(negedge clk);
        for (int job = 0; job < 3; job++) post_job(random_descriptor(3));
        ring_doorbell();
      end
    join
    hold_jobs = 0;
    wait_records();
    for (seq_t seq = 12; seq < 15; seq++) begin
      if (job_info[seq].queue_aborted) $fatal(1, "job %0d posted after the abort was aborted", seq);
    end
    check_logs();
    disable_ring();
  endtask

  task automatic test_read_error();
    abort_result_e result;
    test_name = "read_error";
    default_knobs();
    enable_ring(4, 4);
    hold_jobs = 200;
    read_error_armed = 1'b1;
    read_error_seq = 32'd5;
    post_jobs(10, 3, 0);
    wait_halted();
    repeat (20) @(negedge clk);
    hold_jobs = 0;
    // jobs in the slots run to their end without records, and the engine goes idle
    wait_idle();
    begin
      int rings = 0;
      foreach (logs_seen[index]) begin
        if (logs_seen[index].code == LOG_RING) begin
          rings++;
          if (logs_seen[index].detail !== 64'(submit_base + 48'd5 * 48'd64)) begin
            $fatal(1, "halt log detail %h", logs_seen[index].detail);
          end
        end
      end
      if (rings != 1) $fatal(1, "%0d ring logs", rings);
    end
    if (write_seq > 32'd5 || ring.complete_tail > 32'd5) $fatal(1, "records after the halt");
    if (descriptor_read.arvalid) $fatal(1, "fetch while halted");
    read_error_armed = 1'b0;
    disable_ring();
    enable_ring(4, 4);
    post_jobs(10, 3, 0);
    wait_records();
    check_logs();
    disable_ring();
    // a completion write error halts too
    enable_ring(4, 4);
    write_error_armed = 1'b1;
    write_error_seq   = 32'd3;
    post_jobs(10, 3, 0);
    wait_halted();
    wait_idle();
    if (ring.complete_tail !== 32'd3)
      $fatal(1, "complete tail %0d after write error", ring.complete_tail);
    write_error_armed = 1'b0;
    send_abort(1'b0, 32'd9, result);
    disable_ring();
  endtask

  task automatic test_random(input int rounds);
    abort_result_e result;
    test_name = "random";
    for (int round = 0; round < rounds; round++) begin
      default_knobs();
      read_latency_max = $urandom_range(60);
      write_latency_max = $urandom_range(60);
      ready_chance = $urandom_range(100, 20);
      start_ready_chance = $urandom_range(100, 20);
      consumer_lag_max = $urandom_range(40);
      bag_delay_max = $urandom_range(6);
      close_delay_max = $urandom_range(8);
      error_chance = $urandom_range(30);
      flag_chance = $urandom_range(10);
      write_error_chance = $urandom_range(3);
      scatter_chance = $urandom_range(30);
      enable_ring($urandom_range(5, 1), $urandom_range(5, 1));
      for (int batch = 0; batch < 8; batch++) begin
        post_jobs($urandom_range(10, 1), 10, 15);
        repeat ($urandom_range(
            200
        )) begin
          @(negedge clk);
          if ($urandom_range(60) == 0) begin
            send_abort(1'b0, posted - 32'($urandom_range(12)), result);
          end else if ($urandom_range(1500) == 0) begin
            send_abort(1'b1, 32'd0, result);
          end
          running = $urandom_range(30) != 0;
        end
        running = 1'b1;
      end
      wait_records();
      check_logs();
      disable_ring();
    end
  endtask

  function automatic table_desc_t table_of_format(row_format_e format);
    table_desc_t entry;
    do entry = random_table(1'b1); while (entry.format != format);
    return entry;
  endfunction

  function automatic logic [15:0][31:0] scatter_descriptor(int table_number, int pool, int bags);
    logic [15:0][31:0] words = random_descriptor(bags);
    int output_bytes;
    words[0][9:0] = 10'(table_number);
    words[0][17:16] = 2'(pool);
    words[0][23] = 1'b1;
    words[1] = 32'(bags);
    output_bytes = int'(tables[table_number].dim) * (words[0][19:18] == 2'd0 ? 4 : 2);
    words[10] = 32'((output_bytes + 3) / 4 * 4);
    return words;
  endfunction

  task automatic test_scatter();
    abort_result_e result;
    int starts;
    seq_t seq;
    test_name = "scatter";
    default_knobs();
    enable_ring(5, 5);
    tables[VALID_TABLES-2] = table_of_format(FORMAT_FP16);
    tables[VALID_TABLES-3] = table_of_format(FORMAT_INT8);
    tables[VALID_TABLES-4] = table_of_format(FORMAT_INT4);
    tables[VALID_TABLES-5] = table_of_format(FORMAT_FP32);

    // gather jobs on both sides of a scatter-add job, the older ones held in their slots
    starts = scatter_starts;
    hold_jobs = 300;
    for (int job = 0; job < 3; job++) post_job(busy_descriptor(3));
    post_job(scatter_descriptor(VALID_TABLES - 2, 0, 4));
    seq = posted - 1;
    for (int job = 0; job < 3; job++) post_job(busy_descriptor(3));
    ring_doorbell();
    repeat (250) begin
      @(negedge clk);
      if (job_info[seq].started) $fatal(1, "scatter job started beside held jobs");
    end
    hold_jobs = 0;
    wait_records();
    if (scatter_starts != starts + 1) $fatal(1, "scatter job not started");

    // descriptor checks: max pooling and quantized tables
    post_job(scatter_descriptor(VALID_TABLES - 2, 3, 2));
    if (job_info[posted-1].cause != 6'b100000) $fatal(1, "max pooling case built wrong");
    post_job(scatter_descriptor(VALID_TABLES - 3, 1, 2));
    if (job_info[posted-1].cause != 6'b000100) $fatal(1, "INT8 case built wrong");
    post_job(scatter_descriptor(VALID_TABLES - 4, 3, 2));
    if (job_info[posted-1].cause != 6'b100100) $fatal(1, "INT4 case built wrong");
    post_job(scatter_descriptor(VALID_TABLES - 5, 2, 2));
    if (job_info[posted-1].cause != '0) $fatal(1, "FP32 mean case built wrong");
    // a zero-bag job completes without a start
    post_job(scatter_descriptor(VALID_TABLES - 5, 0, 0));
    ring_doorbell();
    wait_records();
    if (scatter_starts != starts + 2) $fatal(1, "%0d scatter starts", scatter_starts - starts);

    // row write errors end in WRITE_ERROR with every bag reported
    write_error_chance = 40;
    flag_chance = 20;
    for (int job = 0; job < 6; job++) post_job(scatter_descriptor(VALID_TABLES - 5, 1, 5));
    ring_doorbell();
    wait_records();
    write_error_chance = 0;
    flag_chance = 0;

    // an abort of a running scatter-add job still waits for both ports
    hold_jobs = 100;
    post_job(scatter_descriptor(VALID_TABLES - 2, 0, 6));
    seq = posted - 1;
    post_job(busy_descriptor(2));
    ring_doorbell();
    while (!job_info[seq].started) @(negedge clk);
    send_abort(1'b0, seq, result);
    if (result != ABORT_TAKEN) $fatal(1, "abort of a scatter job %0d", result);
    hold_jobs = 0;
    wait_records();
    if (invalidates != scatter_starts)
      $fatal(1, "%0d invalidates for %0d scatter starts", invalidates, scatter_starts);
    check_logs();
    for (int table_number = VALID_TABLES - 5; table_number < VALID_TABLES - 1; table_number++) begin
      tables[table_number] = random_table(1'b1);
    end
    disable_ring();
  endtask

  function automatic logic [15:0][31:0] adagrad_descriptor(int table_number, int pool, int bags,
                                                           int positions);
    logic [15:0][31:0] words = scatter_descriptor(table_number, pool, bags);
    words[0][24:23] = 2'd2;
    words[12] = 32'(positions);
    return words;
  endfunction

  task automatic expect_causes(input logic [INVALID_CAUSES-1:0] cause, input string name);
    if (job_info[posted-1].cause != cause) begin
      $fatal(1, "%s case built wrong (%b)", name, job_info[posted-1].cause);
    end
  endtask

  task automatic test_adagrad();
    abort_result_e result;
    int starts;
    seq_t seq;
    logic [15:0][31:0] words;
    test_name = "adagrad";
    default_knobs();
    enable_ring(5, 5);
    tables[VALID_TABLES-2] = table_of_format(FORMAT_FP16);
    tables[VALID_TABLES-3] = table_of_format(FORMAT_INT8);
    tables[VALID_TABLES-4] = table_of_format(FORMAT_INT4);
    tables[VALID_TABLES-5] = table_of_format(FORMAT_BF16);
    tables[VALID_TABLES-6] = table_of_format(FORMAT_FP32);
    tables[VALID_TABLES-6].momentum_base = 48'h1002;
    tables[VALID_TABLES-7] = table_of_format(FORMAT_FP32);
    tables[VALID_TABLES-7].rows = 48'h100;
    tables[VALID_TABLES-7].momentum_base = 48'hFFFF_FFFF_FC00;
    tables[VALID_TABLES-8] = tables[VALID_TABLES-7];
    tables[VALID_TABLES-8].momentum_base = 48'hFFFF_FFFF_FBFC;

    // an adagrad job behind held gather jobs waits for them, and none starts beside it
    starts = adagrad_starts;
    hold_jobs = 300;
    for (int job = 0; job < 2; job++) post_job(busy_descriptor(3));
    post_job(adagrad_descriptor(VALID_TABLES - 2, 0, 4, 9));
    seq = posted - 1;
    for (int job = 0; job < 2; job++) post_job(busy_descriptor(3));
    ring_doorbell();
    repeat (250) begin
      @(negedge clk);
      if (job_info[seq].started) $fatal(1, "adagrad job started beside held jobs");
    end
    hold_jobs = 0;
    wait_records();
    if (adagrad_starts != starts + 1) $fatal(1, "adagrad job not started");

    // every invalid cause of an adagrad descriptor
    post_job(adagrad_descriptor(VALID_TABLES - 3, 0, 2, 5));
    expect_causes(6'b000100, "INT8");
    post_job(adagrad_descriptor(VALID_TABLES - 4, 1, 2, 5));
    expect_causes(6'b000100, "INT4");
    post_job(adagrad_descriptor(VALID_TABLES - 2, 2, 2, 5));
    expect_causes(6'b100000, "mean");
    post_job(adagrad_descriptor(VALID_TABLES - 5, 3, 2, 5));
    expect_causes(6'b100000, "max");
    words = adagrad_descriptor(VALID_TABLES - 5, 0, 2, 5);
    words[0][24:23] = 2'd3;
    post_job(words);
    expect_causes(6'b100000, "operation 3");
    words[0][25] = 1'b1;
    words[0][24:23] = 2'd2;
    post_job(words);
    expect_causes(6'b100000, "reserved control bit");
    post_job(adagrad_descriptor(VALID_TABLES - 6, 0, 2, 5));
    expect_causes(6'b001000, "momentum alignment");
    post_job(adagrad_descriptor(VALID_TABLES - 7, 1, 2, 5));
    expect_causes(6'b010000, "momentum end");
    post_job(adagrad_descriptor(VALID_TABLES - 8, 1, 2, 5));
    expect_causes(6'b000000, "momentum end just below 2^48");
    words = adagrad_descriptor(VALID_TABLES - 5, 0, 2, 5);
    words[0][20] = 1'b1;
    words[2][2] = 1'b1;
    post_job(words);
    expect_causes(6'b001000, "index alignment");
    words = adagrad_descriptor(VALID_TABLES - 5, 0, 2, 5);
    words[0][20] = 1'b1;
    words[4][2] = 1'b1;
    post_job(words);
    expect_causes(6'b001000, "bag-number alignment");
    words = adagrad_descriptor(VALID_TABLES - 5, 1, 2, 5);
    words[6][1] = 1'b1;
    post_job(words);
    expect_causes(6'b001000, "weight alignment");
    words = adagrad_descriptor(VALID_TABLES - 5, 0, 2, 5);
    words[10] = words[10] - 4;
    post_job(words);
    expect_causes(6'b001000, "gradient stride");
    words = adagrad_descriptor(VALID_TABLES - 5, 0, 2, 5);
    words[8][1] = 1'b1;
    post_job(words);
    expect_causes(6'b001000, "gradient base");
    for (int field = 0; field < 4; field++) begin
      words = adagrad_descriptor(VALID_TABLES - 5, 0, 2, 5);
      words[2*field+3][31] = 1'b1;
      post_job(words);
      expect_causes(6'b010000, "address high bits");
    end
    // an invalid job of zero positions is still invalid
    post_job(adagrad_descriptor(VALID_TABLES - 3, 0, 2, 0));
    expect_causes(6'b000100, "INT8 without positions");
    // zero positions commit at the check and report BAGS, and BAGS = 0 is valid
    post_job(adagrad_descriptor(VALID_TABLES - 5, 0, 7, 0));
    post_job(adagrad_descriptor(VALID_TABLES - 5, 1, 0, 0));
    post_job(adagrad_descriptor(VALID_TABLES - 5, 0, 0, 3));
    ring_doorbell();
    wait_records();
    if (adagrad_starts != starts + 3) $fatal(1, "%0d adagrad starts", adagrad_starts - starts);

    // flags and row write errors, and adagrad jobs between gather and scatter-add jobs
    write_error_chance = 30;
    flag_chance = 20;
    for (int job = 0; job < 8; job++) begin
      case ($urandom_range(
          2
      ))
        0: post_job(adagrad_descriptor(VALID_TABLES - 2 - 3 * $urandom_range(1), 1, 5, 40));
        1: post_job(scatter_descriptor(VALID_TABLES - 2, 0, 3));
        default: post_job(busy_descriptor(3));
      endcase
    end
    ring_doorbell();
    wait_records();
    write_error_chance = 0;
    flag_chance = 0;

    // an abort of a running adagrad job waits for both ports
    hold_jobs = 100;
    post_job(adagrad_descriptor(VALID_TABLES - 2, 0, 6, 30));
    seq = posted - 1;
    post_job(busy_descriptor(2));
    ring_doorbell();
    while (!job_info[seq].started) @(negedge clk);
    send_abort(1'b0, seq, result);
    if (result != ABORT_TAKEN) $fatal(1, "abort of an adagrad job %0d", result);
    hold_jobs = 0;
    wait_records();
    if (invalidates != scatter_starts)
      $fatal(1, "%0d invalidates for %0d row-writing starts", invalidates, scatter_starts);
    check_logs();
    for (int table_number = VALID_TABLES - 8; table_number < VALID_TABLES - 1; table_number++) begin
      tables[table_number] = random_table(1'b1);
    end
    disable_ring();
  endtask

  task automatic test_reset();
    test_name = "reset";
    default_knobs();
    enable_ring(4, 4);
    post_jobs(30, 6, 10);
    repeat ($urandom_range(400, 100)) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (descriptor_read.arvalid || descriptor_read.rready || completion_write.awvalid
          || completion_write.wvalid || completion_write.bready || jobs.start_valid
          || abort_request.ready || log.valid || table_port.request_valid) begin
        $fatal(1, "valid or ready during reset");
      end
    end
    ring.enable = 1'b0;
    #1;
    if (jobs.active !== '0 || busy || outstanding) $fatal(1, "state after reset");
    @(negedge clk);
    // the first cycle after reset enables the ring and rings the doorbell
    rst_n = 1'b1;
    configure_ring(3, 3);
    post_jobs(20, 4, 10);
    wait_records();
    check_logs();
    disable_ring();
    test_basic();
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if ($test$plusargs("trace")) begin
      $dumpfile("tb_job_engine.fst");
      $dumpvars(0, tb_job_engine);
    end
    cycle = 0;
    rst_n = 1'b0;
    running = 1'b1;
    ring.enable = 1'b0;
    ring.submit_base = '0;
    ring.submit_log2_size = 5'd1;
    ring.submit_tail = '0;
    ring.complete_base = '0;
    ring.complete_log2_size = 5'd1;
    abort_request.valid = 1'b0;
    abort_request.queue = 1'b0;
    abort_request.seq = '0;
    failed_due = 1'b0;
    halt_possible = 1'b1;
    failed_pulses = 0;
    scatter_starts = 0;
    adagrad_starts = 0;
    invalidates = 0;
    default_knobs();
    for (int table_number = 0; table_number < TABLE_COUNT; table_number++) begin
      tables[table_number] = random_table(table_number < VALID_TABLES);
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_basic();
    test_order_and_prefetch();
    test_invalid();
    test_completion_full();
    test_job_errors();
    test_abort_at_commit();
    test_abort_unfetched();
    test_queue_abort();
    test_read_error();
    test_scatter();
    test_adagrad();
    test_random(40);
    test_reset();

    if (failed_pulses == 0) $fatal(1, "no job error pulse checked");
    if (scatter_starts == 0 || invalidates != scatter_starts) begin
      $fatal(1, "%0d invalidates for %0d scatter starts", invalidates, scatter_starts);
    end
    if (adagrad_starts == 0) $fatal(1, "no adagrad job started");
    $display("%0d job error pulses, %0d scatter-add and adagrad jobs, %0d adagrad", failed_pulses,
             scatter_starts, adagrad_starts);
    $display("PASS");
    $finish;
  end

endmodule
