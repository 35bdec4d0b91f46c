module mk_job_engine_check
  import mk_pkg::*;
#(
    localparam int unsigned DESCRIPTOR_WORDS = JOB_WORD_EPS + 1
) (
    input logic clk,
    input logic rst_n,

    // descriptor in
    input  logic                              descriptor_valid,
    output logic                              descriptor_ready,
    input  logic [DESCRIPTOR_WORDS-1:0][31:0] descriptor,
    input  seq_t                              descriptor_seq,

    // table snapshot
    mk_table_if.engine table_port,

    // checked job out
    output logic                      result_valid,
    input  logic                      result_accept,
    output job_t                      result_job,
    output logic [INVALID_CAUSES-1:0] result_cause
);

  localparam int unsigned PRODUCT_WIDTH = ADDR_WIDTH + 2;

  typedef enum logic [2:0] {
    CHECK_IDLE = 3'd0,
    CHECK_REQUEST = 3'd1,
    CHECK_WAIT = 3'd2,
    CHECK_MULTIPLY = 3'd3,
    CHECK_DECIDE = 3'd4,
    CHECK_DONE = 3'd5
  } check_state_e;

  check_state_e state;
  logic [TABLE_ID_WIDTH-1:0] table_id;
  logic control_reserved;
  logic [3:0][15:0] address_high;
  logic [PRODUCT_WIDTH-1:0] product;
  logic [PRODUCT_WIDTH-1:0] product_next;
  logic product_overflow;
  logic pitch_bit;
  logic [PRODUCT_WIDTH-1:0] product_addend;
  logic [$clog2(PITCH_WIDTH)-1:0] multiply_step;
  logic [ADDR_WIDTH:0] table_end;
  row_bytes_t table_row_bytes;
  row_bytes_t output_row_bytes;
  logic [ADDR_WIDTH+1:0] momentum_end;
  logic [1:0] operation;
  logic [INVALID_CAUSES-1:0] cause;
  logic index_misaligned;
  logic offset_misaligned;

  assign descriptor_ready = state == CHECK_IDLE;
  assign result_valid = state == CHECK_DONE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CHECK_IDLE;
    end else begin
      unique case (state)
        CHECK_IDLE: if (descriptor_valid) state <= CHECK_REQUEST;
        CHECK_REQUEST: if (table_port.request_ready) state <= CHECK_WAIT;
        CHECK_WAIT: if (table_port.response_valid) state <= CHECK_MULTIPLY;
        CHECK_MULTIPLY: if (multiply_step == '1) state <= CHECK_DECIDE;
        CHECK_DECIDE: state <= CHECK_DONE;
        CHECK_DONE: if (result_accept) state <= CHECK_IDLE;
        default: state <= CHECK_IDLE;
      endcase
    end
  end

  // descriptor fields
  always_ff @(posedge clk) begin
    if (state == CHECK_IDLE && descriptor_valid) begin
      table_id <= descriptor[JOB_WORD_CONTROL][JOB_CONTROL_TABLE_LSB+:TABLE_ID_WIDTH];
      control_reserved <= descriptor[JOB_WORD_CONTROL][31:JOB_CONTROL_ADAGRAD_BIT+1] != '0
          || descriptor[JOB_WORD_CONTROL][JOB_CONTROL_POOL_LSB-1:TABLE_ID_WIDTH] != '0;
      address_high[0] <= descriptor[JOB_WORD_INDEX_HI][31:16];
      address_high[1] <= descriptor[JOB_WORD_OFFSET_HI][31:16];
      address_high[2] <= descriptor[JOB_WORD_WEIGHT_HI][31:16];
      address_high[3] <= descriptor[JOB_WORD_OUTPUT_HI][31:16];
      result_job.seq <= descriptor_seq;
      result_job.pool <= pool_mode_e'(descriptor[JOB_WORD_CONTROL][JOB_CONTROL_POOL_LSB+:2]);
      result_job.output_format <= output_format_e'(
          descriptor[JOB_WORD_CONTROL][JOB_CONTROL_OUTPUT_LSB+:2]);
      result_job.index64 <= descriptor[JOB_WORD_CONTROL][JOB_CONTROL_INDEX64_BIT];
      result_job.range_rule <= range_rule_e'(descriptor[JOB_WORD_CONTROL][JOB_CONTROL_RANGE_BIT]);
      result_job.irq_on_completion <= descriptor[JOB_WORD_CONTROL][JOB_CONTROL_IRQ_BIT];
      operation <= descriptor[JOB_WORD_CONTROL][JOB_CONTROL_ADAGRAD_BIT:JOB_CONTROL_SCATTER_BIT];
      result_job.scatter <=
          descriptor[JOB_WORD_CONTROL][JOB_CONTROL_ADAGRAD_BIT:JOB_CONTROL_SCATTER_BIT] == 2'd1;
      result_job.adagrad <=
          descriptor[JOB_WORD_CONTROL][JOB_CONTROL_ADAGRAD_BIT:JOB_CONTROL_SCATTER_BIT] == 2'd2;
      result_job.bags <= descriptor[JOB_WORD_BAGS];
      result_job.index_base <= {
        descriptor[JOB_WORD_INDEX_HI][ADDR_WIDTH-33:0], descriptor[JOB_WORD_INDEX_LO]
      };
      result_job.offset_base <= {
        descriptor[JOB_WORD_OFFSET_HI][ADDR_WIDTH-33:0], descriptor[JOB_WORD_OFFSET_LO]
      };
      result_job.weight_base <= {
        descriptor[JOB_WORD_WEIGHT_HI][ADDR_WIDTH-33:0], descriptor[JOB_WORD_WEIGHT_LO]
      };
      result_job.output_base <= {
        descriptor[JOB_WORD_OUTPUT_HI][ADDR_WIDTH-33:0], descriptor[JOB_WORD_OUTPUT_LO]
      };
      result_job.output_stride <= descriptor[JOB_WORD_STRIDE];
      result_job.tag <= descriptor[JOB_WORD_TAG];
      result_job.positions <= descriptor[JOB_WORD_POSITIONS];
      result_job.learning_rate <= descriptor[JOB_WORD_LR];
      result_job.epsilon <= descriptor[JOB_WORD_EPS];
    end
    if (state == CHECK_WAIT && table_port.response_valid) begin
      result_job.table_desc <= table_port.response;
    end
  end

  assign table_port.request_valid = state == CHECK_REQUEST;
  assign table_port.request_table = table_id;

  // rows times pitch, one pitch bit a cycle from the top
  assign pitch_bit = result_job.table_desc.pitch[~multiply_step];
  assign product_addend = pitch_bit ? PRODUCT_WIDTH'(result_job.table_desc.rows) : '0;
  assign product_next = (product << 1) + product_addend;

  always_ff @(posedge clk) begin
    if (state == CHECK_WAIT) begin
      product <= '0;
      product_overflow <= 1'b0;
      multiply_step <= '0;
    end else if (state == CHECK_MULTIPLY) begin
      product <= {2'b00, product_next[ADDR_WIDTH-1:0]};
      product_overflow <= product_overflow || product_next[PRODUCT_WIDTH-1:ADDR_WIDTH] != '0;
      multiply_step <= multiply_step + 1'b1;
    end
  end

  // checks
  assign table_end = {1'b0, result_job.table_desc.base} + (ADDR_WIDTH + 1)'(product);
  assign table_row_bytes = row_bytes(result_job.table_desc.dim, result_job.table_desc.format);
  assign output_row_bytes = row_bytes_t'(result_job.table_desc.dim)
      << (result_job.output_format == OUTPUT_FP32 ? 2 : 1);
  assign momentum_end = (ADDR_WIDTH + 2)'(result_job.table_desc.momentum_base)
      + {result_job.table_desc.rows, 2'b00};
  assign index_misaligned = result_job.index64 ? result_job.index_base[2:0] != '0
      : result_job.index_base[1:0] != '0;
  assign offset_misaligned = result_job.index64 ? result_job.offset_base[2:0] != '0
      : result_job.offset_base[1:0] != '0;

  always_comb begin
    cause = '0;
    cause[INVALID_DIM_BIT] = result_job.table_desc.dim < dim_t'(MIN_DIM)
        || result_job.table_desc.dim > dim_t'(MAX_DIM);
    cause[INVALID_FORMAT_BIT] = result_job.table_desc.format > FORMAT_INT4 ||
        (writes_rows(result_job) && result_job.table_desc.format inside {FORMAT_INT8, FORMAT_INT4});
    cause[INVALID_ALIGN_BIT] = result_job.table_desc.base[1:0] != '0
        || result_job.table_desc.pitch[1:0] != '0
        || result_job.table_desc.pitch < PITCH_WIDTH'(table_row_bytes)
        || index_misaligned || offset_misaligned
        || (result_job.pool == POOL_WEIGHTED_SUM && result_job.weight_base[1:0] != '0)
        || result_job.output_base[1:0] != '0 || result_job.output_stride[1:0] != '0
        || result_job.output_stride < 32'(output_row_bytes)
        || (result_job.adagrad && result_job.table_desc.momentum_base[1:0] != '0);
    cause[INVALID_ADDRESS_BIT] = address_high != '0 || product_overflow || table_end[ADDR_WIDTH]
        || (result_job.adagrad && momentum_end >= (ADDR_WIDTH + 2)'(1) << ADDR_WIDTH);
    cause[INVALID_MODE_BIT] = result_job.output_format > OUTPUT_BF16 || control_reserved
        || operation == 2'd3 || (result_job.scatter && result_job.pool == POOL_MAX)
        || (result_job.adagrad && !(result_job.pool inside {POOL_SUM, POOL_WEIGHTED_SUM}));
  end

  always_ff @(posedge clk) begin
    if (state == CHECK_DECIDE) result_cause <= cause;
  end

endmodule
