module tb_regs;
  import mk_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam logic [31:0] ID_VALUE = 32'h4D4B_0101;
  localparam int MAX_WAITS = 200;
  localparam int LOG_SOURCES = 7;
  localparam int COUNTERS = 5;

  // row writers log under their port's source code
  localparam logic [3:0] SOURCE_CODES[LOG_SOURCES] = '{
      SOURCE_JOB_ENGINE,
      SOURCE_STREAMER,
      SOURCE_PORT0,
      SOURCE_PORT1,
      SOURCE_WRITER,
      SOURCE_PORT0,
      SOURCE_PORT1
  };
  localparam logic [15:0] COUNT_LOW_REGISTERS[COUNTERS] = '{
      REG_COUNT_BYTES_LO,
      REG_COUNT_HITS_LO,
      REG_COUNT_COALESCED_LO,
      REG_COUNT_STALLS_LO,
      REG_COUNT_ROWS_WRITTEN_LO
  };

  logic clk;
  logic rst_n;
  int cycle;

  // apb
  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // power controller
  logic apb_hold;
  logic power_denied;
  logic [POWER_UNITS-1:0] unit_clock_enable;
  logic clock_gating_enable;
  logic irq;
  logic scatter_invalidate;

  mk_ring_if ring ();
  mk_abort_if abort_request ();
  mk_table_if table_port ();
  mk_log_if log_engine ();
  mk_log_if log_streamer ();
  mk_log_if log_port0 ();
  mk_log_if log_port1 ();
  mk_log_if log_writer ();
  mk_log_if log_row_write0 ();
  mk_log_if log_row_write1 ();
  mk_counter_if counters_port0 ();
  mk_counter_if counters_port1 ();
  mk_cache_control_if cache_control ();

  mk_regs dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .apb_hold(apb_hold),
      .power_denied(power_denied),
      .unit_clock_enable(unit_clock_enable),
      .ring(ring),
      .abort_request(abort_request),
      .table_port(table_port),
      .log_engine(log_engine),
      .log_streamer(log_streamer),
      .log_port0(log_port0),
      .log_port1(log_port1),
      .log_writer(log_writer),
      .log_row_write0(log_row_write0),
      .log_row_write1(log_row_write1),
      .counters_port0(counters_port0),
      .counters_port1(counters_port1),
      .cache_control(cache_control),
      .scatter_invalidate(scatter_invalidate),
      .clock_gating_enable(clock_gating_enable),
      .irq(irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  // engine side, driven by the testbench
  seq_t engine_submit_head;
  seq_t engine_complete_tail;
  logic engine_busy;
  logic engine_halted;
  logic [2:0] engine_held_count;

  assign ring.submit_head = engine_submit_head;
  assign ring.complete_tail = engine_complete_tail;
  assign ring.busy = engine_busy;
  assign ring.halted = engine_halted;
  assign abort_request.held_count = engine_held_count;
  assign abort_request.held_full = engine_held_count == 3'(HELD_ABORTS);

  // apb master

  int last_waits;

  task automatic apb_access(input logic write, input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output logic error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strobe : 4'b0000;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    last_waits = 0;
    while (!pready) begin
      @(negedge clk);
      last_waits++;
      if (last_waits > MAX_WAITS) $fatal(1, "apb access to %h never completed", address);
    end
    read_data = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    repeat ($urandom_range(1, 0)) @(negedge clk);
  endtask

  task automatic write_register(input logic [15:0] address, input logic [31:0] data,
                                input logic expect_error = 1'b0, input logic [3:0] strobe = 4'hF);
    logic [31:0] unused_data;
    logic error;
    apb_access(1'b1, address, data, strobe, unused_data, error);
    if (error !== expect_error) begin
      $fatal(1, "write %h to %h: pslverr %b, expected %b", data, address, error, expect_error);
    end
  endtask

  task automatic read_register(input logic [15:0] address, output logic [31:0] data,
                               input logic expect_error = 1'b0);
    logic error;
    apb_access(1'b0, address, 32'h0, 4'h0, data, error);
    if (error !== expect_error) begin
      $fatal(1, "read of %h: pslverr %b, expected %b", address, error, expect_error);
    end
  endtask

  task automatic expect_register(input logic [15:0] address, input logic [31:0] expected,
                                 input logic [31:0] mask = '1);
    logic [31:0] data;
    read_register(address, data);
    if ((data & mask) !== (expected & mask)) begin
      $fatal(1, "register %h reads %h, expected %h (mask %h)", address, data, expected, mask);
    end
  endtask

  function automatic logic [31:0] strobe_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // abort responder

  abort_result_e next_abort_result;
  int abort_delay;
  int aborts_seen;
  logic last_abort_queue;
  seq_t last_abort_seq;

  initial begin
    abort_request.ready = 1'b0;
    abort_request.result = ABORT_TAKEN;
    aborts_seen = 0;
    forever begin
      @(negedge clk);
      abort_request.ready = 1'b0;
      if (rst_n && abort_request.valid) begin
        automatic logic queue = abort_request.queue;
        automatic seq_t seq = abort_request.seq;
        repeat (abort_delay) begin
          @(negedge clk);
          if (!abort_request.valid || abort_request.queue !== queue || abort_request.seq !== seq)
            $fatal(1, "abort request changed count_before it was answered");
        end
        abort_request.ready = 1'b1;
        abort_request.result = next_abort_result;
        last_abort_queue = queue;
        last_abort_seq = seq;
        aborts_seen++;
        @(negedge clk);
        abort_request.ready  = 1'b0;
        abort_request.result = abort_result_e'($urandom);
        if (abort_request.valid) $fatal(1, "abort request held after it was answered");
      end
    end
  end

  // table model and snapshot reader

  logic [7:0][31:0] table_model[TABLE_COUNT];
  logic [TABLE_COUNT-1:0] table_written;
  logic snapshot_enable;
  int snapshots_checked;
  logic [TABLE_ID_WIDTH-1:0] snapshot_avoid;

  // visible bits of each descriptor word
  localparam logic [31:0] TABLE_WORD_MASKS[8] = '{
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h07FF_FFFF,
      32'h0000_0107,
      32'hFFFF_FFFF,
      32'h0000_FFFF
  };

  function automatic table_desc_t expected_table(int table_number);
    table_desc_t entry;
    entry.base = {table_model[table_number][1][15:0], table_model[table_number][0]};
    entry.rows = {table_model[table_number][3][15:0], table_model[table_number][2]};
    entry.pitch = table_model[table_number][4][15:0];
    entry.dim = table_model[table_number][4][26:16];
    entry.format = row_format_e'(table_model[table_number][5][2:0]);
    entry.cacheable = table_model[table_number][5][8];
    entry.momentum_base = {table_model[table_number][7][15:0], table_model[table_number][6]};
    return entry;
  endfunction

  initial begin
    table_port.request_valid = 1'b0;
    table_port.request_table = '0;
    snapshots_checked = 0;
    forever begin
      @(negedge clk);
      if (rst_n && snapshot_enable && $urandom_range(3) == 0) begin
        automatic int table_number;
        do begin
          table_number = $urandom_range(TABLE_COUNT - 1);
        end while (!table_written[table_number] || table_number == int'(snapshot_avoid));
        table_port.request_valid = 1'b1;
        table_port.request_table = TABLE_ID_WIDTH'(table_number);
        do @(negedge clk); while (!table_port.request_ready);
        table_port.request_valid = 1'b0;
        if (!table_port.response_valid) $fatal(1, "no snapshot response");
        if (table_port.response !== expected_table(table_number)) begin
          $fatal(1, "snapshot of table %0d is %h, expected %h", table_number, table_port.response,
                 expected_table(table_number));
        end
        snapshots_checked++;
      end
    end
  end

  // log sources and model

  // entries that arrived in one cycle may be stored in any order, and when the log fills in that
  // cycle any of them may be the ones dropped
  typedef struct {
    log_entry_t entries[$];
    int kept;
  } log_group_t;

  log_group_t log_groups[$];
  int log_model_count;
  int log_model_dropped;
  logic log_model_overflow;

  task automatic drive_logs(input logic [LOG_SOURCES-1:0] valid,
                            input log_entry_t entries[LOG_SOURCES]);
    log_group_t group;
    int arriving;
    int space;
    log_engine.valid = valid[0];
    log_engine.entry = entries[0];
    log_streamer.valid = valid[1];
    log_streamer.entry = entries[1];
    log_port0.valid = valid[2];
    log_port0.entry = entries[2];
    log_port1.valid = valid[3];
    log_port1.entry = entries[3];
    log_writer.valid = valid[4];
    log_writer.entry = entries[4];
    log_row_write0.valid = valid[5];
    log_row_write0.entry = entries[5];
    log_row_write1.valid = valid[6];
    log_row_write1.entry = entries[6];
    arriving = 0;
    for (int source = 0; source < LOG_SOURCES; source++) begin
      if (valid[source]) begin
        automatic log_entry_t stored = entries[source];
        stored.source = SOURCE_CODES[source];
        group.entries.push_back(stored);
        arriving++;
      end
    end
    space = ERROR_LOG_DEPTH - log_model_count;
    group.kept = arriving < space ? arriving : space;
    if (group.kept > 0) begin
      log_groups.push_back(group);
    end
    log_model_count += group.kept;
    if (arriving > group.kept) begin
      log_model_overflow = 1'b1;
      log_model_dropped += arriving - group.kept;
      if (log_model_dropped > 32'hFFFF) log_model_dropped = 32'hFFFF;
    end
    @(negedge clk);
    log_engine.valid = 1'b0;
    log_streamer.valid = 1'b0;
    log_port0.valid = 1'b0;
    log_port1.valid = 1'b0;
    log_writer.valid = 1'b0;
    log_row_write0.valid = 1'b0;
    log_row_write1.valid = 1'b0;
  endtask

  // the block stamps the source code whatever the unit sends
  function automatic log_entry_t random_log_entry(int source);
    log_entry_t entry;
    entry.code = log_code_e'($urandom_range(8, 1));
    entry.source = source < 5 ? 4'(source) : 4'($urandom);
    entry.seq = $urandom;
    entry.detail = {$urandom, $urandom};
    return entry;
  endfunction

  task automatic check_log_head();
    logic [31:0] word[4];
    log_entry_t seen;
    int found;
    read_register(REG_LOG_ENTRY0, word[0]);
    read_register(REG_LOG_ENTRY1, word[1]);
    read_register(REG_LOG_ENTRY2, word[2]);
    read_register(REG_LOG_ENTRY3, word[3]);
    if (log_groups.size() == 0) begin
      if ({word[0], word[1], word[2], word[3]} !== '0) $fatal(1, "empty log shows an entry");
      return;
    end
    if (word[0][31:8] !== '0) $fatal(1, "log entry word 0 reserved bits %h", word[0]);
    seen.code = log_code_e'(word[0][3:0]);
    seen.source = word[0][7:4];
    seen.seq = word[1];
    seen.detail = {word[3], word[2]};
    found = -1;
    foreach (log_groups[0].entries[index]) begin
      if (log_groups[0].entries[index] == seen) found = index;
    end
    if (found < 0) $fatal(1, "log head %h is not among the oldest entries", seen);
    log_groups[0].entries.delete(found);
    log_groups[0].kept--;
    if (log_groups[0].kept == 0) void'(log_groups.pop_front());
  endtask

  task automatic pop_log();
    write_register(REG_LOG_POP, 32'h1);
    if (log_model_count > 0) log_model_count--;
  endtask

  task automatic check_log_status();
    expect_register(REG_LOG_STATUS, {
                    16'(log_model_dropped), 7'b0, log_model_overflow, 2'b0, 6'(log_model_count)});
  endtask

  // counter pulses and model

  longint unsigned counter_model[COUNTERS];

  task automatic clear_counter_pulses();
    counters_port0.read_beat = 1'b0;
    counters_port1.read_beat = 1'b0;
    counters_port0.cache_hit = 1'b0;
    counters_port1.cache_hit = 1'b0;
    counters_port0.coalesced = 1'b0;
    counters_port1.coalesced = 1'b0;
    counters_port0.stall = 1'b0;
    counters_port1.stall = 1'b0;
    counters_port0.row_written = 1'b0;
    counters_port1.row_written = 1'b0;
  endtask

  task automatic drive_counters(input logic [9:0] pulses);
    counters_port0.read_beat = pulses[0];
    counters_port1.read_beat = pulses[1];
    counters_port0.cache_hit = pulses[2];
    counters_port1.cache_hit = pulses[3];
    counters_port0.coalesced = pulses[4];
    counters_port1.coalesced = pulses[5];
    counters_port0.stall = pulses[6];
    counters_port1.stall = pulses[7];
    counters_port0.row_written = pulses[8];
    counters_port1.row_written = pulses[9];
    counter_model[0] += 64 * (longint'(pulses[0]) + longint'(pulses[1]));
    counter_model[1] += longint'(pulses[2]) + longint'(pulses[3]);
    counter_model[2] += longint'(pulses[4]) + longint'(pulses[5]);
    counter_model[3] += longint'(pulses[6]) + longint'(pulses[7]);
    counter_model[4] += longint'(pulses[8]) + longint'(pulses[9]);
    @(negedge clk);
    clear_counter_pulses();
  endtask


  task automatic check_counters();
    logic [31:0] low;
    logic [31:0] high;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      read_register(COUNT_LOW_REGISTERS[counter], low);
      read_register(COUNT_LOW_REGISTERS[counter] + 16'h4, high);
      if ({high, low} !== counter_model[counter]) begin
        $fatal(1, "counter %0d reads %h, expected %h", counter, {high, low},
               counter_model[counter]);
      end
    end
  endtask

  // register model

  logic [IRQ_CAUSES-1:0] irq_model;
  logic [IRQ_CAUSES-1:0] irq_enable_model;

  task automatic expect_irq_status(input logic [IRQ_CAUSES-1:0] expected);
    expect_register(REG_IRQ_STATUS, 32'(expected));
  endtask

  task automatic pulse_ring_event(input int cause);
    case (cause)
      IRQ_COMPLETION: ring.job_completed = 1'b1;
      IRQ_JOB_ERROR: ring.job_failed = 1'b1;
      default: ring.queue_halted = 1'b1;
    endcase
    @(negedge clk);
    ring.job_completed = 1'b0;
    ring.job_failed = 1'b0;
    ring.queue_halted = 1'b0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (3) @(negedge clk);
    if (pready) $fatal(1, "pready high during reset");
    rst_n = 1'b1;
    log_groups.delete();
    log_model_count = 0;
    log_model_dropped = 0;
    log_model_overflow = 1'b0;
    for (int counter = 0; counter < COUNTERS; counter++) counter_model[counter] = 0;
    irq_model = '0;
    irq_enable_model = '0;
  endtask

  // tests

  task automatic test_reset_values();
    expect_register(REG_ID, ID_VALUE);
    expect_register(REG_CONTROL, 32'h0);
    expect_register(REG_STATUS, 32'h0);
    expect_register(REG_SQ_BASE_LO, 32'h0);
    expect_register(REG_SQ_BASE_HI, 32'h0);
    expect_register(REG_SQ_SIZE, 32'h1);
    expect_register(REG_SQ_TAIL, 32'h0);
    expect_register(REG_CQ_SIZE, 32'h1);
    expect_register(REG_CQ_BASE_LO, 32'h0);
    expect_register(REG_CQ_BASE_HI, 32'h0);
    expect_register(REG_CQ_HEAD, 32'h0);
    expect_register(REG_ABORT_STATUS, 32'h0);
    expect_register(REG_IRQ_STATUS, 32'h0);
    expect_register(REG_IRQ_ENABLE, 32'h0);
    expect_register(REG_LOG_STATUS, 32'h0);
    for (int counter = 0; counter < 8; counter++) begin
      expect_register(REG_COUNT_BYTES_LO + 16'(4 * counter), 32'h0);
    end
    expect_register(REG_COUNT_ROWS_WRITTEN_LO, 32'h0);
    expect_register(REG_COUNT_ROWS_WRITTEN_HI, 32'h0);
    expect_register(REG_CACHE_CONTROL, 32'h0000_FF00);
    expect_register(REG_CACHE_STATUS, 32'h0);
    expect_register(REG_POWER_CONTROL, 32'h1);
    if (!clock_gating_enable || cache_control.enable || cache_control.way_enable !== 8'hFF
        || ring.enable || irq) begin
      $fatal(1, "outputs after reset");
    end
    // write-only registers read as zero
    expect_register(REG_ABORT_JOB, 32'h0);
    expect_register(REG_ABORT_QUEUE, 32'h0);
    expect_register(REG_LOG_POP, 32'h0);
    expect_register(REG_COUNT_CLEAR, 32'h0);
    expect_register(REG_CACHE_INVALIDATE, 32'h0);
  endtask

  task automatic test_unmapped();
    logic [15:0] holes[] = '{
        16'h000C,
        16'h0024,
        16'h002C,
        16'h0044,
        16'h004C,
        16'h005C,
        16'h0068,
        16'h0088,
        16'h008C,
        16'h00B4,
        16'h00CC,
        16'h00D8,
        16'h0100,
        16'h1000,
        16'h7FFC
    };
    logic [31:0] data;
    foreach (holes[index]) begin
      read_register(holes[index], data, 1'b1);
      write_register(holes[index], $urandom, 1'b1);
    end
    // address bits [1:0] are ignored
    expect_register(REG_ID | 16'h3, ID_VALUE);
  endtask

  task automatic test_read_only();
    logic [15:0] read_only[] = '{
        REG_ID,
        REG_STATUS,
        REG_SQ_HEAD,
        REG_CQ_TAIL,
        REG_ABORT_STATUS,
        REG_LOG_ENTRY0,
        REG_LOG_ENTRY1,
        REG_LOG_ENTRY2,
        REG_LOG_ENTRY3,
        REG_COUNT_BYTES_LO,
        REG_COUNT_BYTES_HI,
        REG_COUNT_HITS_LO,
        REG_COUNT_HITS_HI,
        REG_COUNT_COALESCED_LO,
        REG_COUNT_COALESCED_HI,
        REG_COUNT_STALLS_LO,
        REG_COUNT_STALLS_HI,
        REG_COUNT_ROWS_WRITTEN_LO,
        REG_COUNT_ROWS_WRITTEN_HI,
        REG_CACHE_STATUS,
        REG_POWER_STATUS
    };
    engine_submit_head   = 32'h1234_5678;
    engine_complete_tail = 32'h9ABC_DEF0;
    foreach (read_only[index]) write_register(read_only[index], $urandom, 1'b1);
    expect_register(REG_ID, ID_VALUE);
    expect_register(REG_SQ_HEAD, 32'h1234_5678);
    expect_register(REG_CQ_TAIL, 32'h9ABC_DEF0);
    engine_submit_head   = '0;
    engine_complete_tail = '0;
  endtask

  task automatic test_status();
    for (int pattern = 0; pattern < 32; pattern++) begin
      engine_busy = pattern[0];
      engine_halted = pattern[1];
      apb_hold = 1'b0;
      engine_held_count = pattern[3] ? 3'd4 : 3'($urandom_range(3));
      cache_control.way_change_busy = pattern[4];
      @(negedge clk);
      expect_register(REG_STATUS, {27'b0, pattern[4], pattern[3], 1'b0, pattern[1:0]});
      expect_register(REG_CACHE_STATUS, {31'b0, pattern[4]});
    end
    engine_busy = 1'b0;
    engine_halted = 1'b0;
    engine_held_count = '0;
    cache_control.way_change_busy = 1'b0;
    @(negedge clk);
    write_register(REG_IRQ_STATUS, 32'h3F);
    irq_model = '0;
    expect_irq_status('0);
    for (int pattern = 0; pattern < 16; pattern++) begin
      logic [5:0] enables = 6'($urandom);
      power_denied = pattern[0];
      unit_clock_enable = enables;
      @(negedge clk);
      expect_register(REG_POWER_STATUS, {18'b0, enables, 6'b0, pattern[0], 1'b0});
    end
  endtask

  task automatic test_ring_registers();
    logic [ 3:0] strobe;
    logic [31:0] value;
    logic [31:0] expected_low;
    // base registers, with byte strobes
    expected_low = '0;
    for (int trial = 0; trial < 20; trial++) begin
      strobe = 4'($urandom);
      value  = $urandom;
      write_register(REG_SQ_BASE_LO, value, 1'b0, strobe);
      expected_low = ((expected_low & ~strobe_mask(strobe)) | (value & strobe_mask(strobe))) &
          32'hFFFF_FFC0;
      expect_register(REG_SQ_BASE_LO, expected_low);
      if (ring.submit_base[31:0] !== expected_low) $fatal(1, "submit base %h", ring.submit_base);
    end
    write_register(REG_SQ_BASE_HI, 32'hFFFF_ABCD);
    expect_register(REG_SQ_BASE_HI, 32'h0000_ABCD);
    if (ring.submit_base[47:32] !== 16'hABCD) $fatal(1, "submit base high");
    write_register(REG_CQ_BASE_LO, 32'h1234_567F);
    expect_register(REG_CQ_BASE_LO, 32'h1234_5660);
    write_register(REG_CQ_BASE_HI, 32'h0001_4321);
    expect_register(REG_CQ_BASE_HI, 32'h0000_4321);
    if (ring.complete_base !== 48'h4321_1234_5660) begin
      $fatal(1, "complete base %h", ring.complete_base);
    end
    // sizes 1 to 16
    write_register(REG_SQ_SIZE, 32'h0, 1'b1);
    write_register(REG_SQ_SIZE, 32'd17, 1'b1);
    write_register(REG_CQ_SIZE, 32'h0, 1'b1);
    write_register(REG_CQ_SIZE, 32'd31, 1'b1);
    expect_register(REG_SQ_SIZE, 32'h1);
    write_register(REG_SQ_SIZE, 32'd16);
    write_register(REG_SQ_SIZE, 32'd1);
    write_register(REG_SQ_SIZE, 32'd3);
    write_register(REG_CQ_SIZE, 32'd2);
    expect_register(REG_SQ_SIZE, 32'd3);
    expect_register(REG_CQ_SIZE, 32'd2);
    if (ring.submit_log2_size !== 5'd3 || ring.complete_log2_size !== 5'd2) begin
      $fatal(1, "ring sizes");
    end
    // doorbells only while enabled
    write_register(REG_SQ_TAIL, 32'h1, 1'b1);
    write_register(REG_CQ_HEAD, 32'h0, 1'b1);
    write_register(REG_CONTROL, 32'h1);
    expect_register(REG_CONTROL, 32'h1);
    if (!ring.enable) $fatal(1, "ring not enabled");
    // configuration locked while enabled
    write_register(REG_SQ_BASE_LO, 32'h0, 1'b1);
    write_register(REG_SQ_BASE_HI, 32'h0, 1'b1);
    write_register(REG_SQ_SIZE, 32'h4, 1'b1);
    write_register(REG_CQ_BASE_LO, 32'h0, 1'b1);
    write_register(REG_CQ_BASE_HI, 32'h0, 1'b1);
    write_register(REG_CQ_SIZE, 32'h4, 1'b1);
    expect_register(REG_SQ_BASE_LO, expected_low);
    expect_register(REG_SQ_SIZE, 32'd3);
    expect_register(REG_CQ_SIZE, 32'd2);
    // submission ring of 8 descriptors
    engine_submit_head = 32'd0;
    write_register(REG_SQ_TAIL, 32'd9, 1'b1);
    write_register(REG_SQ_TAIL, 32'hFFFF_FFFF, 1'b1);
    write_register(REG_SQ_TAIL, 32'd8);
    if (ring.submit_tail !== 32'd8) $fatal(1, "submit tail");
    // across the 32-bit wrap, four posted after a new enable
    write_register(REG_CONTROL, 32'h0);
    write_register(REG_CONTROL, 32'h1);
    engine_submit_head = 32'hFFFF_FFFC;
    write_register(REG_SQ_TAIL, 32'd4);
    write_register(REG_SQ_TAIL, 32'd5, 1'b1);
    write_register(REG_SQ_TAIL, 32'hFFFF_FFFB, 1'b1);
    engine_submit_head = 32'd4;
    write_register(REG_SQ_TAIL, 32'd4);
    expect_register(REG_SQ_TAIL, 32'd4);
    // byte strobes on the doorbell
    write_register(REG_SQ_TAIL, 32'hAAAA_AA0B, 1'b0, 4'b0001);
    expect_register(REG_SQ_TAIL, 32'h0000_000B);
    write_register(REG_SQ_TAIL, 32'h0000_00FF, 1'b0, 4'b1110);
    write_register(REG_SQ_TAIL, 32'h0001_0000, 1'b1, 4'b0100);
    expect_register(REG_SQ_TAIL, 32'h0000_000B);
    // completion ring of 4 records
    engine_complete_tail = 32'd10;
    write_register(REG_CQ_HEAD, 32'd5, 1'b1);
    write_register(REG_CQ_HEAD, 32'd11, 1'b1);
    write_register(REG_CQ_HEAD, 32'd6);
    write_register(REG_CQ_HEAD, 32'd10);
    if (ring.complete_head !== 32'd10) $fatal(1, "complete head");
    engine_complete_tail = 32'd2;
    write_register(REG_CQ_HEAD, 32'hFFFF_FFFE);
    expect_register(REG_CQ_HEAD, 32'hFFFF_FFFE);
    // disable refused while busy
    engine_busy = 1'b1;
    write_register(REG_CONTROL, 32'h0, 1'b1);
    expect_register(REG_CONTROL, 32'h1);
    write_register(REG_CONTROL, 32'h1);
    engine_busy = 1'b0;
    write_register(REG_CONTROL, 32'h0);
    expect_register(REG_CONTROL, 32'h0);
    // pointers kept while disabled, zero again on enable
    expect_register(REG_SQ_TAIL, 32'h0000_000B);
    write_register(REG_CONTROL, 32'h0, 1'b0, 4'b0000);
    write_register(REG_CONTROL, 32'hFFFF_FFFF);
    expect_register(REG_CONTROL, 32'h1);
    expect_register(REG_SQ_TAIL, 32'h0);
    expect_register(REG_CQ_HEAD, 32'h0);
    write_register(REG_CONTROL, 32'h1);
    engine_submit_head = '0;
    write_register(REG_SQ_TAIL, 32'd3);
    write_register(REG_CONTROL, 32'h1);
    expect_register(REG_SQ_TAIL, 32'd3);
    write_register(REG_CONTROL, 32'h0);
    engine_complete_tail = '0;
  endtask

  // the engine moves its count at the edge that takes the write
  task automatic write_as_count_moves(input logic [15:0] address, input logic [31:0] data,
                                      input logic expect_error);
    fork
      write_register(address, data, expect_error);
      begin
        wait (dut.start);
        @(posedge clk);
        if (address == REG_SQ_TAIL) engine_submit_head <= engine_submit_head + 1;
        else engine_complete_tail <= engine_complete_tail + 1;
      end
    join
  endtask

  task automatic test_ring_counts();
    write_register(REG_SQ_SIZE, 32'd4);
    write_register(REG_CQ_SIZE, 32'd2);
    write_register(REG_CONTROL, 32'h1);
    // submission ring of 16, four posted and none fetched
    engine_submit_head = 32'd0;
    write_register(REG_SQ_TAIL, 32'd4);
    write_register(REG_SQ_TAIL, 32'd1, 1'b1);
    write_register(REG_SQ_TAIL, 32'd3, 1'b1);
    write_register(REG_SQ_TAIL, 32'd0, 1'b1);
    write_register(REG_SQ_TAIL, 32'd4);
    expect_register(REG_SQ_TAIL, 32'd4);
    if (ring.submit_tail !== 32'd4) begin
      $fatal(1, "submit tail %h after backward writes", ring.submit_tail);
    end
    // largest forward value, then back to the head
    engine_submit_head = 32'd2;
    write_register(REG_SQ_TAIL, 32'd19, 1'b1);
    write_register(REG_SQ_TAIL, 32'd18);
    write_register(REG_SQ_TAIL, 32'd17, 1'b1);
    write_register(REG_SQ_TAIL, 32'd2, 1'b1);
    write_register(REG_SQ_TAIL, 32'h0000_0011, 1'b1, 4'b0001);
    expect_register(REG_SQ_TAIL, 32'd18);
    // head moving at the edge of the write
    engine_submit_head = 32'd14;
    write_as_count_moves(REG_SQ_TAIL, 32'd18, 1'b0);
    write_as_count_moves(REG_SQ_TAIL, 32'd17, 1'b1);
    write_as_count_moves(REG_SQ_TAIL, 32'd16, 1'b1);
    write_as_count_moves(REG_SQ_TAIL, 32'd33, 1'b0);
    if (engine_submit_head !== 32'd18) $fatal(1, "engine head %h", engine_submit_head);
    expect_register(REG_SQ_TAIL, 32'd33);
    // completion ring of 4, all four consumed and four records behind the tail
    engine_complete_tail = 32'd4;
    write_register(REG_CQ_HEAD, 32'd4);
    write_register(REG_CQ_HEAD, 32'd1, 1'b1);
    write_register(REG_CQ_HEAD, 32'd3, 1'b1);
    write_register(REG_CQ_HEAD, 32'd0, 1'b1);
    write_register(REG_CQ_HEAD, 32'd4);
    expect_register(REG_CQ_HEAD, 32'd4);
    if (ring.complete_head !== 32'd4) begin
      $fatal(1, "complete head %h after backward writes", ring.complete_head);
    end
    // largest forward value is the tail
    engine_complete_tail = 32'd6;
    write_register(REG_CQ_HEAD, 32'd7, 1'b1);
    write_register(REG_CQ_HEAD, 32'd5);
    write_register(REG_CQ_HEAD, 32'd4, 1'b1);
    write_register(REG_CQ_HEAD, 32'd6);
    write_register(REG_CQ_HEAD, 32'd5, 1'b1);
    expect_register(REG_CQ_HEAD, 32'd6);
    // across the 32-bit wrap
    engine_complete_tail = 32'hFFFF_FFFE;
    write_register(REG_CQ_HEAD, 32'hFFFF_FFFE);
    engine_complete_tail = 32'd2;
    write_register(REG_CQ_HEAD, 32'hFFFF_FFFD, 1'b1);
    write_register(REG_CQ_HEAD, 32'hFFFF_FFFF);
    write_register(REG_CQ_HEAD, 32'hFFFF_FFFE, 1'b1);
    write_register(REG_CQ_HEAD, 32'h0);
    write_register(REG_CQ_HEAD, 32'hFFFF_FFFF, 1'b1);
    write_register(REG_CQ_HEAD, 32'd3, 1'b1);
    write_register(REG_CQ_HEAD, 32'd2);
    expect_register(REG_CQ_HEAD, 32'd2);
    // tail moving at the edge of the write
    write_as_count_moves(REG_CQ_HEAD, 32'd2, 1'b0);
    write_as_count_moves(REG_CQ_HEAD, 32'd1, 1'b1);
    write_as_count_moves(REG_CQ_HEAD, 32'd4, 1'b0);
    write_as_count_moves(REG_CQ_HEAD, 32'd3, 1'b1);
    if (engine_complete_tail !== 32'd6) $fatal(1, "engine tail %h", engine_complete_tail);
    expect_register(REG_CQ_HEAD, 32'd4);
    // submission counts across the wrap, twelve posted after a new enable
    write_register(REG_CONTROL, 32'h0);
    write_register(REG_CONTROL, 32'h1);
    engine_submit_head   = 32'hFFFF_FFF4;
    engine_complete_tail = '0;
    write_register(REG_SQ_TAIL, 32'hFFFF_FFFF, 1'b1);
    write_register(REG_SQ_TAIL, 32'd5, 1'b1);
    write_register(REG_SQ_TAIL, 32'd4);
    write_register(REG_SQ_TAIL, 32'd3, 1'b1);
    write_register(REG_SQ_TAIL, 32'hFFFF_FFF4, 1'b1);
    expect_register(REG_SQ_TAIL, 32'd4);
    engine_submit_head = 32'd4;
    write_register(REG_SQ_TAIL, 32'd4);
    write_register(REG_CONTROL, 32'h0);
    engine_submit_head = '0;
  endtask

  task automatic test_aborts();
    abort_result_e results[] = '{ABORT_TAKEN, ABORT_HELD, ABORT_IGNORED, ABORT_REJECTED};
    int count_before;
    logic [31:0] data;
    irq_model = '0;
    write_register(REG_IRQ_STATUS, 32'h3F);
    for (int trial = 0; trial < 24; trial++) begin
      automatic abort_result_e result = results[trial%4];
      automatic seq_t seq = $urandom;
      automatic logic [2:0] held = 3'($urandom_range(4));
      engine_held_count = 3'(held);
      next_abort_result = result;
      abort_delay = trial < 4 ? 0 : $urandom_range(12);
      count_before = aborts_seen;
      write_register(REG_ABORT_JOB, seq, result == ABORT_REJECTED);
      if (aborts_seen != count_before + 1 || last_abort_queue || last_abort_seq !== seq) begin
        $fatal(1, "abort request not seen as sent");
      end
      if (last_waits < abort_delay + 1) $fatal(1, "abort completed before the answer");
      if (result == ABORT_IGNORED) irq_model[IRQ_ABORT_IGNORED] = 1'b1;
      expect_register(REG_ABORT_STATUS, {25'b0, held, 2'b0, result});
      expect_irq_status(irq_model);
    end
    // queue abort on bit 0 only
    count_before = aborts_seen;
    write_register(REG_ABORT_QUEUE, 32'hFFFF_FFFE);
    if (aborts_seen != count_before) $fatal(1, "queue abort without bit 0");
    write_register(REG_ABORT_QUEUE, 32'h1, 1'b0, 4'b0010);
    if (aborts_seen != count_before) $fatal(1, "queue abort without strobe");
    next_abort_result = ABORT_TAKEN;
    abort_delay = 3;
    write_register(REG_ABORT_QUEUE, 32'h1);
    if (aborts_seen != count_before + 1 || !last_abort_queue) $fatal(1, "queue abort not sent");
    read_register(REG_ABORT_STATUS, data);
    if (data[1:0] !== ABORT_TAKEN) $fatal(1, "abort status after queue abort");
    // a partial strobe writes the named bytes of the sequence number
    write_register(REG_ABORT_JOB, 32'h1234_5678, 1'b0, 4'b0101);
    if (last_abort_seq !== 32'h0034_0078) $fatal(1, "abort seq with strobes %h", last_abort_seq);
    write_register(REG_IRQ_STATUS, 32'h3F);
    irq_model = '0;
    engine_held_count = '0;
  endtask

  task automatic test_interrupts();
    logic [IRQ_CAUSES-1:0] enable;
    write_register(REG_IRQ_STATUS, 32'h3F);
    irq_model = '0;
    for (int trial = 0; trial < 60; trial++) begin
      automatic int choice = $urandom_range(5);
      case (choice)
        0, 1, 2: begin
          automatic
          int
          cause = choice == 0 ? IRQ_COMPLETION : choice == 1 ? IRQ_JOB_ERROR : IRQ_QUEUE_HALT;
          pulse_ring_event(cause);
          irq_model[cause] = 1'b1;
        end
        3: begin
          automatic logic [31:0] clear = $urandom;
          automatic logic [ 3:0] strobe = 4'($urandom);
          write_register(REG_IRQ_STATUS, clear, 1'b0, strobe);
          irq_model &= ~IRQ_CAUSES'(clear & strobe_mask(strobe));
        end
        4: begin
          enable = IRQ_CAUSES'($urandom);
          write_register(REG_IRQ_ENABLE, 32'(enable) | 32'hFFFF_FF00);
          irq_enable_model = enable;
          expect_register(REG_IRQ_ENABLE, 32'(enable));
        end
        default: begin
          cache_control.way_change_busy = 1'b1;
          repeat ($urandom_range(4, 1)) @(negedge clk);
          cache_control.way_change_busy = 1'b0;
          @(negedge clk);
          irq_model[IRQ_WAY_CHANGE] = 1'b1;
        end
      endcase
      expect_irq_status(irq_model);
      if (irq !== |(irq_model & irq_enable_model)) $fatal(1, "irq output %b", irq);
    end
    // an event in the cycle of its clear is kept
    ring.job_completed = 1'b1;
    fork
      write_register(REG_IRQ_STATUS, 32'h1);
      begin
        @(negedge clk);
        ring.job_completed = 1'b0;
      end
    join
    irq_model[IRQ_COMPLETION] = 1'b1;
    expect_irq_status(irq_model);
    write_register(REG_IRQ_STATUS, 32'h3F);
    write_register(REG_IRQ_ENABLE, 32'h0);
    irq_model = '0;
    irq_enable_model = '0;
  endtask

  task automatic test_cache_and_power();
    logic seen_invalidate;
    write_register(REG_CACHE_CONTROL, 32'h0000_5501);
    expect_register(REG_CACHE_CONTROL, 32'h0000_5501);
    if (!cache_control.enable || cache_control.way_enable !== 8'h55) $fatal(1, "cache control");
    write_register(REG_CACHE_CONTROL, 32'h0000_AA00, 1'b0, 4'b0010);
    expect_register(REG_CACHE_CONTROL, 32'h0000_AA01);
    // way change refused while busy, other bits still writable
    cache_control.way_change_busy = 1'b1;
    write_register(REG_CACHE_CONTROL, 32'h0000_0F01, 1'b1);
    write_register(REG_CACHE_CONTROL, 32'h0000_AA00);
    expect_register(REG_CACHE_CONTROL, 32'h0000_AA00);
    cache_control.way_change_busy = 1'b0;
    @(negedge clk);
    write_register(REG_CACHE_CONTROL, 32'h0000_FF01);
    // invalidate is a one-cycle pulse
    seen_invalidate = 1'b0;
    fork
      write_register(REG_CACHE_INVALIDATE, 32'h1);
      repeat (6) begin
        @(negedge clk);
        if (cache_control.invalidate) begin
          if (seen_invalidate) $fatal(1, "invalidate longer than one cycle");
          seen_invalidate = 1'b1;
        end
      end
    join
    if (!seen_invalidate) $fatal(1, "no invalidate pulse");
    write_register(REG_CACHE_INVALIDATE, 32'h2);
    repeat (4) begin
      @(negedge clk);
      if (cache_control.invalidate) $fatal(1, "invalidate without bit 0");
    end
    // the start of a scatter-add job invalidates in the same cycle
    scatter_invalidate = 1'b1;
    #1;
    if (!cache_control.invalidate) $fatal(1, "scatter start without invalidate");
    @(negedge clk);
    scatter_invalidate = 1'b0;
    #1;
    if (cache_control.invalidate) $fatal(1, "invalidate after the scatter start");
    fork
      write_register(REG_CACHE_INVALIDATE, 32'h1);
      begin
        while (!cache_control.invalidate) @(negedge clk);
        scatter_invalidate = 1'b1;
        @(negedge clk);
        scatter_invalidate = 1'b0;
      end
    join
    write_register(REG_POWER_CONTROL, 32'h0);
    if (clock_gating_enable) $fatal(1, "clock gating still enabled");
    expect_register(REG_POWER_CONTROL, 32'h0);
    write_register(REG_POWER_CONTROL, 32'hFFFF_FFFF);
    expect_register(REG_POWER_CONTROL, 32'h1);
    write_register(REG_IRQ_STATUS, 32'h3F);
    irq_model = '0;
  endtask

  task automatic test_log();
    log_entry_t entries[LOG_SOURCES];
    logic [LOG_SOURCES-1:0] valid;
    // single entries in order
    for (int index = 0; index < 8; index++) begin
      for (int source = 0; source < LOG_SOURCES; source++)
      entries[source] = random_log_entry(source);
      valid = LOG_SOURCES'(1) << (index % LOG_SOURCES);
      drive_logs(valid, entries);
    end
    repeat (3) @(negedge clk);
    check_log_status();
    expect_irq_status(6'(1 << IRQ_LOG));
    write_register(REG_IRQ_STATUS, 32'(1 << IRQ_LOG));
    repeat (3) begin
      check_log_head();
      pop_log();
    end
    check_log_status();
    // bursts from every source until the log overflows
    for (int burst = 0; burst < 12; burst++) begin
      for (int source = 0; source < LOG_SOURCES; source++)
      entries[source] = random_log_entry(source);
      valid = LOG_SOURCES'($urandom) | LOG_SOURCES'(1);
      drive_logs(valid, entries);
    end
    repeat (3) @(negedge clk);
    check_log_status();
    // pops and reads mixed with more traffic
    for (int round = 0; round < 200; round++) begin
      if ($urandom_range(2) == 0) begin
        for (int source = 0; source < LOG_SOURCES; source++)
        entries[source] = random_log_entry(source);
        valid = LOG_SOURCES'($urandom);
        drive_logs(valid, entries);
        repeat (3) @(negedge clk);
      end else begin
        check_log_head();
        pop_log();
      end
      if (round % 10 == 0) check_log_status();
      if (round % 50 == 25) begin
        write_register(REG_LOG_STATUS, 32'h100);
        log_model_overflow = 1'b0;
        log_model_dropped  = 0;
        check_log_status();
      end
    end
    // drain
    while (log_model_count > 0) begin
      check_log_head();
      pop_log();
    end
    check_log_status();
    check_log_head();
    pop_log();
    check_log_status();
    // the dropped count saturates
    for (int index = 0; index < LOG_SOURCES; index++) entries[index] = random_log_entry(index);
    for (int burst = 0; burst < 7; burst++) drive_logs('1, entries);
    repeat (3) @(negedge clk);
    check_log_status();
    write_register(REG_LOG_STATUS, 32'h100, 1'b0, 4'b0001);
    check_log_status();
    write_register(REG_LOG_STATUS, 32'h100);
    log_model_overflow = 1'b0;
    log_model_dropped  = 0;
    check_log_status();
    while (log_model_count > 0) begin
      check_log_head();
      pop_log();
    end
    write_register(REG_IRQ_STATUS, 32'h3F);
    irq_model = '0;
  endtask

  task automatic test_dropped_saturation();
    log_entry_t entries[LOG_SOURCES];
    for (int index = 0; index < LOG_SOURCES; index++) entries[index] = random_log_entry(index);
    for (int burst = 0; burst < 7; burst++) drive_logs('1, entries);
    repeat (3) @(negedge clk);
    // 65,535 drops would take too long at five a cycle, so the count is preset near the top
    force dut.error_log.dropped = 16'hFFFC;
    @(negedge clk);
    release dut.error_log.dropped;
    log_model_dropped = 32'hFFFC;
    drive_logs('1, entries);
    repeat (3) @(negedge clk);
    log_model_dropped = 32'hFFFF;
    check_log_status();
    write_register(REG_LOG_STATUS, 32'h100);
    log_model_overflow = 1'b0;
    log_model_dropped  = 0;
    while (log_model_count > 0) begin
      check_log_head();
      pop_log();
    end
    check_log_status();
    write_register(REG_IRQ_STATUS, 32'h3F);
  endtask

  task automatic test_counters();
    clear_counter_pulses();
    for (int round = 0; round < 20; round++) begin
      repeat ($urandom_range(200, 1)) drive_counters(10'($urandom));
      clear_counter_pulses();
      repeat (3) @(negedge clk);
      check_counters();
    end
    // carry into the high word, with the low word preset near the top
    for (int counter = 0; counter < COUNTERS; counter++) begin
      case (counter)
        0: force dut.g_counter[0].event_counter.low = 32'hFFFF_FF00;
        1: force dut.g_counter[1].event_counter.low = 32'hFFFF_FFF0;
        2: force dut.g_counter[2].event_counter.low = 32'hFFFF_FFF0;
        3: force dut.g_counter[3].event_counter.low = 32'hFFFF_FFF0;
        default: force dut.g_counter[4].event_counter.low = 32'hFFFF_FFF0;
      endcase
      @(negedge clk);
      case (counter)
        0: release dut.g_counter[0].event_counter.low;
        1: release dut.g_counter[1].event_counter.low;
        2: release dut.g_counter[2].event_counter.low;
        3: release dut.g_counter[3].event_counter.low;
        default: release dut.g_counter[4].event_counter.low;
      endcase
      counter_model[counter] = {
        counter_model[counter][63:32], counter == 0 ? 32'hFFFF_FF00 : 32'hFFFF_FFF0
      };
    end
    for (int round = 0; round < 3; round++) begin
      repeat (40) drive_counters(10'h3FF);
      clear_counter_pulses();
      repeat (3) @(negedge clk);
      check_counters();
    end
    // a low read captures the high word
    begin
      logic [31:0] low;
      logic [31:0] high;
      longint unsigned at_read;
      fork
        read_register(REG_COUNT_STALLS_LO, low);
        begin
          @(negedge clk);
          at_read = counter_model[3];
          repeat (10) drive_counters(10'h0C0);
          clear_counter_pulses();
        end
      join
      read_register(REG_COUNT_STALLS_HI, high);
      if ({high, low} !== at_read) $fatal(1, "snapshot %h, expected %h", {high, low}, at_read);
    end
    // reads of the low word while traffic carries into the high word
    for (int trial = 0; trial < 12; trial++) begin
      longint unsigned history[$];
      logic [31:0] low;
      logic [31:0] high;
      logic found;
      force dut.g_counter[3].event_counter.low = 32'hFFFF_FFF0;
      @(negedge clk);
      release dut.g_counter[3].event_counter.low;
      counter_model[3] = {counter_model[3][63:32], 32'hFFFF_FFF0};
      history.push_back(counter_model[3]);
      fork
        repeat (16) begin
          drive_counters(10'h0C0);
          history.push_back(counter_model[3]);
        end
        begin
          repeat (trial) @(negedge clk);
          read_register(REG_COUNT_STALLS_LO, low);
        end
      join
      read_register(REG_COUNT_STALLS_HI, high);
      found = 1'b0;
      foreach (history[index]) if (history[index] == {high, low}) found = 1'b1;
      if (!found) $fatal(1, "stall counter read %h during a carry", {high, low});
      check_counters();
    end
    // a stop keeps every count
    apb_hold = 1'b1;
    repeat (4) @(negedge clk);
    apb_hold = 1'b0;
    check_counters();
    write_register(REG_COUNT_CLEAR, 32'h2);
    check_counters();
    write_register(REG_COUNT_CLEAR, 32'h1);
    for (int counter = 0; counter < COUNTERS; counter++) counter_model[counter] = 0;
    check_counters();
  endtask

  task automatic table_write(input int table_number, input int word, input logic [31:0] data,
                             input logic [3:0] strobe);
    write_register(REG_TABLE_BASE + 16'(32 * table_number + 4 * word), data, 1'b0, strobe);
    table_model[table_number][word] = ((table_model[table_number][word] & ~strobe_mask(strobe)) |
                                       (data & strobe_mask(strobe))) & TABLE_WORD_MASKS[word];
  endtask

  task automatic table_check(input int table_number, input int word);
    expect_register(REG_TABLE_BASE + 16'(32 * table_number + 4 * word),
                    table_model[table_number][word]);
  endtask

  task automatic test_table();
    // every entry written once in full
    for (int table_number = 0; table_number < TABLE_COUNT; table_number++) begin
      for (int word = 0; word < 8; word++) begin
        table_model[table_number][word] = '0;
        table_write(table_number, word, $urandom, 4'hF);
      end
      table_written[table_number] = 1'b1;
      if (table_number == 16) snapshot_enable = 1'b1;
    end
    // momentum base words, upper half of word 7 reserved
    write_register(REG_TABLE_BASE + 16'(32 * 3 + 4 * 6), 32'hFFFF_FFFC, 1'b0, 4'hF);
    write_register(REG_TABLE_BASE + 16'(32 * 3 + 4 * 7), 32'hFFFF_FFFF, 1'b0, 4'hF);
    expect_register(REG_TABLE_BASE + 16'(32 * 3 + 4 * 6), 32'hFFFF_FFFC);
    expect_register(REG_TABLE_BASE + 16'(32 * 3 + 4 * 7), 32'h0000_FFFF);
    table_model[3][6] = 32'hFFFF_FFFC;
    table_model[3][7] = 32'h0000_FFFF;
    // random words and strobes with snapshot reads alongside
    for (int trial = 0; trial < 3000; trial++) begin
      automatic int table_number = $urandom_range(TABLE_COUNT - 1);
      automatic int word = $urandom_range(7);
      snapshot_avoid = TABLE_ID_WIDTH'(table_number);
      if ($urandom_range(1) == 1) table_write(table_number, word, $urandom, 4'($urandom));
      else table_check(table_number, word);
    end
    snapshot_avoid = '0;
    for (int table_number = 0; table_number < TABLE_COUNT; table_number += 37) begin
      for (int word = 0; word < 8; word++) table_check(table_number, word);
    end
    if (snapshots_checked < 500) $fatal(1, "only %0d snapshots checked", snapshots_checked);
  endtask

  task automatic test_snapshot_first();
    // a snapshot request held for several cycles keeps the apb access waiting
    logic [31:0] data;
    snapshot_enable = 1'b0;
    repeat (4) @(negedge clk);
    fork
      begin
        table_port.request_valid = 1'b1;
        table_port.request_table = 10'd5;
        repeat (6) begin
          @(negedge clk);
          if (!table_port.response_valid || table_port.response !== expected_table(5)) begin
            $fatal(1, "snapshot during apb access");
          end
        end
        table_port.request_valid = 1'b0;
      end
      read_register(REG_TABLE_BASE + 16'(32 * 7), data);
    join
    if (last_waits < 5) $fatal(1, "apb table read did not wait for snapshots (%0d)", last_waits);
    if (data !== table_model[7][0]) $fatal(1, "table read after snapshots");
    fork
      begin
        table_port.request_valid = 1'b1;
        table_port.request_table = 10'd9;
        repeat (5) @(negedge clk);
        table_port.request_valid = 1'b0;
      end
      table_write(9, 0, 32'hCAFE_F00C, 4'hF);
    join
    if (last_waits < 4) $fatal(1, "apb table write did not wait (%0d)", last_waits);
    table_check(9, 0);
    snapshot_enable = 1'b1;
  endtask

  task automatic test_hold_and_reset();
    logic [31:0] data;
    logic error;
    // apb_hold keeps pready low, then the access completes
    apb_hold = 1'b1;
    fork
      read_register(REG_ID, data);
      begin
        repeat (10) begin
          @(negedge clk);
          if (pready) $fatal(1, "pready while held");
        end
        apb_hold = 1'b0;
      end
    join
    if (data !== ID_VALUE || last_waits < 9) $fatal(1, "held access");
    // a write started while held takes effect only after the hold ends
    apb_hold = 1'b1;
    fork
      write_register(REG_IRQ_ENABLE, 32'h15);
      begin
        repeat (5) @(negedge clk);
        if (dut.irq_enable !== '0) $fatal(1, "write took effect while held");
        apb_hold = 1'b0;
      end
    join
    expect_register(REG_IRQ_ENABLE, 32'h15);
    // reset in mid access, then an access in the first cycle after reset
    write_register(REG_POWER_CONTROL, 32'h0);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = REG_IRQ_ENABLE;
    pwdata = 32'h3F;
    pstrb = 4'hF;
    rst_n = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    repeat (2) begin
      @(negedge clk);
      if (pready) $fatal(1, "pready during reset");
    end
    psel = 1'b0;
    penable = 1'b0;
    do_reset();
    apb_hold = 1'b1;
    fork
      apb_access(1'b1, REG_IRQ_ENABLE, 32'h2A, 4'hF, data, error);
      begin
        repeat (4) @(negedge clk);
        apb_hold = 1'b0;
      end
    join
    if (error) $fatal(1, "access after reset");
    expect_register(REG_IRQ_ENABLE, 32'h2A);
    expect_register(REG_POWER_CONTROL, 32'h1);
    write_register(REG_IRQ_ENABLE, 32'h0);
    // an access right after reset with no hold
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    apb_access(1'b0, REG_CACHE_CONTROL, 32'h0, 4'h0, data, error);
    if (error || data !== 32'h0000_FF00) $fatal(1, "first access after reset");
    do_reset();
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cycle = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    apb_hold = 1'b0;
    power_denied = 1'b0;
    unit_clock_enable = '0;
    engine_submit_head = '0;
    engine_complete_tail = '0;
    engine_busy = 1'b0;
    engine_halted = 1'b0;
    engine_held_count = '0;
    ring.job_completed = 1'b0;
    ring.job_failed = 1'b0;
    ring.queue_halted = 1'b0;
    cache_control.way_change_busy = 1'b0;
    log_engine.valid = 1'b0;
    log_streamer.valid = 1'b0;
    log_port0.valid = 1'b0;
    log_port1.valid = 1'b0;
    log_writer.valid = 1'b0;
    log_row_write0.valid = 1'b0;
    log_row_write1.valid = 1'b0;
    scatter_invalidate = 1'b0;
    clear_counter_pulses();
    next_abort_result = ABORT_TAKEN;
    abort_delay = 0;
    snapshot_enable = 1'b0;
    snapshot_avoid = '0;
    table_written = '0;
    do_reset();
    @(negedge clk);

    test_reset_values();
    test_unmapped();
    test_read_only();
    test_status();
    test_ring_registers();
    test_ring_counts();
    test_aborts();
    test_interrupts();
    test_cache_and_power();
    test_log();
    test_dropped_saturation();
    test_counters();
    test_table();
    test_snapshot_first();
    test_hold_and_reset();

    $display("PASS");
    $finish;
  end

endmodule
