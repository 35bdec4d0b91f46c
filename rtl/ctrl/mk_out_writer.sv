module mk_out_writer
  import mk_pkg::*;
  import mk_fp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mk_drain_if.sink drain0,
    mk_drain_if.sink drain1,
    mk_bag_if.empty_sink empty_bags,
    mk_job_if.unit jobs,
    mk_axi_write_if.manager output_write,
    mk_job_event_if.source events,
    mk_log_if.source log,
    output logic outstanding,
    output logic busy
);

  localparam int unsigned CHUNK_LANES = CTL_BEAT_BYTES / 2;
  localparam int unsigned BEAT_FIFO_DEPTH = 24;
  localparam int unsigned CREDIT_WIDTH = $clog2(BEAT_FIFO_DEPTH + 1);
  localparam int unsigned TOKEN_DELAY = DIVIDE_LATENCY + NARROW_LATENCY;
  localparam int unsigned CHUNK_INDEX_WIDTH = 8;
  localparam int unsigned VECTOR_BYTES_WIDTH = 13;

  typedef logic [VECTOR_BYTES_WIDTH-1:0] vector_bytes_t;

  // token travelling down the conversion pipeline
  typedef struct packed {
    logic data;
    logic flush;
    output_format_e format;
    logic [CHUNK_INDEX_WIDTH-1:0] chunk;
    logic [2:0] offset;
    vector_bytes_t length;
  } token_t;

  // token after packing
  typedef struct packed {
    logic data;
    logic flush;
    logic [CHUNK_INDEX_WIDTH-1:0] chunk;
    logic [2:0] offset;
    vector_bytes_t length;
  } pack_token_t;

  // bag handed to the address side
  typedef struct packed {
    slot_t slot;
    address_t address;
    vector_bytes_t length;
  } write_bag_t;

  // bag sources, in round-robin order
  localparam int unsigned SOURCES = 3;

  typedef enum logic [1:0] {
    SOURCE_DRAIN0,
    SOURCE_DRAIN1,
    SOURCE_EMPTY
  } source_t;

  // bag selection
  logic [SOURCES-1:0] source_valid;
  source_t pick;
  source_t last_pick;
  logic bag_take;
  /* verilator lint_off UNUSEDSIGNAL */
  // the bag number travels for the ports' logs and is not needed here
  drain_bag_t picked_bag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic write_bag_ready;
  write_bag_t write_bag;
  logic picked_flush;

  // bag waiting to issue
  logic next_valid;
  source_t next_source;
  output_format_e next_format;
  logic next_mean;
  logic next_empty;
  bag_count_t next_count;
  logic [2:0] next_offset;
  vector_bytes_t next_length;
  dim_t next_dim;
  word_count_t next_words;
  logic next_flush;

  // current bag
  logic bag_active;
  source_t bag_source;
  output_format_e bag_format;
  logic bag_mean;
  logic bag_empty;
  bag_count_t bag_count;
  logic [2:0] bag_offset;
  vector_bytes_t bag_length;
  logic bag_flush;
  dim_t elements_left;
  word_count_t words_left;
  logic [CHUNK_INDEX_WIDTH-1:0] chunk_index;
  logic [2:0] slice;
  logic flush_pending;
  logic bag_finish;
  logic bag_load;

  // word buffer
  lane_data_t word_data;
  logic word_loaded;
  logic word_take;
  logic word_done;
  source_t word_source;
  logic word_valid;
  lane_data_t word_in;

  // chunk issue
  logic [CREDIT_WIDTH-1:0] credits_used;
  logic credit_ok;
  logic chunk_issue;
  logic flush_issue;
  logic last_slice;
  logic last_chunk;
  dim_t chunk_elements;
  logic [CHUNK_LANES-1:0][31:0] chunk_values;

  // conversion pipeline
  token_t issue_token;
  token_t divide_token[TOKEN_DELAY+1];
  logic [CHUNK_LANES-1:0][31:0] dividend;
  logic [24:0] divisor;
  logic [CHUNK_LANES-1:0][31:0] quotient;
  logic [CHUNK_LANES-1:0][31:0] converted;
  logic divide_skip;
  logic skip_issue;
  logic skipped;
  logic divide_pending;
  logic divide_data;
  logic divide_order_ok;
  logic divide_clk;
  logic [CHUNK_LANES-1:0][15:0] narrowed;
  pack_token_t pack_token;
  logic [CTL_DATA_WIDTH-1:0] pack_data;
  logic [CTL_DATA_WIDTH-1:0] previous_data;

  // alignment into beats
  logic [CTL_DATA_WIDTH-1:0] beat_data;
  logic [CTL_BEAT_BYTES-1:0] beat_strobe;
  logic beat_push;
  logic token_drop;
  vector_bytes_t beat_first;
  logic signed [VECTOR_BYTES_WIDTH+1:0] beat_end;
  logic beat_pop;
  logic beat_fifo_valid;

  // the credits bound the beat fifo, so its full flag is only checked by the fifo's checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic beat_fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CTL_DATA_WIDTH-1:0] beat_fifo_data;
  logic [CTL_BEAT_BYTES-1:0] beat_fifo_strobe;

  // round-robin bag choice over both ports and the empty bags
  assign source_valid[SOURCE_DRAIN0] = drain0.bag_valid;
  assign source_valid[SOURCE_DRAIN1] = drain1.bag_valid;
  assign source_valid[SOURCE_EMPTY]  = empty_bags.header_valid;

  function automatic source_t source_after(source_t source);
    return source == SOURCE_EMPTY ? SOURCE_DRAIN0 : source_t'(source + 1'b1);
  endfunction

  always_comb begin
    source_t candidate;
    logic found;
    pick = last_pick;
    candidate = last_pick;
    found = 1'b0;
    for (int step = 0; step < SOURCES; step++) begin
      candidate = source_after(candidate);
      if (!found && source_valid[candidate]) begin
        pick  = candidate;
        found = 1'b1;
      end
    end
  end

  always_comb begin
    case (pick)
      SOURCE_DRAIN0: picked_bag = drain0.bag;
      SOURCE_DRAIN1: picked_bag = drain1.bag;
      default: begin
        picked_bag = '0;
        picked_bag.slot = empty_bags.header.slot;
        picked_bag.output_address = empty_bags.header.output_address;
        picked_bag.empty = 1'b1;
      end
    endcase
  end

  assign bag_take = source_valid != '0 && write_bag_ready && (!next_valid || bag_load);
  assign drain0.bag_ready = bag_take && pick == SOURCE_DRAIN0;
  assign drain1.bag_ready = bag_take && pick == SOURCE_DRAIN1;
  assign empty_bags.header_ready = bag_take && pick == SOURCE_EMPTY;

  always_comb begin
    write_bag.slot = picked_bag.slot;
    write_bag.address = picked_bag.output_address;
    if (jobs.job[picked_bag.slot].output_format == OUTPUT_FP32) begin
      write_bag.length = vector_bytes_t'(jobs.job[picked_bag.slot].table_desc.dim) << 2;
    end else begin
      write_bag.length = vector_bytes_t'(jobs.job[picked_bag.slot].table_desc.dim) << 1;
    end
  end

  // the flush token is issued only when the vector spills past the beat of its last chunk
  logic [CTL_OFFSET_WIDTH-1:0] last_chunk_end;

  assign last_chunk_end = CTL_OFFSET_WIDTH'(write_bag.length - 1'b1);
  assign picked_flush   = 6'({picked_bag.output_address[4:2], 2'b00}) + 6'(last_chunk_end) > 6'd31;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_pick <= SOURCE_EMPTY;
    end else if (bag_take) begin
      last_pick <= pick;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) next_valid <= 1'b0;
    else if (bag_take) next_valid <= 1'b1;
    else if (bag_load) next_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (bag_take) begin
      next_source <= pick;
      next_format <= jobs.job[picked_bag.slot].output_format;
      next_mean <= jobs.job[picked_bag.slot].pool == POOL_MEAN && !picked_bag.empty;
      next_empty <= picked_bag.empty;
      next_count <= picked_bag.count;
      next_offset <= picked_bag.output_address[4:2];
      next_length <= write_bag.length;
      next_dim <= jobs.job[picked_bag.slot].table_desc.dim;
      next_words <= picked_bag.empty ? '0 : picked_bag.words;
      next_flush <= picked_flush;
    end
  end

  // The next bag loads in the cycle its predecessor issues its last token, so bags follow each
  // other without a gap, and its first word is taken in that cycle too.
  assign last_slice = bag_format == OUTPUT_FP32 ? slice == 3'd7 : slice[1:0] == 2'd3;
  assign chunk_elements = bag_format == OUTPUT_FP32 ? dim_t'(8) : dim_t'(CHUNK_LANES);
  assign last_chunk = elements_left <= chunk_elements;
  assign credit_ok = credits_used < CREDIT_WIDTH'(BEAT_FIFO_DEPTH);
  assign chunk_issue = bag_active && !flush_pending && credit_ok && (bag_empty || word_loaded)
      && divide_order_ok;
  assign flush_issue = bag_active && flush_pending && credit_ok && divide_order_ok;
  assign bag_finish = flush_issue || chunk_issue && last_chunk && !bag_flush;
  assign bag_load = next_valid && (!bag_active || bag_finish);

  // word of the current bag, or the first word of the bag that loads
  assign word_done = chunk_issue && (last_slice || last_chunk);
  assign word_source = bag_load ? next_source : bag_source;
  assign word_valid = word_source == SOURCE_DRAIN1 ? drain1.word_valid :
      word_source == SOURCE_DRAIN0 && drain0.word_valid;
  assign word_in = word_source == SOURCE_DRAIN1 ? drain1.word : drain0.word;
  assign word_take = word_valid && (bag_load ? next_words != '0 :
      bag_active && words_left != '0 && (!word_loaded || word_done));
  assign drain0.word_ready = word_take && word_source == SOURCE_DRAIN0;
  assign drain1.word_ready = word_take && word_source == SOURCE_DRAIN1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bag_active <= 1'b0;
      flush_pending <= 1'b0;
      word_loaded <= 1'b0;
    end else begin
      if (bag_load) begin
        bag_active <= 1'b1;
        flush_pending <= 1'b0;
      end else if (bag_finish) begin
        bag_active <= 1'b0;
        flush_pending <= 1'b0;
      end else if (chunk_issue && last_chunk) begin
        flush_pending <= 1'b1;
      end

      if (word_take) begin
        word_loaded <= 1'b1;
      end else if (word_done || bag_load) begin
        word_loaded <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bag_load) begin
      bag_source <= next_source;
      bag_format <= next_format;
      bag_mean <= next_mean;
      bag_empty <= next_empty;
      bag_count <= next_count;
      bag_offset <= next_offset;
      bag_length <= next_length;
      bag_flush <= next_flush;
      elements_left <= next_dim;
      words_left <= next_words - word_count_t'(word_take);
      chunk_index <= '0;
      slice <= '0;
    end else begin
      if (word_take) begin
        words_left <= words_left - 1'b1;
      end
      if (chunk_issue) begin
        elements_left <= elements_left - chunk_elements;
        chunk_index <= chunk_index + 1'b1;
        slice <= last_slice ? 3'd0 : slice + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_take) begin
      word_data <= word_in;
    end
  end

  // chunk of the current word, zeros for an empty bag
  always_comb begin
    for (int lane = 0; lane < CHUNK_LANES; lane++) begin
      if (bag_empty) begin
        chunk_values[lane] = '0;
      end else if (bag_format == OUTPUT_FP32) begin
        chunk_values[lane] = lane < 8 ? word_data[6'({slice, 3'b000})+6'(lane)] : 32'h0;
      end else begin
        chunk_values[lane] = word_data[6'({slice[1:0], 4'b0000})+6'(lane)];
      end
    end
  end

  always_comb begin
    issue_token.data   = chunk_issue;
    issue_token.flush  = flush_issue;
    issue_token.format = bag_format;
    issue_token.chunk  = chunk_index;
    issue_token.offset = bag_offset;
    issue_token.length = bag_length;
  end

  // Only mean bags go through the dividers, whose clock runs while a mean chunk is in them. Other
  // tokens skip to the last stage and take the operand register as their result, so they wait
  // until no mean token is ahead of them to keep the chunks in order.
  assign divide_skip = !bag_mean;
  assign divide_order_ok = !divide_skip || !divide_pending;
  assign skip_issue = divide_skip && (chunk_issue || flush_issue);

  always_comb begin
    divide_pending = 1'b0;
    divide_data = 1'b0;
    for (int stage = 0; stage < TOKEN_DELAY; stage++) begin
      divide_pending |= divide_token[stage].data || divide_token[stage].flush;
      divide_data |= divide_token[stage].data;
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_issue) dividend <= chunk_values;
    if (chunk_issue && !divide_skip) divisor <= bag_count;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      divide_token[0] <= '0;
      skipped <= 1'b0;
    end else begin
      divide_token[0] <= divide_skip ? '0 : issue_token;
      skipped <= skip_issue;
    end
  end

  for (genvar stage = 1; stage <= TOKEN_DELAY; stage++) begin : g_token_delay
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        divide_token[stage] <= '0;
      end else if (stage == TOKEN_DELAY && skip_issue) begin
        divide_token[stage] <= issue_token;
      end else begin
        divide_token[stage] <= divide_token[stage-1];
      end
    end
  end

  mk_clock_gate divide_gate (
      .clk(clk),
      .enable(divide_data),
      .test_enable(1'b0),
      .gated_clk(divide_clk)
  );

  for (genvar lane = 0; lane < CHUNK_LANES; lane++) begin : g_lane
    mk_fp_divide divide (
        .clk(divide_clk),
        .dividend(dividend[lane]),
        .divisor(divisor),
        .result(quotient[lane])
    );

    // a skipped chunk leaves as it came, with the dividers' canonical nan
    always_comb begin
      if (!skipped) begin
        converted[lane] = quotient[lane];
      end else if (dividend[lane][30:23] == 8'hff && dividend[lane][22:0] != '0) begin
        converted[lane] = FP32_CANONICAL_NAN;
      end else begin
        converted[lane] = dividend[lane];
      end
    end

    mk_fp_narrow narrow (
        .value  (converted[lane]),
        .is_bf16(divide_token[TOKEN_DELAY].format == OUTPUT_BF16),
        .result (narrowed[lane])
    );
  end

  // pack one chunk of 32 bytes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pack_token <= '0;
    end else begin
      pack_token.data   <= divide_token[TOKEN_DELAY].data;
      pack_token.flush  <= divide_token[TOKEN_DELAY].flush;
      pack_token.chunk  <= divide_token[TOKEN_DELAY].chunk;
      pack_token.offset <= divide_token[TOKEN_DELAY].offset;
      pack_token.length <= divide_token[TOKEN_DELAY].length;
    end
  end

  always_ff @(posedge clk) begin
    if (divide_token[TOKEN_DELAY].data) begin
      if (divide_token[TOKEN_DELAY].format == OUTPUT_FP32) begin
        pack_data <= converted[7:0];
      end else begin
        pack_data <= narrowed;
      end
    end
  end

  // shift chunks to the beat grid of the output address
  always_ff @(posedge clk) begin
    if (pack_token.data) begin
      previous_data <= pack_data;
    end
  end

  always_comb begin
    logic [CTL_DATA_WIDTH-1:0] current;
    logic [CTL_DATA_WIDTH-1:0] previous;
    logic [5:0] shift;
    current = pack_token.flush ? '0 : pack_data;
    previous = pack_token.chunk == '0 && pack_token.data ? '0 : previous_data;
    shift = {1'b0, pack_token.offset, 2'b00};
    for (int byte_index = 0; byte_index < CTL_BEAT_BYTES; byte_index++) begin
      if (6'(byte_index) >= shift) begin
        beat_data[8*byte_index+:8] = current[8*(6'(byte_index)-shift)+:8];
      end else begin
        beat_data[8*byte_index+:8] = previous[8*(6'(byte_index)+6'(CTL_BEAT_BYTES)-shift)+:8];
      end
    end
  end

  always_comb begin
    beat_first = pack_token.chunk == '0 && pack_token.data
        ? vector_bytes_t'({pack_token.offset, 2'b00}) : vector_bytes_t'(0);
    beat_end = $signed({2'b00, pack_token.length}) + $signed({10'd0, pack_token.offset, 2'b00}) -
        $signed({1'b0, pack_token.chunk, 5'b00000});
    for (int byte_index = 0; byte_index < CTL_BEAT_BYTES; byte_index++) begin
      beat_strobe[byte_index] = vector_bytes_t'(byte_index) >= beat_first &&
          $signed((VECTOR_BYTES_WIDTH + 2)'(byte_index)) < beat_end;
    end
  end

  // the flush token makes a beat only when the vector spills past its last chunk
  assign beat_push  = pack_token.data || (pack_token.flush && beat_strobe != '0);
  assign token_drop = pack_token.flush && beat_strobe == '0;

  // credits cover every token in the pipeline and every beat buffered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_used <= '0;
    end else begin
      credits_used <= credits_used + CREDIT_WIDTH'(chunk_issue || flush_issue)
          - CREDIT_WIDTH'(beat_pop) - CREDIT_WIDTH'(token_drop);
    end
  end

  mk_fifo #(
      .DEPTH(BEAT_FIFO_DEPTH),
      .WIDTH(CTL_DATA_WIDTH + CTL_BEAT_BYTES)
  ) beat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(beat_push),
      .push_data({beat_strobe, beat_data}),
      .pop(beat_pop),
      .pop_valid(beat_fifo_valid),
      .pop_data({beat_fifo_strobe, beat_fifo_data}),
      .full(beat_fifo_full)
  );

  // address, write and response side
  mk_out_writer_axi axi_side (
      .clk(clk),
      .rst_n(rst_n),
      .bag_valid(bag_take),
      .bag_ready(write_bag_ready),
      .bag_slot(write_bag.slot),
      .bag_address(write_bag.address),
      .bag_length(write_bag.length),
      .jobs(jobs),
      .beat_valid(beat_fifo_valid),
      .beat_data(beat_fifo_data),
      .beat_strobe(beat_fifo_strobe),
      .beat_pop(beat_pop),
      .output_write(output_write),
      .events(events),
      .log(log),
      .outstanding(outstanding)
  );

  assign busy = bag_active || next_valid || credits_used != '0 || outstanding || drain0.bag_valid
      || drain1.bag_valid || empty_bags.header_valid;

endmodule
