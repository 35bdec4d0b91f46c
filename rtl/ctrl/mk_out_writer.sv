module mk_out_writer
  import mk_pkg::*;
  import mk_fp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mk_drain_if.sink drain0,
    mk_drain_if.sink drain1,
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

  // bag selection
  logic bag_active;
  logic bag_port;
  logic arbiter_last;
  logic pick_port;
  logic bag_take;
  /* verilator lint_off UNUSEDSIGNAL */
  // the bag number travels for the ports' logs and is not needed here
  drain_bag_t picked_bag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic write_bag_ready;
  write_bag_t write_bag;

  // current bag
  output_format_e bag_format;
  logic bag_mean;
  logic bag_empty;
  bag_count_t bag_count;
  logic [2:0] bag_offset;
  vector_bytes_t bag_length;
  dim_t elements_left;
  logic [4:0] words_left;
  logic [CHUNK_INDEX_WIDTH-1:0] chunk_index;
  logic [2:0] slice;
  logic flush_pending;

  // word buffer
  lane_data_t word_data;
  logic word_loaded;
  logic word_take;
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

  // round-robin bag choice
  always_comb begin
    if (drain0.bag_valid && drain1.bag_valid) begin
      pick_port = !arbiter_last;
    end else begin
      pick_port = drain1.bag_valid;
    end
  end

  assign picked_bag = pick_port ? drain1.bag : drain0.bag;
  assign bag_take = !bag_active && write_bag_ready && (drain0.bag_valid || drain1.bag_valid);
  assign drain0.bag_ready = bag_take && !pick_port;
  assign drain1.bag_ready = bag_take && pick_port;

  always_comb begin
    write_bag.slot = picked_bag.slot;
    write_bag.address = picked_bag.output_address;
    if (jobs.job[picked_bag.slot].output_format == OUTPUT_FP32) begin
      write_bag.length = vector_bytes_t'(jobs.job[picked_bag.slot].table_desc.dim) << 2;
    end else begin
      write_bag.length = vector_bytes_t'(jobs.job[picked_bag.slot].table_desc.dim) << 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arbiter_last <= 1'b0;
    end else if (bag_take) begin
      arbiter_last <= pick_port;
    end
  end

  // current bag state
  assign word_valid = bag_port ? drain1.word_valid : drain0.word_valid;
  assign word_in = bag_port ? drain1.word : drain0.word;
  assign last_slice = bag_format == OUTPUT_FP32 ? slice == 3'd7 : slice[1:0] == 2'd3;
  assign chunk_elements = bag_format == OUTPUT_FP32 ? dim_t'(8) : dim_t'(CHUNK_LANES);
  assign last_chunk = elements_left <= chunk_elements;
  assign credit_ok = credits_used < CREDIT_WIDTH'(BEAT_FIFO_DEPTH);
  assign chunk_issue = bag_active && !flush_pending && credit_ok && (bag_empty || word_loaded);
  assign flush_issue = bag_active && flush_pending && credit_ok;
  assign word_take = bag_active && !bag_empty && words_left != '0 && word_valid
      && (!word_loaded || (chunk_issue && (last_slice || last_chunk)));
  assign drain0.word_ready = word_take && !bag_port;
  assign drain1.word_ready = word_take && bag_port;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bag_active <= 1'b0;
      flush_pending <= 1'b0;
      word_loaded <= 1'b0;
    end else begin
      if (bag_take) begin
        bag_active <= 1'b1;
        flush_pending <= 1'b0;
      end else if (flush_issue) begin
        bag_active <= 1'b0;
        flush_pending <= 1'b0;
      end else if (chunk_issue && last_chunk) begin
        flush_pending <= 1'b1;
      end

      if (word_take) begin
        word_loaded <= 1'b1;
      end else if (chunk_issue && (last_slice || last_chunk)) begin
        word_loaded <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bag_take) begin
      bag_port <= pick_port;
      bag_format <= jobs.job[picked_bag.slot].output_format;
      bag_mean <= jobs.job[picked_bag.slot].pool == POOL_MEAN && !picked_bag.empty;
      bag_empty <= picked_bag.empty;
      bag_count <= picked_bag.count;
      bag_offset <= picked_bag.output_address[4:2];
      bag_length <= write_bag.length;
      elements_left <= jobs.job[picked_bag.slot].table_desc.dim;
      words_left <= picked_bag.empty ? 5'd0 : picked_bag.words;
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

  // divider operands, held while no chunk issues; a divisor of one passes every value unchanged
  always_ff @(posedge clk) begin
    if (chunk_issue) begin
      dividend <= chunk_values;
      divisor  <= bag_mean ? bag_count : 25'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      divide_token[0] <= '0;
    end else begin
      divide_token[0] <= issue_token;
    end
  end

  for (genvar stage = 1; stage <= TOKEN_DELAY; stage++) begin : g_token_delay
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        divide_token[stage] <= '0;
      end else begin
        divide_token[stage] <= divide_token[stage-1];
      end
    end
  end

  for (genvar lane = 0; lane < CHUNK_LANES; lane++) begin : g_lane
    mk_fp_divide divide (
        .clk(clk),
        .dividend(dividend[lane]),
        .divisor(divisor),
        .result(quotient[lane])
    );

    mk_fp_narrow narrow (
        .value  (quotient[lane]),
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
        pack_data <= quotient[7:0];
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

  assign busy = bag_active || credits_used != '0 || outstanding || drain0.bag_valid
      || drain1.bag_valid;

endmodule
