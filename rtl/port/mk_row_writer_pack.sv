module mk_row_writer_pack
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // rows in the order of their addresses
    input  logic                              row_valid,
    output logic                              row_ready,
    input  logic                              row_drop,
    input  logic                              row_momentum,
    input  row_format_e                       row_format,
    input  logic        [                5:0] row_offset,
    input  row_bytes_t                        row_length,
    input  logic        [ROW_BEATS_WIDTH-1:0] row_beats,
    input  logic        [ROW_BEATS_WIDTH-1:0] row_first_beats,
    input  word_count_t                       row_words,

    // accumulator words of those rows
    input  logic       word_valid,
    output logic       word_ready,
    input  lane_data_t word,

    // aligned beats
    output logic                      beat_valid,
    input  logic                      beat_pop,
    output logic [ROW_DATA_WIDTH-1:0] beat_data,
    output logic [ROW_BEAT_BYTES-1:0] beat_strobe,
    output logic                      beat_last,
    output logic                      beat_momentum,

    output logic busy
);

  localparam int unsigned BEAT_FIFO_DEPTH = 8;
  localparam int unsigned CREDIT_WIDTH = $clog2(BEAT_FIFO_DEPTH + 1);
  localparam int unsigned HALF_LANES = ROW_BEAT_BYTES / 2;
  localparam int unsigned FP32_LANES = ROW_BEAT_BYTES / 4;

  typedef logic [ROW_BEATS_WIDTH-1:0] beat_index_t;

  // beat token, one per beat of a row
  typedef struct packed {
    logic data;
    logic first;
    logic last;
    logic momentum;
    logic [5:0] offset;
    logic full;
    logic [5:0] limit;
  } token_t;

  // current row
  logic active;
  logic drop;
  logic momentum;
  logic fp32_row;
  logic bf16_row;
  logic [5:0] offset;
  row_bytes_t length;
  beat_index_t chunks;
  beat_index_t beats;
  beat_index_t first_beats;
  word_count_t words_left;
  beat_index_t index;

  logic row_take;
  logic row_finish;
  logic data_token;
  logic token_issue;
  logic last_token;
  logic word_end;
  logic word_used;
  logic drop_use;
  logic credit_ok;
  logic [CREDIT_WIDTH-1:0] credits_used;
  row_span_t issue_limit;
  token_t issue_token;

  // word register
  lane_data_t word_data;
  logic word_loaded;
  logic word_take;

  assign credit_ok = credits_used < CREDIT_WIDTH'(BEAT_FIFO_DEPTH);
  assign data_token = index < chunks;
  assign last_token = index == beats - 1'b1;
  assign token_issue = active && !drop && credit_ok && (!data_token || word_loaded);
  assign word_end = fp32_row ? index[1:0] == 2'd3 : index[0];
  assign word_used = token_issue && data_token && (word_end || index == chunks - 1'b1);
  assign drop_use = active && drop && words_left != '0 && word_loaded;
  assign row_finish = token_issue && last_token ||
      active && drop && (words_left == '0 || words_left == word_count_t'(1) && drop_use);
  assign row_ready = !active || row_finish;
  assign row_take = row_valid && row_ready;

  // a word is taken as soon as the register empties, so the first word of the next row waits here
  assign word_ready = !word_loaded || word_used || drop_use;
  assign word_take = word_valid && word_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      word_loaded <= 1'b0;
    end else begin
      if (row_take) active <= 1'b1;
      else if (row_finish) active <= 1'b0;

      if (word_take) word_loaded <= 1'b1;
      else if (word_used || drop_use) word_loaded <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (word_take) word_data <= word;
  end

  always_ff @(posedge clk) begin
    if (row_take) begin
      drop <= row_drop;
      momentum <= row_momentum;
      fp32_row <= row_format == FORMAT_FP32;
      bf16_row <= row_format == FORMAT_BF16;
      offset <= row_offset;
      length <= row_length;
      chunks <= beats_held('0, row_length);
      beats <= row_beats;
      first_beats <= row_first_beats;
      words_left <= row_words;
      index <= '0;
    end else begin
      if (token_issue) index <= index + 1'b1;
      if (drop_use) words_left <= words_left - 1'b1;
    end
  end

  // strobe limit of the beat, in row bytes from the beat's first byte
  assign issue_limit = row_span(offset, length) - {index, 6'b000000};

  always_comb begin
    issue_token.data = data_token;
    issue_token.first = index == '0;
    issue_token.last = last_token || index == first_beats - 1'b1;
    issue_token.momentum = last_token && momentum;
    issue_token.offset = offset;
    issue_token.full = issue_limit[13:6] != '0;
    issue_token.limit = issue_limit[5:0];
  end

  // chunk select
  logic stage_valid;
  token_t stage_token;
  logic stage_fp32;
  logic stage_bf16;
  logic [HALF_LANES-1:0][31:0] stage_lanes;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= 1'b0;
    else stage_valid <= token_issue;
  end

  always_ff @(posedge clk) begin
    if (token_issue) begin
      stage_token <= issue_token;
      stage_fp32  <= fp32_row;
      stage_bf16  <= bf16_row;
      for (int lane = 0; lane < HALF_LANES; lane++) begin
        if (!fp32_row) begin
          stage_lanes[lane] <= index[0] ? word_data[HALF_LANES+lane] : word_data[lane];
        end else begin
          case (index[1:0])
            2'd0: stage_lanes[lane] <= word_data[lane%FP32_LANES];
            2'd1: stage_lanes[lane] <= word_data[FP32_LANES+lane%FP32_LANES];
            2'd2: stage_lanes[lane] <= word_data[2*FP32_LANES+lane%FP32_LANES];
            default: stage_lanes[lane] <= word_data[3*FP32_LANES+lane%FP32_LANES];
          endcase
        end
      end
    end
  end

  // narrowing, exact because the datapath already rounded to the table's precision
  logic [HALF_LANES-1:0][15:0] narrowed;

  for (genvar lane = 0; lane < HALF_LANES; lane++) begin : g_narrow
    mk_fp_narrow narrow (
        .value  (stage_lanes[lane]),
        .is_bf16(stage_bf16),
        .result (narrowed[lane])
    );
  end

  logic chunk_valid;
  token_t chunk_token;
  logic [ROW_DATA_WIDTH-1:0] chunk_data;
  logic [ROW_DATA_WIDTH-1:0] previous_data;

  always_ff @(posedge clk) begin
    if (!rst_n) chunk_valid <= 1'b0;
    else chunk_valid <= stage_valid;
  end

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      chunk_token <= stage_token;
      if (!stage_token.data) chunk_data <= '0;
      else if (stage_fp32) chunk_data <= stage_lanes[FP32_LANES-1:0];
      else chunk_data <= narrowed;
    end
    if (chunk_valid && chunk_token.data) previous_data <= chunk_data;
  end

  // shift to the row's byte offset, the spill of the previous chunk below it
  logic [ROW_DATA_WIDTH-1:0] aligned;
  logic [ROW_BEAT_BYTES-1:0] strobe;

  always_comb begin
    logic [ROW_DATA_WIDTH-1:0] previous;
    previous = chunk_token.first ? '0 : previous_data;
    for (int byte_index = 0; byte_index < ROW_BEAT_BYTES; byte_index++) begin
      if (6'(byte_index) >= chunk_token.offset) begin
        aligned[8*byte_index+:8] = chunk_data[8*6'(6'(byte_index)-chunk_token.offset)+:8];
      end else begin
        aligned[8*byte_index+:8] = previous[8*6'(6'(byte_index)-chunk_token.offset)+:8];
      end
      strobe[byte_index] = (!chunk_token.first || 6'(byte_index) >= chunk_token.offset) &&
          (chunk_token.full || 6'(byte_index) < chunk_token.limit);
    end
  end

  // credits cover every token in the pipeline and every beat buffered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_used <= '0;
    end else begin
      credits_used <= credits_used + CREDIT_WIDTH'(token_issue) - CREDIT_WIDTH'(beat_pop);
    end
  end

  // the credits bound the fifo, so its full flag is checked only by the fifo's checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic beat_fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */

  mk_fifo #(
      .DEPTH(BEAT_FIFO_DEPTH),
      .WIDTH(2 + ROW_BEAT_BYTES + ROW_DATA_WIDTH)
  ) beat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(chunk_valid),
      .push_data({chunk_token.last, chunk_token.momentum, strobe, aligned}),
      .pop(beat_pop),
      .pop_valid(beat_valid),
      .pop_data({beat_last, beat_momentum, beat_strobe, beat_data}),
      .full(beat_fifo_full)
  );

  assign busy = active || word_loaded || credits_used != '0;

endmodule
