module mk_regs
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // apb4 subordinate
    input  logic [APB_ADDR_WIDTH-1:0] paddr,
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [APB_DATA_WIDTH-1:0] pwdata,
    input  logic [               3:0] pstrb,
    input  logic [               2:0] pprot,
    output logic [APB_DATA_WIDTH-1:0] prdata,
    output logic                      pready,
    output logic                      pslverr,

    // power controller
    input logic                   apb_hold,
    input logic                   power_denied,
    input logic [POWER_UNITS-1:0] unit_clock_enable,

    // units
          mk_ring_if.regs          ring,
          mk_abort_if.regs         abort_request,
          mk_table_if.regs         table_port,
          mk_log_if.sink           log_engine,
          mk_log_if.sink           log_streamer,
          mk_log_if.sink           log_port0,
          mk_log_if.sink           log_port1,
          mk_log_if.sink           log_writer,
          mk_log_if.sink           log_row_write0,
          mk_log_if.sink           log_row_write1,
          mk_counter_if.sink       counters_port0,
          mk_counter_if.sink       counters_port1,
          mk_cache_control_if.regs cache_control,
    input logic                    scatter_invalidate,

    output logic clock_gating_enable,
    output logic irq
);

  // register fields
  localparam int unsigned CONTROL_RING_ENABLE_BIT = 0;
  localparam int unsigned STATUS_BUSY_BIT = 0;
  localparam int unsigned STATUS_HALTED_BIT = 1;
  localparam int unsigned STATUS_STOPPED_BIT = 2;
  localparam int unsigned STATUS_HELD_FULL_BIT = 3;
  localparam int unsigned STATUS_WAY_CHANGE_BUSY_BIT = 4;
  localparam int unsigned ABORT_STATUS_HELD_LSB = 4;
  localparam int unsigned LOG_STATUS_OVERFLOW_BIT = 8;
  localparam int unsigned LOG_STATUS_DROPPED_LSB = 16;
  localparam int unsigned CACHE_WAYS_LSB = 8;
  localparam int unsigned POWER_STATUS_STOPPED_BIT = 0;
  localparam int unsigned POWER_STATUS_DENIED_BIT = 1;
  localparam int unsigned POWER_STATUS_UNITS_LSB = 8;
  localparam int unsigned MIN_RING_LOG2 = 1;
  localparam int unsigned LOG_SOURCES = 7;
  localparam int unsigned COUNTERS = 5;

  typedef enum logic [2:0] {
    APB_IDLE = 3'd0,
    APB_TABLE_START = 3'd1,
    APB_TABLE_READ = 3'd2,
    APB_TABLE_WRITE = 3'd3,
    APB_ABORT = 3'd4,
    APB_RESPOND = 3'd5
  } apb_state_e;

  typedef enum logic [2:0] {
    COUNT_BYTES = 3'd0,
    COUNT_HITS = 3'd1,
    COUNT_COALESCED = 3'd2,
    COUNT_STALLS = 3'd3,
    COUNT_ROWS_WRITTEN = 3'd4
  } counter_e;

  localparam logic [COUNTERS-1:0][15:0] COUNT_LOW_REGISTER = {
    REG_COUNT_ROWS_WRITTEN_LO,
    REG_COUNT_STALLS_LO,
    REG_COUNT_COALESCED_LO,
    REG_COUNT_HITS_LO,
    REG_COUNT_BYTES_LO
  };

  apb_state_e state;
  logic start;
  logic table_access;
  logic [15:0] register_offset;
  logic [TABLE_ID_WIDTH-1:0] table_index;
  logic [2:0] table_word;
  logic [31:0] write_mask;
  logic [31:0] read_value;
  logic [31:0] write_value;
  logic [31:0] written_bits;
  logic mapped;
  logic read_only;
  logic rule_error;
  logic access_error;
  logic register_write;
  logic register_read;

  // configuration and status registers
  logic ring_enable;
  logic [ADDR_WIDTH-1:6] submit_base;
  logic [4:0] submit_log2_size;
  seq_t submit_tail;
  logic [ADDR_WIDTH-1:5] complete_base;
  logic [4:0] complete_log2_size;
  seq_t complete_head;
  logic [IRQ_CAUSES-1:0] irq_status;
  logic [IRQ_CAUSES-1:0] irq_enable;
  logic [IRQ_CAUSES-1:0] irq_set;
  logic [IRQ_CAUSES-1:0] irq_clear;
  abort_result_e abort_result;
  logic abort_valid;
  logic abort_queue;
  seq_t abort_seq;
  logic abort_ignored;
  logic cache_enable;
  logic [CACHE_WAYS-1:0] way_enable;
  logic cache_invalidate;
  logic way_change_busy_q;
  logic clock_gating;

  // size checks
  logic [32:0] submit_size;
  logic [32:0] complete_size;
  logic [32:0] submit_posted;
  logic [32:0] complete_unread;
  logic [32:0] submit_posted_current;
  logic [32:0] complete_unread_current;

  // table ram
  logic access_write;
  logic [31:0] table_read_word;
  logic snapshot_pending;

  // log and counters
  logic [LOG_SOURCES-1:0] log_valid;
  log_entry_t log_entry[LOG_SOURCES];
  logic log_pop;
  logic log_clear_overflow;
  logic [$clog2(ERROR_LOG_DEPTH+1)-1:0] log_count;
  logic log_overflow;
  logic [15:0] log_dropped;
  log_entry_t log_head;
  logic log_added;
  logic [COUNTERS-1:0][7:0] count_increment;
  logic [COUNTERS-1:0][31:0] count_low;
  logic [COUNTERS-1:0][31:0] count_high;
  logic [COUNTERS-1:0][31:0] count_high_snapshot;
  logic count_clear;
  counter_e count_select;
  logic [1:0] beats_read;
  logic [1:0] hits;
  logic [1:0] coalesced;
  logic [1:0] stalls;
  logic [1:0] rows_written;

  logic unused_protection;

  assign unused_protection = ^pprot;

  // access decode
  assign start = state == APB_IDLE && psel && !apb_hold;
  assign table_access = paddr >= REG_TABLE_BASE;
  assign register_offset = {paddr[15:2], 2'b00};
  assign table_index = paddr[5+:TABLE_ID_WIDTH];
  assign table_word = paddr[4:2];

  for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : g_mask
    assign write_mask[8*byte_index+:8] = {8{pstrb[byte_index]}};
  end

  assign submit_size = 33'(1) << submit_log2_size;
  assign complete_size = 33'(1) << complete_log2_size;
  assign write_value = (read_value & ~write_mask) | (pwdata & write_mask);
  assign written_bits = pwdata & write_mask;
  assign submit_posted = {1'b0, write_value - ring.submit_head};
  assign complete_unread = {1'b0, ring.complete_tail - write_value};

  // counts before the write
  assign submit_posted_current = {1'b0, submit_tail - ring.submit_head};
  assign complete_unread_current = {1'b0, ring.complete_tail - complete_head};

  // counter behind a count register
  always_comb begin
    count_select = COUNT_BYTES;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      if (register_offset[15:3] == COUNT_LOW_REGISTER[counter][15:3]) begin
        count_select = counter_e'(counter);
      end
    end
  end

  always_comb begin
    read_value = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    rule_error = 1'b0;
    unique case (register_offset)
      REG_ID: begin
        read_value = BLOCK_ID;
        read_only  = 1'b1;
      end
      REG_CONTROL: begin
        read_value[CONTROL_RING_ENABLE_BIT] = ring_enable;
        rule_error = ring_enable && !write_value[CONTROL_RING_ENABLE_BIT] && ring.busy;
      end
      REG_STATUS: begin
        read_value[STATUS_BUSY_BIT] = ring.busy;
        read_value[STATUS_HALTED_BIT] = ring.halted;
        read_value[STATUS_STOPPED_BIT] = apb_hold;
        read_value[STATUS_HELD_FULL_BIT] = abort_request.held_full;
        read_value[STATUS_WAY_CHANGE_BUSY_BIT] = cache_control.way_change_busy;
        read_only = 1'b1;
      end
      REG_SQ_BASE_LO: begin
        read_value = {submit_base[31:6], 6'b0};
        rule_error = ring_enable;
      end
      REG_SQ_BASE_HI: begin
        read_value = 32'(submit_base[ADDR_WIDTH-1:32]);
        rule_error = ring_enable;
      end
      REG_SQ_SIZE: begin
        read_value = 32'(submit_log2_size);
        rule_error = ring_enable || write_value[4:0] < 5'(MIN_RING_LOG2)
            || write_value[4:0] > 5'(MAX_RING_LOG2);
      end
      REG_SQ_TAIL: begin
        read_value = submit_tail;
        rule_error = !ring_enable || submit_posted > submit_size
            || submit_posted < submit_posted_current;
      end
      REG_SQ_HEAD: begin
        read_value = ring.submit_head;
        read_only  = 1'b1;
      end
      REG_CQ_BASE_LO: begin
        read_value = {complete_base[31:5], 5'b0};
        rule_error = ring_enable;
      end
      REG_CQ_BASE_HI: begin
        read_value = 32'(complete_base[ADDR_WIDTH-1:32]);
        rule_error = ring_enable;
      end
      REG_CQ_SIZE: begin
        read_value = 32'(complete_log2_size);
        rule_error = ring_enable || write_value[4:0] < 5'(MIN_RING_LOG2)
            || write_value[4:0] > 5'(MAX_RING_LOG2);
      end
      REG_CQ_HEAD: begin
        read_value = complete_head;
        rule_error = !ring_enable || complete_unread > complete_size
            || complete_unread > complete_unread_current;
      end
      REG_CQ_TAIL: begin
        read_value = ring.complete_tail;
        read_only  = 1'b1;
      end
      REG_ABORT_JOB, REG_ABORT_QUEUE, REG_LOG_POP, REG_COUNT_CLEAR, REG_CACHE_INVALIDATE: ;
      REG_ABORT_STATUS: begin
        read_value[1:0] = abort_result;
        read_value[ABORT_STATUS_HELD_LSB+:3] = abort_request.held_count;
        read_only = 1'b1;
      end
      REG_IRQ_STATUS: read_value = 32'(irq_status);
      REG_IRQ_ENABLE: read_value = 32'(irq_enable);
      REG_LOG_STATUS: begin
        read_value = 32'(log_count);
        read_value[LOG_STATUS_OVERFLOW_BIT] = log_overflow;
        read_value[LOG_STATUS_DROPPED_LSB+:16] = log_dropped;
      end
      REG_LOG_ENTRY0: begin
        read_value = {24'b0, log_head.source, log_head.code};
        read_only  = 1'b1;
      end
      REG_LOG_ENTRY1: begin
        read_value = log_head.seq;
        read_only  = 1'b1;
      end
      REG_LOG_ENTRY2: begin
        read_value = log_head.detail[31:0];
        read_only  = 1'b1;
      end
      REG_LOG_ENTRY3: begin
        read_value = log_head.detail[63:32];
        read_only  = 1'b1;
      end
      REG_COUNT_BYTES_LO, REG_COUNT_HITS_LO, REG_COUNT_COALESCED_LO, REG_COUNT_STALLS_LO,
      REG_COUNT_ROWS_WRITTEN_LO: begin
        read_value = count_low[count_select];
        read_only  = 1'b1;
      end
      REG_COUNT_BYTES_HI, REG_COUNT_HITS_HI, REG_COUNT_COALESCED_HI, REG_COUNT_STALLS_HI,
      REG_COUNT_ROWS_WRITTEN_HI: begin
        read_value = count_high_snapshot[count_select];
        read_only  = 1'b1;
      end
      REG_CACHE_CONTROL: begin
        read_value[0] = cache_enable;
        read_value[CACHE_WAYS_LSB+:CACHE_WAYS] = way_enable;
        rule_error = cache_control.way_change_busy
            && write_value[CACHE_WAYS_LSB+:CACHE_WAYS] != way_enable;
      end
      REG_CACHE_STATUS: begin
        read_value[0] = cache_control.way_change_busy;
        read_only = 1'b1;
      end
      REG_POWER_CONTROL: read_value[0] = clock_gating;
      REG_POWER_STATUS: begin
        read_value[POWER_STATUS_STOPPED_BIT] = apb_hold;
        read_value[POWER_STATUS_DENIED_BIT] = power_denied;
        read_value[POWER_STATUS_UNITS_LSB+:POWER_UNITS] = unit_clock_enable;
        read_only = 1'b1;
      end
      default: mapped = 1'b0;
    endcase
  end

  assign access_error   = !mapped || (pwrite && (read_only || rule_error));
  assign register_write = start && !table_access && pwrite && !access_error;
  assign register_read  = start && !table_access && !pwrite && !access_error;

  // apb sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= APB_IDLE;
      abort_valid <= 1'b0;
    end else begin
      unique case (state)
        APB_IDLE: begin
          if (start) begin
            if (table_access) begin
              state <= APB_TABLE_START;
            end else if (register_write && (register_offset == REG_ABORT_JOB
                || (register_offset == REG_ABORT_QUEUE && written_bits[0]))) begin
              state <= APB_ABORT;
              abort_valid <= 1'b1;
            end else begin
              state <= APB_RESPOND;
            end
          end
        end
        APB_TABLE_START: begin
          if (!snapshot_pending) state <= APB_TABLE_READ;
        end
        APB_TABLE_READ: begin
          state <= access_write ? APB_TABLE_WRITE : APB_RESPOND;
        end
        APB_TABLE_WRITE: begin
          if (!snapshot_pending) state <= APB_RESPOND;
        end
        APB_ABORT: begin
          if (abort_request.ready) begin
            state <= APB_RESPOND;
            abort_valid <= 1'b0;
          end
        end
        APB_RESPOND: begin
          if (psel && penable) state <= APB_IDLE;
        end
        default: state <= APB_IDLE;
      endcase
    end
  end

  // response data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prdata  <= '0;
      pslverr <= 1'b0;
    end else if (start) begin
      prdata  <= table_access || pwrite ? '0 : read_value;
      pslverr <= !table_access && access_error;
    end else if (state == APB_TABLE_READ && !access_write) begin
      prdata <= table_read_word;
    end else if (state == APB_ABORT && abort_request.ready) begin
      pslverr <= abort_request.result == ABORT_REJECTED;
    end
  end

  assign pready = rst_n && state == APB_RESPOND;

  // abort request
  always_ff @(posedge clk) begin
    if (start) begin
      abort_queue <= register_offset == REG_ABORT_QUEUE;
      abort_seq   <= write_value;
    end
  end

  assign abort_request.valid = abort_valid;
  assign abort_request.queue = abort_queue;
  assign abort_request.seq = abort_seq;
  assign abort_ignored = state == APB_ABORT && abort_request.ready
      && abort_request.result == ABORT_IGNORED;

  // register writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_enable <= 1'b0;
      submit_base <= '0;
      submit_log2_size <= 5'(MIN_RING_LOG2);
      submit_tail <= '0;
      complete_base <= '0;
      complete_log2_size <= 5'(MIN_RING_LOG2);
      complete_head <= '0;
      irq_enable <= '0;
      abort_result <= ABORT_TAKEN;
      cache_enable <= 1'b0;
      way_enable <= '1;
      clock_gating <= 1'b1;
    end else begin
      if (register_write) begin
        unique case (register_offset)
          REG_CONTROL: begin
            ring_enable <= write_value[CONTROL_RING_ENABLE_BIT];
            if (!ring_enable && write_value[CONTROL_RING_ENABLE_BIT]) begin
              submit_tail   <= '0;
              complete_head <= '0;
            end
          end
          REG_SQ_BASE_LO: submit_base[31:6] <= write_value[31:6];
          REG_SQ_BASE_HI: submit_base[ADDR_WIDTH-1:32] <= write_value[ADDR_WIDTH-33:0];
          REG_SQ_SIZE: submit_log2_size <= write_value[4:0];
          REG_SQ_TAIL: submit_tail <= write_value;
          REG_CQ_BASE_LO: complete_base[31:5] <= write_value[31:5];
          REG_CQ_BASE_HI: complete_base[ADDR_WIDTH-1:32] <= write_value[ADDR_WIDTH-33:0];
          REG_CQ_SIZE: complete_log2_size <= write_value[4:0];
          REG_CQ_HEAD: complete_head <= write_value;
          REG_IRQ_ENABLE: irq_enable <= write_value[IRQ_CAUSES-1:0];
          REG_CACHE_CONTROL: begin
            cache_enable <= write_value[0];
            way_enable   <= write_value[CACHE_WAYS_LSB+:CACHE_WAYS];
          end
          REG_POWER_CONTROL: clock_gating <= write_value[0];
          default: ;
        endcase
      end
      if (state == APB_ABORT && abort_request.ready) abort_result <= abort_request.result;
    end
  end

  // one-cycle commands
  assign log_pop = register_write && register_offset == REG_LOG_POP && written_bits[0];
  assign log_clear_overflow = register_write && register_offset == REG_LOG_STATUS
      && written_bits[LOG_STATUS_OVERFLOW_BIT];
  assign count_clear = register_write && register_offset == REG_COUNT_CLEAR && written_bits[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cache_invalidate <= 1'b0;
    end else begin
      cache_invalidate <= register_write && register_offset == REG_CACHE_INVALIDATE
          && written_bits[0];
    end
  end

  // interrupts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      way_change_busy_q <= 1'b0;
    end else begin
      way_change_busy_q <= cache_control.way_change_busy;
    end
  end

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_COMPLETION] = ring.job_completed;
    irq_set[IRQ_JOB_ERROR] = ring.job_failed;
    irq_set[IRQ_QUEUE_HALT] = ring.queue_halted;
    irq_set[IRQ_LOG] = log_added;
    irq_set[IRQ_ABORT_IGNORED] = abort_ignored;
    irq_set[IRQ_WAY_CHANGE] = way_change_busy_q && !cache_control.way_change_busy;
  end

  assign irq_clear = register_write && register_offset == REG_IRQ_STATUS
      ? written_bits[IRQ_CAUSES-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
    end
  end

  assign irq = |(irq_status & irq_enable);

  // ring and cache outputs
  assign ring.enable = ring_enable;
  assign ring.submit_base = {submit_base, 6'b0};
  assign ring.submit_log2_size = submit_log2_size;
  assign ring.submit_tail = submit_tail;
  assign ring.complete_base = {complete_base, 5'b0};
  assign ring.complete_log2_size = complete_log2_size;
  assign ring.complete_head = complete_head;
  assign cache_control.enable = cache_enable;
  assign cache_control.way_enable = way_enable;
  assign cache_control.invalidate = cache_invalidate || scatter_invalidate;
  assign clock_gating_enable = clock_gating;

  // table descriptor ram
  mk_regs_table table_block (
      .clk(clk),
      .rst_n(rst_n),
      .capture(start),
      .table_index(table_index),
      .table_word(table_word),
      .write_data(pwdata),
      .write_mask(write_mask),
      .write(pwrite),
      .read_entry(state == APB_TABLE_START),
      .merge_entry(state == APB_TABLE_READ),
      .write_entry(state == APB_TABLE_WRITE),
      .access_write(access_write),
      .read_word(table_read_word),
      .snapshot_pending(snapshot_pending),
      .table_port(table_port)
  );

  // error log
  assign log_valid = {
    log_row_write1.valid,
    log_row_write0.valid,
    log_writer.valid,
    log_port1.valid,
    log_port0.valid,
    log_streamer.valid,
    log_engine.valid
  };
  assign log_entry[SOURCE_JOB_ENGINE[2:0]] = log_engine.entry;
  assign log_entry[SOURCE_STREAMER[2:0]] = log_streamer.entry;
  assign log_entry[SOURCE_PORT0[2:0]] = log_port0.entry;
  assign log_entry[SOURCE_PORT1[2:0]] = log_port1.entry;
  assign log_entry[SOURCE_WRITER[2:0]] = log_writer.entry;
  assign log_entry[5] = log_row_write0.entry;
  assign log_entry[6] = log_row_write1.entry;

  // the row writers log under their port's source code
  mk_regs_log #(
      .SOURCES(LOG_SOURCES),
      .SOURCE_CODES({
        SOURCE_PORT1,
        SOURCE_PORT0,
        SOURCE_WRITER,
        SOURCE_PORT1,
        SOURCE_PORT0,
        SOURCE_STREAMER,
        SOURCE_JOB_ENGINE
      })
  ) error_log (
      .clk(clk),
      .rst_n(rst_n),
      .source_valid(log_valid),
      .source_entry(log_entry),
      .pop(log_pop),
      .clear_overflow(log_clear_overflow),
      .count(log_count),
      .overflow(log_overflow),
      .dropped(log_dropped),
      .head_entry(log_head),
      .added(log_added)
  );

  // counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_read <= '0;
      hits <= '0;
      coalesced <= '0;
      stalls <= '0;
      rows_written <= '0;
    end else begin
      beats_read <= {counters_port1.read_beat, counters_port0.read_beat};
      hits <= {counters_port1.cache_hit, counters_port0.cache_hit};
      coalesced <= {counters_port1.coalesced, counters_port0.coalesced};
      stalls <= {counters_port1.stall, counters_port0.stall};
      rows_written <= {counters_port1.row_written, counters_port0.row_written};
    end
  end

  assign count_increment[COUNT_BYTES] = 8'(2'(beats_read[0]) + 2'(beats_read[1])) << 6;
  assign count_increment[COUNT_HITS] = 8'(2'(hits[0]) + 2'(hits[1]));
  assign count_increment[COUNT_COALESCED] = 8'(2'(coalesced[0]) + 2'(coalesced[1]));
  assign count_increment[COUNT_STALLS] = 8'(2'(stalls[0]) + 2'(stalls[1]));
  assign count_increment[COUNT_ROWS_WRITTEN] = 8'(2'(rows_written[0]) + 2'(rows_written[1]));

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    mk_regs_counter #(
        .INCREMENT_WIDTH(8)
    ) event_counter (
        .clk(clk),
        .rst_n(rst_n),
        .increment(count_increment[counter]),
        .clear(count_clear),
        .low(count_low[counter]),
        .high(count_high[counter])
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_high_snapshot[counter] <= '0;
      end else if (count_clear) begin
        count_high_snapshot[counter] <= '0;
      end else if (register_read && register_offset == COUNT_LOW_REGISTER[counter]) begin
        count_high_snapshot[counter] <= count_high[counter];
      end
    end
  end

endmodule
