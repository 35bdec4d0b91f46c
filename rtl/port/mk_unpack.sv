module mk_unpack
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mk_beat_if.sink beat,
    mk_job_if.unit jobs,
    mk_step_if.source step,
    output logic busy
);

  localparam int unsigned LATENCY = mk_fp_pkg::DEQUANT_LATENCY;
  localparam int unsigned BEAT_BYTES = ROW_BEAT_BYTES;
  localparam int unsigned WINDOW_WIDTH = $clog2(2 * BEAT_BYTES) + 1;
  localparam int unsigned INPUT_ENTRIES = 2;
  localparam int unsigned ELEMENT_WIDTH = $clog2(MAX_DIM + 1);

  typedef logic [WINDOW_WIDTH-1:0] window_t;
  typedef logic [ELEMENT_WIDTH-1:0] element_t;

  typedef enum logic [1:0] {
    CLASS_FLOAT32,
    CLASS_FLOAT16,
    CLASS_BFLOAT16,
    CLASS_DEQUANT
  } lane_class_e;

  typedef struct packed {
    logic [ROW_DATA_WIDTH-1:0] data;
    logic first;
    logic last;
    slot_t slot;
    acc_word_t bag;
    logic first_row;
    logic last_row;
    logic [5:0] offset;
    row_format_e format;
    logic [31:0] weight;
    logic blank;
    logic skip;
    logic error;
    logic [63:0] tail;
    dim_t dim;
    scatter_tag_t scatter;
  } input_entry_t;

  typedef struct packed {
    group_mask_t groups;
    acc_word_t word;
    acc_word_t bag;
    slot_t slot;
    logic [31:0] weight;
    logic first_row;
    logic row_end;
    logic bag_end;
    logic discard;
    scatter_tag_t scatter;
    logic error;
    lane_class_e lane_class;
  } step_control_t;

  // input buffer, so that beat.ready comes from a register
  input_entry_t input_buffer[INPUT_ENTRIES];
  logic [1:0] input_count;
  logic input_read;
  logic input_write;
  input_entry_t incoming;
  input_entry_t head;
  logic head_valid;
  logic head_pop;

  assign beat.ready = rst_n && input_count != 2'(INPUT_ENTRIES);
  assign input_write = beat.valid && beat.ready;
  assign head_valid = input_count != '0;
  assign head = input_buffer[input_read];

  always_comb begin
    incoming.data = beat.data;
    incoming.first = beat.first;
    incoming.last = beat.last;
    incoming.slot = beat.info.slot;
    incoming.bag = beat.info.bag;
    incoming.first_row = beat.info.first_row;
    incoming.last_row = beat.info.last_row;
    incoming.offset = beat.info.offset;
    incoming.format = beat.info.format;
    incoming.weight = beat.info.weight;
    incoming.blank = beat.info.zero;
    incoming.skip = beat.info.marker || beat.info.discard;
    incoming.error = beat.info.error;
    incoming.tail = beat.info.tail;
    incoming.dim = jobs.job[beat.info.slot].table_desc.dim;
    incoming.scatter = beat.info.scatter;
  end

  logic input_write_index;

  assign input_write_index = input_read ^ (input_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_count <= '0;
      input_read  <= 1'b0;
    end else begin
      input_count <= input_count + 2'(input_write) - 2'(head_pop);
      input_read  <= input_read ^ head_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (input_write) input_buffer[input_write_index] <= incoming;
  end

  // step schedule for the head beat
  logic advance;
  logic fresh;
  logic beat_started;
  window_t position;
  row_bytes_t remaining;
  element_t element;
  logic [ROW_DATA_WIDTH-1:0] held;

  row_format_e format;
  logic skip;
  logic blank;
  logic zero_values;
  window_t unit_bytes;
  element_t step_elements;
  row_bytes_t data_bytes;
  window_t current_position;
  row_bytes_t current_remaining;
  element_t current_element;
  window_t step_bytes;
  logic fits;
  logic emit;
  window_t next_position;
  row_bytes_t next_remaining;
  element_t next_element;
  window_t following_bytes;
  logic beat_done;

  assign format = head.format;
  assign skip = head.skip;
  assign blank = head.blank;
  assign zero_values = head.blank || head.error;

  // A dropped position of an adagrad run is one step without lanes, like a marker that is not
  // discarded. The momentum is a single fp32 element in lane 0.
  logic drop;
  logic single;
  dim_t head_dim;

  assign drop = head.blank && head.scatter.kind == ENTRY_RUN_GRADIENT;
  assign single = skip || drop;
  assign head_dim = head.scatter.kind == ENTRY_MOMENTUM ? dim_t'(1) : head.dim;

  always_comb begin
    case (format)
      FORMAT_FP32: begin
        step_elements = element_t'(16);
        data_bytes = row_bytes_t'(head_dim) << 2;
      end
      FORMAT_FP16, FORMAT_BF16: begin
        step_elements = element_t'(32);
        data_bytes = row_bytes_t'(head_dim) << 1;
      end
      FORMAT_INT8: begin
        step_elements = element_t'(64);
        data_bytes = row_bytes_t'(head_dim);
      end
      default: begin
        step_elements = element_t'(64);
        data_bytes = (row_bytes_t'(head_dim) + 1'b1) >> 1;
      end
    endcase
  end

  // position is the row's next byte counted from the start of the held beat
  assign unit_bytes = format == FORMAT_INT4 ? window_t'(BEAT_BYTES / 2) : window_t'(BEAT_BYTES);
  assign fresh = head.first && !beat_started;
  assign current_position = fresh ? window_t'(BEAT_BYTES) + window_t'(head.offset) : position;
  assign current_remaining = fresh ? (single ? row_bytes_t'(1) : data_bytes) : remaining;
  assign current_element = fresh ? '0 : element;
  assign step_bytes = current_remaining < row_bytes_t'(unit_bytes) ?
      window_t'(current_remaining) : unit_bytes;
  assign fits = current_position + step_bytes <= window_t'(2 * BEAT_BYTES);

  // a marker or discarded row is one step on its last beat, a row with no beats sends every step
  always_comb begin
    if (current_remaining == '0) emit = 1'b0;
    else if (skip) emit = head.last;
    else if (blank) emit = 1'b1;
    else emit = fits;
    emit = emit && head_valid && advance;
  end

  assign next_position = emit ? current_position + unit_bytes : current_position;
  assign next_remaining = !emit ? current_remaining :
      single ? '0 : current_remaining - row_bytes_t'(step_bytes);
  assign next_element = emit ? current_element + step_elements : current_element;
  assign following_bytes = next_remaining < row_bytes_t'(unit_bytes) ?
      window_t'(next_remaining) : unit_bytes;
  assign beat_done = next_remaining == '0 || single ||
      (!blank && next_position + following_bytes > window_t'(2 * BEAT_BYTES));
  assign head_pop = head_valid && advance && beat_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_started <= 1'b0;
    end else if (head_valid && advance) begin
      beat_started <= !head_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid && advance) begin
      position  <= head_pop ? next_position - window_t'(BEAT_BYTES) : next_position;
      remaining <= next_remaining;
      element   <= next_element;
    end
    if (head_pop) held <= head.data;
  end

  // funnel shift to the step's first byte at 4-byte granularity
  logic [2*ROW_DATA_WIDTH-1:0] window;
  logic [  ROW_DATA_WIDTH-1:0] aligned;

  assign window  = {head.data, held};
  assign aligned = ROW_DATA_WIDTH'(window >> {current_position[WINDOW_WIDTH-2:2], 5'b0});

  // step control
  step_control_t emitted;
  element_t lane_elements;
  logic [3:0] group_count;
  logic [2*LANE_GROUPS-1:0] group_span;

  assign lane_elements = element_t'(head_dim) - current_element < step_elements ?
      element_t'(head_dim) - current_element : step_elements;
  assign group_count = 4'((lane_elements + element_t'(GROUP_LANES - 1)) >> $clog2(GROUP_LANES));
  assign group_span = ((2 * LANE_GROUPS)'(1) << group_count) - 1'b1;

  // lanes past the end of the row in a partly used group carry +0.0
  logic [LANES-1:0] lane_span;
  logic [LANES-1:0] lane_live;

  assign lane_span = lane_elements >= element_t'(LANES) ? '1 :
      (LANES'(1) << lane_elements[5:0]) - 1'b1;
  assign lane_live = lane_span << current_element[5:0];

  always_comb begin
    emitted.groups = single ? '0 : LANE_GROUPS'(group_span << current_element[5:3]);
    emitted.word = head.bag + acc_word_t'(current_element >> $clog2(LANES));
    emitted.bag = head.bag;
    emitted.slot = head.slot;
    emitted.weight = head.weight;
    emitted.first_row = head.first_row;
    emitted.row_end = next_remaining == '0;
    emitted.bag_end = next_remaining == '0 && head.last_row;
    emitted.discard = skip;
    emitted.scatter = head.scatter;
    emitted.error = head.error;
    if (zero_values) emitted.lane_class = CLASS_FLOAT32;
    else if (format == FORMAT_FP32) emitted.lane_class = CLASS_FLOAT32;
    else if (format == FORMAT_FP16) emitted.lane_class = CLASS_FLOAT16;
    else if (format == FORMAT_BF16) emitted.lane_class = CLASS_BFLOAT16;
    else emitted.lane_class = CLASS_DEQUANT;
  end

  // lane operands
  logic [LANES-1:0][31:0] raw;
  logic [LANES-1:0][ 7:0] code;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      case (format)
        FORMAT_FP32: raw[l] = aligned[32*(l%16)+:32];
        default: raw[l] = {16'b0, aligned[16*(l%32)+:16]};
      endcase
      if (zero_values || !lane_live[l]) raw[l] = '0;
      code[l] = format == FORMAT_INT4 ? {4'b0, aligned[4*l+:4]} : aligned[8*l+:8];
    end
  end

  // scale and bias from the tail, fp16 pairs widened for int4
  logic [31:0] half_scale;
  logic [31:0] half_bias;
  logic [31:0] scale;
  logic [31:0] bias;

  mk_fp_widen u_scale_widen (
      .value  (head.tail[15:0]),
      .is_bf16(1'b0),
      .result (half_scale)
  );

  mk_fp_widen u_bias_widen (
      .value  (head.tail[31:16]),
      .is_bf16(1'b0),
      .result (half_bias)
  );

  assign scale = format == FORMAT_INT4 ? half_scale : head.tail[31:0];
  assign bias  = format == FORMAT_INT4 ? half_bias : head.tail[63:32];

  // control pipeline, held as a whole while the step waits
  logic [LATENCY:0] stage_valid;
  step_control_t stage[LATENCY+1];

  assign advance = !stage_valid[LATENCY] || step.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (advance) begin
      stage_valid <= {stage_valid[LATENCY-1:0], emit};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage[0] <= emitted;
      for (int i = 1; i <= LATENCY; i++) stage[i] <= stage[i-1];
    end
  end

  // Each lane group has one gated clock for the float path and one for the dequantize path. A clock
  // ticks only while a step in flight uses its group and path, so an idle group holds its operands.
  logic [LANE_GROUPS-1:0] float_enable;
  logic [LANE_GROUPS-1:0] dequant_enable;

  always_comb begin
    float_enable   = '0;
    dequant_enable = '0;
    if (emit) begin
      if (emitted.lane_class == CLASS_DEQUANT) dequant_enable = emitted.groups;
      else float_enable = emitted.groups;
    end
    for (int i = 0; i < LATENCY; i++) begin
      if (stage_valid[i]) begin
        if (stage[i].lane_class == CLASS_DEQUANT) dequant_enable |= stage[i].groups;
        else float_enable |= stage[i].groups;
      end
    end
    if (!advance) begin
      float_enable   = '0;
      dequant_enable = '0;
    end
  end

  lane_data_t float_value;
  lane_data_t dequant_value;

  for (genvar g = 0; g < LANE_GROUPS; g++) begin : g_group
    logic float_clk;
    logic dequant_clk;

    mk_clock_gate u_float_gate (
        .clk(clk),
        .enable(float_enable[g]),
        .test_enable(1'b0),
        .gated_clk(float_clk)
    );

    mk_clock_gate u_dequant_gate (
        .clk(clk),
        .enable(dequant_enable[g]),
        .test_enable(1'b0),
        .gated_clk(dequant_clk)
    );

    lane_class_e group_class;
    logic [31:0] group_scale;
    logic [31:0] group_bias;

    always_ff @(posedge float_clk) begin
      group_class <= emitted.lane_class;
    end

    always_ff @(posedge dequant_clk) begin
      group_scale <= scale;
      group_bias  <= bias;
    end

    for (genvar k = 0; k < GROUP_LANES; k++) begin : g_lane
      localparam int LANE = g * GROUP_LANES + k;

      logic [31:0] operand;
      logic [7:0] code_operand;
      logic live_operand;
      logic live_pipe[LATENCY];
      logic [31:0] dequant_result;
      logic [31:0] widened;
      logic [31:0] float_pipe[LATENCY];

      always_ff @(posedge float_clk) begin
        operand <= raw[LANE];
      end

      always_ff @(posedge dequant_clk) begin
        code_operand <= code[LANE];
        live_operand <= lane_live[LANE];
        live_pipe[0] <= live_operand;
        for (int i = 1; i < LATENCY; i++) live_pipe[i] <= live_pipe[i-1];
      end

      mk_fp_widen u_widen (
          .value  (operand[15:0]),
          .is_bf16(group_class == CLASS_BFLOAT16),
          .result (widened)
      );

      always_ff @(posedge float_clk) begin
        float_pipe[0] <= group_class == CLASS_FLOAT32 ? operand : widened;
        for (int i = 1; i < LATENCY; i++) float_pipe[i] <= float_pipe[i-1];
      end

      assign float_value[LANE] = float_pipe[LATENCY-1];

      mk_fp_dequant u_dequant (
          .clk(dequant_clk),
          .code(code_operand),
          .scale(group_scale),
          .bias(group_bias),
          .result(dequant_result)
      );

      assign dequant_value[LANE] = live_pipe[LATENCY-1] ? dequant_result : '0;
    end
  end

  // step output
  always_comb begin
    step.valid = stage_valid[LATENCY];
    step.groups = stage[LATENCY].groups;
    step.word = stage[LATENCY].word;
    step.bag = stage[LATENCY].bag;
    step.slot = stage[LATENCY].slot;
    step.weight = stage[LATENCY].weight;
    step.first_row = stage[LATENCY].first_row;
    step.row_end = stage[LATENCY].row_end;
    step.bag_end = stage[LATENCY].bag_end;
    step.discard = stage[LATENCY].discard;
    step.scatter = stage[LATENCY].scatter;
    step.error = stage[LATENCY].error;
    step.value = stage[LATENCY].lane_class == CLASS_DEQUANT ? dequant_value : float_value;
  end

  assign busy = input_count != '0 || stage_valid != '0;

endmodule
