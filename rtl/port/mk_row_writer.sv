module mk_row_writer
  import mk_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    mk_row_drain_if.sink drain,
    mk_job_if.unit jobs,
    mk_axi_write_if.manager axi,
    mk_update_status_if.writer status,
    mk_job_event_if.source events,
    mk_log_if.source log,
    mk_counter_if.source counters,
    output logic busy
);

  localparam int unsigned ROW_QUEUE_DEPTH = 2;
  localparam int unsigned MOMENTUM_QUEUE_DEPTH = 4;
  localparam int unsigned MOMENTUM_WORDS = ROW_BEAT_BYTES / 4;
  localparam int unsigned MOMENTUM_WORD_WIDTH = $clog2(MOMENTUM_WORDS);
  localparam int unsigned BURST_COUNT_WIDTH = 6;
  localparam int unsigned WORD_COUNT_WIDTH = 7;
  localparam int unsigned PAGE_BEATS = 4096 / ROW_BEAT_BYTES;

  typedef logic [ROW_BEATS_WIDTH-1:0] beats_t;

  // row handed to the data side
  typedef struct packed {
    logic drop;
    logic momentum;
    row_format_e format;
    logic [5:0] offset;
    row_bytes_t length;
    beats_t beats;
    beats_t first_beats;
    word_count_t words;
  } data_row_t;

  // row sizes from the table of the row's job
  row_format_e take_format;
  row_bytes_t take_length;
  beats_t take_beats;
  beats_t take_page_beats;

  assign take_format = jobs.job[drain.row.slot].table_desc.format;
  assign take_length = row_bytes(jobs.job[drain.row.slot].table_desc.dim, take_format);
  assign take_beats = beats_held(drain.row.address[5:0], take_length);
  assign take_page_beats = beats_t'(PAGE_BEATS) - beats_t'(drain.row.address[11:6]);

  // row waiting for its addresses
  logic header_valid;
  row_drain_t header;
  row_format_e header_format;
  row_bytes_t header_length;
  beats_t header_beats;
  beats_t header_first_beats;
  logic header_split;
  logic second_pending;
  logic momentum_pending;

  logic header_take;
  logic header_leave;
  logic header_dead;
  logic aw_free;
  logic queue_full;
  logic drop;
  logic drop_ready;
  logic issue_first;
  logic issue_second;
  logic issue_momentum;
  logic momentum_full;
  logic row_done;
  logic id_free;
  axi_id_t free_id;
  logic aw_valid;

  // A row is dropped or issued only while no address waits, so a row decided before an abort
  // never has its first address go out after it. A dropped row is reported written in the cycle
  // a response would use, so it waits while a response is offered. Once the first address is
  // out, the second burst and the momentum follow whatever happens to the job.
  assign aw_free = !aw_valid || axi.awready;
  assign header_dead = header.failed || jobs.aborted[header.slot];
  assign drop_ready = !axi.bvalid;
  assign drop = header_valid && !second_pending && !momentum_pending && header_dead &&
      !queue_full && drop_ready;
  assign issue_first = header_valid && !second_pending && !momentum_pending && !header_dead &&
      !queue_full && aw_free && id_free;
  assign issue_second = second_pending && aw_free;
  assign issue_momentum = momentum_pending && aw_free && !momentum_full;
  assign row_done = issue_first && !header_split || issue_second;
  assign header_leave = drop || row_done && !header.momentum_valid || issue_momentum;
  assign header_take = drain.row_valid && drain.row_ready;
  assign drain.row_ready = rst_n && (!header_valid || header_leave);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_valid <= 1'b0;
      second_pending <= 1'b0;
      momentum_pending <= 1'b0;
    end else begin
      if (header_take) header_valid <= 1'b1;
      else if (header_leave) header_valid <= 1'b0;

      if (issue_first && header_split) second_pending <= 1'b1;
      else if (issue_second) second_pending <= 1'b0;

      if (row_done && header.momentum_valid) momentum_pending <= 1'b1;
      else if (issue_momentum) momentum_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (header_take) begin
      header <= drain.row;
      header_format <= take_format;
      header_length <= take_length;
      header_beats <= take_beats;
      header_split <= take_beats > take_page_beats;
      header_first_beats <= take_beats > take_page_beats ? take_page_beats : take_beats;
    end
  end

  // address channel, valid and ready outputs low in reset
  always_ff @(posedge clk) begin
    if (!rst_n) aw_valid <= 1'b0;
    else if (issue_first || issue_second || issue_momentum) aw_valid <= 1'b1;
    else if (axi.awready) aw_valid <= 1'b0;
  end

  assign axi.awvalid = aw_valid && rst_n;

  always_ff @(posedge clk) begin
    if (issue_first) begin
      axi.awid   <= free_id;
      axi.awaddr <= {header.address[ADDR_WIDTH-1:6], 6'b000000};
      axi.awlen  <= 8'(header_first_beats - 1'b1);
    end else if (issue_second) begin
      axi.awaddr <= {header.address[ADDR_WIDTH-1:12] + 1'b1, 12'h000};
      axi.awlen  <= 8'(header_beats - header_first_beats - 1'b1);
    end else if (issue_momentum) begin
      axi.awaddr <= {header.momentum_address[ADDR_WIDTH-1:6], 6'b000000};
      axi.awlen  <= '0;
    end
  end

  assign axi.awsize  = 3'd6;
  assign axi.awburst = AXI_BURST_INCR;

  // rows to the data side in address order, dropped ones only to consume their words
  data_row_t queue_push_row;
  data_row_t queue_row;
  logic queue_valid;
  logic queue_ready;

  assign queue_push_row = '{
          drop: drop,
          momentum: header.momentum_valid,
          format: header_format,
          offset: header.address[5:0],
          length: header_length,
          beats: header_beats,
          first_beats: header_first_beats,
          words: header.words
      };

  mk_fifo #(
      .DEPTH(ROW_QUEUE_DEPTH),
      .WIDTH($bits(data_row_t))
  ) row_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(drop || issue_first),
      .push_data(queue_push_row),
      .pop(queue_valid && queue_ready),
      .pop_valid(queue_valid),
      .pop_data(queue_row),
      .full(queue_full)
  );

  // words are taken only behind the header of their row
  logic [WORD_COUNT_WIDTH-1:0] words_announced;
  logic word_allowed;

  assign word_allowed = rst_n && words_announced != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_announced <= '0;
    end else begin
      words_announced <= words_announced + (header_take ? WORD_COUNT_WIDTH'(drain.row.words) : '0) -
          WORD_COUNT_WIDTH'(drain.word_valid && drain.word_ready);
    end
  end

  // words to beats
  logic pack_word_ready;
  logic beat_valid;
  logic beat_pop;
  logic [ROW_DATA_WIDTH-1:0] beat_data;
  logic [ROW_BEAT_BYTES-1:0] beat_strobe;
  logic beat_last;
  logic beat_momentum;
  logic pack_busy;

  mk_row_writer_pack u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .row_valid(queue_valid),
      .row_ready(queue_ready),
      .row_drop(queue_row.drop),
      .row_momentum(queue_row.momentum),
      .row_format(queue_row.format),
      .row_offset(queue_row.offset),
      .row_length(queue_row.length),
      .row_beats(queue_row.beats),
      .row_first_beats(queue_row.first_beats),
      .row_words(queue_row.words),
      .word_valid(drain.word_valid && word_allowed),
      .word_ready(pack_word_ready),
      .word(drain.word),
      .beat_valid(beat_valid),
      .beat_pop(beat_pop),
      .beat_data(beat_data),
      .beat_strobe(beat_strobe),
      .beat_last(beat_last),
      .beat_momentum(beat_momentum),
      .busy(pack_busy)
  );

  assign drain.word_ready = word_allowed && pack_word_ready;

  // momentum values in row order, each sent as one beat right after its row's last beat
  logic momentum_valid;
  logic momentum_pop;
  logic momentum_turn;
  logic [31:0] momentum_value;
  logic [MOMENTUM_WORD_WIDTH-1:0] momentum_word;
  logic [ROW_DATA_WIDTH-1:0] momentum_data;
  logic [ROW_BEAT_BYTES-1:0] momentum_strobe;

  mk_fifo #(
      .DEPTH(MOMENTUM_QUEUE_DEPTH),
      .WIDTH(32 + MOMENTUM_WORD_WIDTH)
  ) momentum_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(issue_momentum),
      .push_data({header.momentum, header.momentum_address[5:2]}),
      .pop(momentum_pop),
      .pop_valid(momentum_valid),
      .pop_data({momentum_value, momentum_word}),
      .full(momentum_full)
  );

  always_comb begin
    for (int word = 0; word < MOMENTUM_WORDS; word++) begin
      momentum_data[32*word+:32] = momentum_word == MOMENTUM_WORD_WIDTH'(word) ? momentum_value : '0;
      momentum_strobe[4*word+:4] = momentum_word == MOMENTUM_WORD_WIDTH'(word) ? 4'hF : 4'h0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) momentum_turn <= 1'b0;
    else if (beat_pop && beat_momentum) momentum_turn <= 1'b1;
    else if (momentum_pop) momentum_turn <= 1'b0;
  end

  // write channel, a burst's data only after its address
  logic [BURST_COUNT_WIDTH-1:0] addressed;

  assign axi.wvalid = rst_n && addressed != '0 && (momentum_turn ? momentum_valid : beat_valid);
  assign axi.wdata = momentum_turn ? momentum_data : beat_data;
  assign axi.wstrb = momentum_turn ? momentum_strobe : beat_strobe;
  assign axi.wlast = momentum_turn || beat_last;
  assign beat_pop = axi.wvalid && axi.wready && !momentum_turn;
  assign momentum_pop = axi.wvalid && axi.wready && momentum_turn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addressed <= '0;
    end else begin
      addressed <= addressed + BURST_COUNT_WIDTH'(axi.awvalid && axi.awready) -
          BURST_COUNT_WIDTH'(beat_pop && beat_last || momentum_pop);
    end
  end

  // responses
  logic outstanding;
  logic row_written;

  assign axi.bready = rst_n;

  mk_row_writer_response #(
      .PORT_INDEX(PORT_INDEX)
  ) u_response (
      .clk(clk),
      .rst_n(rst_n),
      .id_free(id_free),
      .free_id(free_id),
      .allocate(issue_first),
      .allocate_closing(header.closing),
      .allocate_slot(header.slot),
      .allocate_address(header.address),
      .allocate_split(header_split),
      .allocate_momentum(header.momentum_valid),
      .allocate_momentum_address(header.momentum_address),
      .drop(drop),
      .drop_closing(header.closing),
      .response_valid(axi.bvalid && axi.bready),
      .response_id(axi.bid),
      .response_error(axi.bresp == AXI_RESP_SLVERR || axi.bresp == AXI_RESP_DECERR),
      .jobs(jobs),
      .status(status),
      .events(events),
      .log(log),
      .row_written(row_written),
      .outstanding(outstanding)
  );

  assign counters.read_beat = 1'b0;
  assign counters.cache_hit = 1'b0;
  assign counters.coalesced = 1'b0;
  assign counters.stall = 1'b0;
  assign counters.row_written = row_written;

  assign busy = header_valid || queue_valid || pack_busy || aw_valid || addressed != '0 ||
      momentum_valid || momentum_turn || outstanding;

endmodule
