package mk_pkg;

  // bus widths
  localparam int unsigned ADDR_WIDTH = 48;
  localparam int unsigned AXI_ID_WIDTH = 4;
  localparam int unsigned ROW_DATA_WIDTH = 512;
  localparam int unsigned ROW_BEAT_BYTES = ROW_DATA_WIDTH / 8;
  localparam int unsigned ROW_OFFSET_WIDTH = $clog2(ROW_BEAT_BYTES);
  localparam int unsigned CTL_DATA_WIDTH = 256;
  localparam int unsigned CTL_BEAT_BYTES = CTL_DATA_WIDTH / 8;
  localparam int unsigned CTL_OFFSET_WIDTH = $clog2(CTL_BEAT_BYTES);
  localparam int unsigned APB_ADDR_WIDTH = 16;
  localparam int unsigned APB_DATA_WIDTH = 32;

  typedef logic [ADDR_WIDTH-1:0] address_t;
  typedef logic [AXI_ID_WIDTH-1:0] axi_id_t;

  // axi response codes
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // tables and jobs
  localparam int unsigned TABLE_COUNT = 1024;
  localparam int unsigned TABLE_ID_WIDTH = $clog2(TABLE_COUNT);
  localparam int unsigned JOB_SLOTS = 4;
  localparam int unsigned SLOT_WIDTH = $clog2(JOB_SLOTS);
  localparam int unsigned HELD_ABORTS = 4;
  localparam int unsigned ROW_COUNT_WIDTH = 48;
  localparam int unsigned PITCH_WIDTH = 16;
  localparam int unsigned DIM_WIDTH = 11;
  localparam int unsigned MIN_DIM = 8;
  localparam int unsigned MAX_DIM = 1024;
  localparam int unsigned SEQ_WIDTH = 32;
  localparam int unsigned BAG_NUMBER_WIDTH = 32;
  localparam int unsigned MAX_BAG_INDICES = 1 << 24;
  localparam int unsigned BAG_COUNT_WIDTH = 25;
  localparam int unsigned INDEX_WIDTH = 64;
  localparam int unsigned MAX_RING_LOG2 = 16;
  localparam int unsigned POSITION_COUNT_WIDTH = 32;

  typedef logic [SLOT_WIDTH-1:0] slot_t;
  typedef logic [SEQ_WIDTH-1:0] seq_t;
  typedef logic [BAG_COUNT_WIDTH-1:0] bag_count_t;
  typedef logic [DIM_WIDTH-1:0] dim_t;

  // datapath
  localparam int unsigned LANES = 64;
  localparam int unsigned GROUP_LANES = 8;
  localparam int unsigned LANE_GROUPS = LANES / GROUP_LANES;
  localparam int unsigned ACC_WORDS = 128;
  localparam int unsigned ACC_WORD_WIDTH = $clog2(ACC_WORDS);
  localparam int unsigned MAX_BAG_WORDS = MAX_DIM / LANES;
  localparam int unsigned BAG_WORDS_WIDTH = $clog2(MAX_BAG_WORDS + 1);
  localparam int unsigned ISSUE_SLOTS = 8;
  localparam int unsigned INDEX_RECORDS = 512;
  localparam int unsigned BAG_QUEUE_DEPTH = 64;
  localparam int unsigned QUEUED_ROWS_WIDTH = 26;

  typedef logic [ACC_WORD_WIDTH-1:0] acc_word_t;
  typedef logic [BAG_WORDS_WIDTH-1:0] word_count_t;
  typedef logic [LANES-1:0][31:0] lane_data_t;
  typedef logic [LANE_GROUPS-1:0] group_mask_t;

  // read tracker and reorder buffer
  localparam int unsigned ROB_ENTRIES = 256;
  localparam int unsigned ROB_ENTRY_WIDTH = $clog2(ROB_ENTRIES);
  localparam int unsigned BEAT_SLOTS = 512;
  localparam int unsigned READ_IDS = 16;
  localparam int unsigned READS_PER_ID = 16;
  localparam int unsigned ROW_BYTES_WIDTH = 13;
  // row bytes plus the row's offset in its first beat
  localparam int unsigned ROW_SPAN_WIDTH = ROW_BYTES_WIDTH + 1;
  localparam int unsigned MAX_ROW_BEATS = 65;
  localparam int unsigned ROW_BEATS_WIDTH = $clog2(MAX_ROW_BEATS + 1);
  localparam int unsigned WINDOW_ENTRIES = 64;

  typedef logic [ROB_ENTRY_WIDTH-1:0] rob_entry_t;
  typedef logic [ROW_BYTES_WIDTH-1:0] row_bytes_t;
  typedef logic [ROW_SPAN_WIDTH-1:0] row_span_t;

  // hot-row cache
  localparam int unsigned CACHE_WAYS = 8;
  localparam int unsigned CACHE_SETS = 256;
  localparam int unsigned CACHE_LINE_BYTES = 64;
  localparam int unsigned CACHE_TAG_BANKS = 4;
  localparam int unsigned CACHE_WAY_WIDTH = $clog2(CACHE_WAYS);
  localparam int unsigned LINE_ADDR_WIDTH = ADDR_WIDTH - $clog2(CACHE_LINE_BYTES);
  localparam int unsigned CACHE_CONTEXT_WIDTH = 24;

  // line address [1:0] is the bank, [7:0] the set and [41:8] the tag
  typedef logic [LINE_ADDR_WIDTH-1:0] line_address_t;
  typedef logic [CACHE_WAY_WIDTH-1:0] cache_way_t;
  typedef logic [CACHE_CONTEXT_WIDTH-1:0] cache_context_t;

  // scatter-add: update table, gradient buffer and row writer
  localparam int unsigned DESTINATIONS = 64;
  localparam int unsigned DESTINATION_WIDTH = $clog2(DESTINATIONS);
  localparam int unsigned CLOSING_ROWS = 64;
  localparam int unsigned CLOSING_WIDTH = $clog2(CLOSING_ROWS);
  localparam int unsigned GRADIENT_WORDS = 64;
  localparam int unsigned GRADIENT_WORD_WIDTH = $clog2(GRADIENT_WORDS);
  localparam int unsigned ROW_WRITE_IDS = 16;

  typedef logic [DESTINATION_WIDTH-1:0] destination_t;
  typedef logic [CLOSING_WIDTH-1:0] closing_t;
  typedef logic [GRADIENT_WORD_WIDTH-1:0] gradient_word_t;

  // reorder-buffer entry kinds; a join carries no beats and travels as a zero row
  typedef enum logic [2:0] {
    ENTRY_GATHER = 3'd0,
    ENTRY_GRADIENT = 3'd1,
    ENTRY_OPEN = 3'd2,
    ENTRY_JOIN = 3'd3,
    ENTRY_MOMENTUM = 3'd4,
    ENTRY_PARK = 3'd5,
    ENTRY_RUN_GRADIENT = 3'd6
  } entry_kind_e;

  // scatter fields carried from the update table to the reduction datapath; in an adagrad job
  // gradient names the run's parking slot
  typedef struct packed {
    entry_kind_e kind;
    destination_t destination;
    gradient_word_t gradient;
  } scatter_tag_t;

  // row formats
  typedef enum logic [2:0] {
    FORMAT_FP32 = 3'd0,
    FORMAT_FP16 = 3'd1,
    FORMAT_BF16 = 3'd2,
    FORMAT_INT8 = 3'd3,
    FORMAT_INT4 = 3'd4
  } row_format_e;

  typedef enum logic [1:0] {
    POOL_SUM = 2'd0,
    POOL_WEIGHTED_SUM = 2'd1,
    POOL_MEAN = 2'd2,
    POOL_MAX = 2'd3
  } pool_mode_e;

  typedef enum logic [1:0] {
    OUTPUT_FP32 = 2'd0,
    OUTPUT_FP16 = 2'd1,
    OUTPUT_BF16 = 2'd2
  } output_format_e;

  typedef enum logic {
    RANGE_ZERO  = 1'b0,
    RANGE_ABORT = 1'b1
  } range_rule_e;

  // table descriptor as held in the table ram
  typedef struct packed {
    address_t base;
    logic [ROW_COUNT_WIDTH-1:0] rows;
    logic [PITCH_WIDTH-1:0] pitch;
    dim_t dim;
    row_format_e format;
    logic cacheable;
    address_t momentum_base;
  } table_desc_t;

  localparam int unsigned TABLE_DESC_WIDTH = $bits(table_desc_t);

  // job descriptor word offsets (32-bit words of the 64-byte descriptor)
  localparam int unsigned JOB_WORD_CONTROL = 0;
  localparam int unsigned JOB_WORD_BAGS = 1;
  localparam int unsigned JOB_WORD_INDEX_LO = 2;
  localparam int unsigned JOB_WORD_INDEX_HI = 3;
  localparam int unsigned JOB_WORD_OFFSET_LO = 4;
  localparam int unsigned JOB_WORD_OFFSET_HI = 5;
  localparam int unsigned JOB_WORD_WEIGHT_LO = 6;
  localparam int unsigned JOB_WORD_WEIGHT_HI = 7;
  localparam int unsigned JOB_WORD_OUTPUT_LO = 8;
  localparam int unsigned JOB_WORD_OUTPUT_HI = 9;
  localparam int unsigned JOB_WORD_STRIDE = 10;
  localparam int unsigned JOB_WORD_TAG = 11;
  localparam int unsigned JOB_WORD_POSITIONS = 12;
  localparam int unsigned JOB_WORD_LR = 13;
  localparam int unsigned JOB_WORD_EPS = 14;

  // job control word fields
  localparam int unsigned JOB_CONTROL_TABLE_LSB = 0;
  localparam int unsigned JOB_CONTROL_POOL_LSB = 16;
  localparam int unsigned JOB_CONTROL_OUTPUT_LSB = 18;
  localparam int unsigned JOB_CONTROL_INDEX64_BIT = 20;
  localparam int unsigned JOB_CONTROL_RANGE_BIT = 21;
  localparam int unsigned JOB_CONTROL_IRQ_BIT = 22;
  localparam int unsigned JOB_CONTROL_SCATTER_BIT = 23;
  localparam int unsigned JOB_CONTROL_ADAGRAD_BIT = 24;

  // job as held in a job slot
  typedef struct packed {
    seq_t seq;
    table_desc_t table_desc;
    pool_mode_e pool;
    output_format_e output_format;
    logic index64;
    range_rule_e range_rule;
    logic irq_on_completion;
    logic scatter;
    logic adagrad;
    logic [BAG_NUMBER_WIDTH-1:0] bags;
    address_t index_base;
    address_t offset_base;
    address_t weight_base;
    address_t output_base;
    logic [31:0] output_stride;
    logic [31:0] tag;
    logic [POSITION_COUNT_WIDTH-1:0] positions;
    logic [31:0] learning_rate;
    logic [31:0] epsilon;
  } job_t;

  // scatter-add and adagrad jobs write table rows, run alone and bypass the cache
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic writes_rows(job_t job);
    return job.scatter || job.adagrad;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // completion status codes
  typedef enum logic [3:0] {
    STATUS_OK = 4'd0,
    STATUS_OK_FLAGGED = 4'd1,
    STATUS_ABORTED = 4'd2,
    STATUS_INDEX_ERROR = 4'd3,
    STATUS_READ_ERROR = 4'd4,
    STATUS_OFFSET_ERROR = 4'd5,
    STATUS_ARRAY_ERROR = 4'd6,
    STATUS_INVALID = 4'd7,
    STATUS_WRITE_ERROR = 4'd8
  } status_e;

  // invalid descriptor causes, a bit each in the completion record
  localparam int unsigned INVALID_TABLE_BIT = 0;
  localparam int unsigned INVALID_DIM_BIT = 1;
  localparam int unsigned INVALID_FORMAT_BIT = 2;
  localparam int unsigned INVALID_ALIGN_BIT = 3;
  localparam int unsigned INVALID_ADDRESS_BIT = 4;
  localparam int unsigned INVALID_MODE_BIT = 5;
  localparam int unsigned INVALID_CAUSES = 6;

  // completion record, 32 bytes, word 0 in the low bits
  typedef struct packed {
    logic [95:0] reserved;
    logic [31:0] bags_written;
    logic [31:0] flagged_rows;
    logic [31:0] tag;
    logic [7:0] reserved_cause;
    logic [7:0] invalid_cause;
    logic [11:0] reserved_status;
    status_e status;
    seq_t seq;
  } completion_t;

  // error log
  typedef enum logic [3:0] {
    LOG_INDEX_RANGE = 4'd1,
    LOG_ROW_READ = 4'd2,
    LOG_OFFSET = 4'd3,
    LOG_ARRAY_READ = 4'd4,
    LOG_INVALID = 4'd5,
    LOG_WRITE = 4'd6,
    LOG_ABORT = 4'd7,
    LOG_RING = 4'd8,
    LOG_BAG_RANGE = 4'd9
  } log_code_e;

  typedef struct packed {
    log_code_e code;
    logic [3:0] source;
    seq_t seq;
    logic [63:0] detail;
  } log_entry_t;

  localparam int unsigned ERROR_LOG_DEPTH = 32;

  localparam logic [3:0] SOURCE_JOB_ENGINE = 4'd0;
  localparam logic [3:0] SOURCE_STREAMER = 4'd1;
  localparam logic [3:0] SOURCE_PORT0 = 4'd2;
  localparam logic [3:0] SOURCE_PORT1 = 4'd3;
  localparam logic [3:0] SOURCE_WRITER = 4'd4;

  // control manager ids
  localparam axi_id_t CTL_ID_DESCRIPTOR = 4'd0;
  localparam axi_id_t CTL_ID_OFFSET = 4'd1;
  localparam axi_id_t CTL_ID_INDEX = 4'd2;
  localparam axi_id_t CTL_ID_WEIGHT = 4'd3;
  localparam axi_id_t CTL_ID_COMPLETION = 4'd0;
  localparam axi_id_t CTL_ID_OUTPUT = 4'd1;

  // register map (byte offsets)
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CONTROL = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [15:0] REG_SQ_BASE_LO = 16'h0010;
  localparam logic [15:0] REG_SQ_BASE_HI = 16'h0014;
  localparam logic [15:0] REG_SQ_SIZE = 16'h0018;
  localparam logic [15:0] REG_SQ_TAIL = 16'h001C;
  localparam logic [15:0] REG_SQ_HEAD = 16'h0020;
  localparam logic [15:0] REG_CQ_BASE_LO = 16'h0030;
  localparam logic [15:0] REG_CQ_BASE_HI = 16'h0034;
  localparam logic [15:0] REG_CQ_SIZE = 16'h0038;
  localparam logic [15:0] REG_CQ_HEAD = 16'h003C;
  localparam logic [15:0] REG_CQ_TAIL = 16'h0040;
  localparam logic [15:0] REG_ABORT_JOB = 16'h0050;
  localparam logic [15:0] REG_ABORT_QUEUE = 16'h0054;
  localparam logic [15:0] REG_ABORT_STATUS = 16'h0058;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0060;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0064;
  localparam logic [15:0] REG_LOG_STATUS = 16'h0070;
  localparam logic [15:0] REG_LOG_ENTRY0 = 16'h0074;
  localparam logic [15:0] REG_LOG_ENTRY1 = 16'h0078;
  localparam logic [15:0] REG_LOG_ENTRY2 = 16'h007C;
  localparam logic [15:0] REG_LOG_ENTRY3 = 16'h0080;
  localparam logic [15:0] REG_LOG_POP = 16'h0084;
  localparam logic [15:0] REG_COUNT_BYTES_LO = 16'h0090;
  localparam logic [15:0] REG_COUNT_BYTES_HI = 16'h0094;
  localparam logic [15:0] REG_COUNT_HITS_LO = 16'h0098;
  localparam logic [15:0] REG_COUNT_HITS_HI = 16'h009C;
  localparam logic [15:0] REG_COUNT_COALESCED_LO = 16'h00A0;
  localparam logic [15:0] REG_COUNT_COALESCED_HI = 16'h00A4;
  localparam logic [15:0] REG_COUNT_STALLS_LO = 16'h00A8;
  localparam logic [15:0] REG_COUNT_STALLS_HI = 16'h00AC;
  localparam logic [15:0] REG_COUNT_CLEAR = 16'h00B0;
  localparam logic [15:0] REG_COUNT_ROWS_WRITTEN_LO = 16'h00B8;
  localparam logic [15:0] REG_COUNT_ROWS_WRITTEN_HI = 16'h00BC;
  localparam logic [15:0] REG_CACHE_CONTROL = 16'h00C0;
  localparam logic [15:0] REG_CACHE_STATUS = 16'h00C4;
  localparam logic [15:0] REG_CACHE_INVALIDATE = 16'h00C8;
  localparam logic [15:0] REG_POWER_CONTROL = 16'h00D0;
  localparam logic [15:0] REG_POWER_STATUS = 16'h00D4;
  localparam logic [15:0] REG_TABLE_BASE = 16'h8000;

  // ID reads the block code ("MK") and the version, 1.1
  localparam logic [15:0] BLOCK_CODE = 16'h4D4B;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd1;
  localparam logic [31:0] BLOCK_ID = {BLOCK_CODE, VERSION_MAJOR, VERSION_MINOR};

  // table descriptor words (32-bit word offsets within a table entry)
  localparam int unsigned TABLE_WORD_BASE_LO = 0;
  localparam int unsigned TABLE_WORD_BASE_HI = 1;
  localparam int unsigned TABLE_WORD_ROWS_LO = 2;
  localparam int unsigned TABLE_WORD_ROWS_HI = 3;
  localparam int unsigned TABLE_WORD_SHAPE = 4;
  localparam int unsigned TABLE_WORD_FORMAT = 5;
  localparam int unsigned TABLE_WORD_MOMENTUM_LO = 6;
  localparam int unsigned TABLE_WORD_MOMENTUM_HI = 7;

  // interrupt causes
  localparam int unsigned IRQ_COMPLETION = 0;
  localparam int unsigned IRQ_JOB_ERROR = 1;
  localparam int unsigned IRQ_QUEUE_HALT = 2;
  localparam int unsigned IRQ_LOG = 3;
  localparam int unsigned IRQ_ABORT_IGNORED = 4;
  localparam int unsigned IRQ_WAY_CHANGE = 5;
  localparam int unsigned IRQ_CAUSES = 6;

  // abort responses
  typedef enum logic [1:0] {
    ABORT_TAKEN = 2'd0,
    ABORT_HELD = 2'd1,
    ABORT_IGNORED = 2'd2,
    ABORT_REJECTED = 2'd3
  } abort_result_e;

  // units under power control
  typedef enum logic [2:0] {
    UNIT_JOB_ENGINE = 3'd0,
    UNIT_STREAMER = 3'd1,
    UNIT_PORT0 = 3'd2,
    UNIT_PORT1 = 3'd3,
    UNIT_WRITER = 3'd4,
    UNIT_CACHE = 3'd5
  } power_unit_e;

  localparam int unsigned POWER_UNITS = 6;

  // bag header from the index streamer to a port
  typedef struct packed {
    slot_t slot;
    logic [BAG_NUMBER_WIDTH-1:0] number;
    bag_count_t count;
    address_t output_address;
    logic stream_end;
  } bag_header_t;

  // index record from the index streamer to a port; in an adagrad job a record is one position,
  // weight is its coefficient, last marks the last position of a run and drop a bag number at or
  // past the job's bags
  typedef struct packed {
    logic [ROW_COUNT_WIDTH-1:0] row;
    logic [31:0] weight;
    logic out_of_range;
    logic last;
    logic terminate;
    logic drop;
    address_t gradient;
  } index_record_t;

  // bag opened in the accumulator
  typedef struct packed {
    slot_t slot;
    logic [BAG_NUMBER_WIDTH-1:0] number;
    bag_count_t count;
    address_t output_address;
    word_count_t words;
  } open_bag_t;

  // row request from the address generator to the reorder buffer
  typedef struct packed {
    slot_t slot;
    acc_word_t bag;
    logic first_row;
    logic last_row;
    address_t address;
    row_bytes_t bytes;
    row_format_e format;
    logic [31:0] weight;
    logic zero;
    logic marker;
    logic cacheable;
    logic leader_valid;
    rob_entry_t leader;
    scatter_tag_t scatter;
  } row_request_t;

  // row information travelling with released beats
  typedef struct packed {
    slot_t slot;
    acc_word_t bag;
    logic first_row;
    logic last_row;
    logic [ROW_OFFSET_WIDTH-1:0] offset;
    row_bytes_t bytes;
    row_format_e format;
    logic [31:0] weight;
    logic zero;
    logic marker;
    logic discard;
    logic error;
    logic [63:0] tail;
    scatter_tag_t scatter;
  } row_info_t;

  // closed bag from a port to the output writer
  typedef struct packed {
    slot_t slot;
    logic [BAG_NUMBER_WIDTH-1:0] number;
    bag_count_t count;
    address_t output_address;
    word_count_t words;
    logic empty;
  } drain_bag_t;

  // closed destination from the update table to the reduction datapath; an adagrad run also
  // names its parking slot and its momentum word
  typedef struct packed {
    slot_t slot;
    destination_t destination;
    closing_t closing;
    acc_word_t base;
    word_count_t words;
    address_t address;
    logic adagrad;
    gradient_word_t park;
    address_t momentum_address;
  } close_request_t;

  // closed row from the reduction datapath to the row writer, followed by its words; an adagrad
  // run then writes its momentum
  typedef struct packed {
    slot_t slot;
    closing_t closing;
    address_t address;
    word_count_t words;
    logic failed;
    logic momentum_valid;
    address_t momentum_address;
    logic [31:0] momentum;
  } row_drain_t;

  // the port of a row in a scatter-add job: parity of the index
  function automatic logic row_port(logic [INDEX_WIDTH-1:0] index);
    return ^index;
  endfunction

  function automatic word_count_t bag_words(dim_t dim);
    return word_count_t'((dim + dim_t'(LANES - 1)) >> $clog2(LANES));
  endfunction

  function automatic row_bytes_t row_bytes(dim_t dim, row_format_e format);
    row_bytes_t elements;
    elements = row_bytes_t'(dim);
    case (format)
      FORMAT_FP32: return elements << 2;
      FORMAT_FP16, FORMAT_BF16: return elements << 1;
      FORMAT_INT8: return elements + row_bytes_t'(8);
      FORMAT_INT4: return ((elements + row_bytes_t'(1)) >> 1) + row_bytes_t'(4);
      default: return '0;
    endcase
  endfunction

  function automatic row_bytes_t tail_offset(dim_t dim, row_format_e format);
    row_bytes_t elements;
    elements = row_bytes_t'(dim);
    case (format)
      FORMAT_INT8: return elements;
      FORMAT_INT4: return (elements + row_bytes_t'(1)) >> 1;
      default: return '0;
    endcase
  endfunction

  function automatic row_span_t row_span(logic [ROW_OFFSET_WIDTH-1:0] offset, row_bytes_t bytes);
    return row_span_t'(offset) + row_span_t'(bytes);
  endfunction

  // beats that hold a row
  function automatic logic [ROW_BEATS_WIDTH-1:0] beats_held(logic [ROW_OFFSET_WIDTH-1:0] offset,
                                                            row_bytes_t bytes);
    row_span_t rounded;
    rounded = row_span(offset, bytes) + row_span_t'(ROW_BEAT_BYTES - 1);
    return ROW_BEATS_WIDTH'(rounded >> ROW_OFFSET_WIDTH);
  endfunction

endpackage
