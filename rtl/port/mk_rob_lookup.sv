module mk_rob_lookup #(
    parameter int unsigned ENTRIES = mk_pkg::ROB_ENTRIES,
    parameter int unsigned BEAT_SLOTS = mk_pkg::BEAT_SLOTS,
    parameter int unsigned ROW_DEPTH = 16,
    parameter int unsigned RESULT_DEPTH = 8,
    localparam int unsigned ENTRY_WIDTH = $clog2(ENTRIES),
    localparam int unsigned BEAT_INDEX_WIDTH = $clog2(BEAT_SLOTS),
    localparam int unsigned BEAT_ADDRESS_WIDTH = mk_pkg::ADDR_WIDTH - 6,
    localparam int unsigned BEATS_WIDTH = mk_pkg::ROW_BEATS_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // rows to look up, in allocation order
    input  logic                          push_valid,
    input  logic [       ENTRY_WIDTH-1:0] push_entry,
    input  logic [BEAT_ADDRESS_WIDTH-1:0] push_beat_address,
    input  logic [       BEATS_WIDTH-1:0] push_beats,
    input  logic [  BEAT_INDEX_WIDTH-1:0] push_slot,
    input  logic                          push_quantized,
    input  logic [       BEATS_WIDTH-1:0] push_tail_beat,
    input  logic [                   5:0] push_tail_shift,
    output logic                          push_ready,

    // cache lookups and their results
    output logic                                                lookup_valid,
    input  logic                                                lookup_ready,
    output mk_pkg::line_address_t                               lookup_line,
    output mk_pkg::cache_context_t                              lookup_context,
    input  logic                                                result_valid,
    input  logic                                                result_hit,
    input  logic                                                result_reserved,
    input  mk_pkg::cache_way_t                                  result_way,
    input  mk_pkg::cache_context_t                              result_context,
    input  logic                   [mk_pkg::ROW_DATA_WIDTH-1:0] result_data,

    // runs of missed beats towards the tracker
    output logic                          run_valid,
    input  logic                          run_ready,
    output logic [       ENTRY_WIDTH-1:0] run_entry,
    output logic [BEAT_ADDRESS_WIDTH-1:0] run_beat_address,
    output logic [       BEATS_WIDTH-1:0] run_beats,
    output logic [  BEAT_INDEX_WIDTH-1:0] run_slot,
    output logic                          run_quantized,
    output logic [                   7:0] run_tail_beat,
    output logic [                   5:0] run_tail_shift,

    // reservations of missed beats
    output logic                                         reserve_valid,
    output logic                  [BEAT_INDEX_WIDTH-1:0] reserve_slot,
    output mk_pkg::cache_way_t                           reserve_way,
    output mk_pkg::line_address_t                        reserve_line,

    // hit data towards the beat buffer write port
    output logic                              hit_valid,
    input  logic                              hit_ready,
    output logic [           ENTRY_WIDTH-1:0] hit_entry,
    output logic [      BEAT_INDEX_WIDTH-1:0] hit_slot,
    output logic [mk_pkg::ROW_DATA_WIDTH-1:0] hit_data,
    output logic                              hit_tail_first,
    output logic                              hit_tail_second,
    output logic [                       5:0] hit_tail_shift,

    // a row whose every beat hit
    output logic row_hit,

    output logic busy
);

  import mk_pkg::*;

  localparam int unsigned ROW_WIDTH = $clog2(ROW_DEPTH);
  localparam int unsigned RESULT_WIDTH = $clog2(RESULT_DEPTH);
  localparam int unsigned CONTEXT_BITS = ENTRY_WIDTH + BEAT_INDEX_WIDTH + BEATS_WIDTH;
  // a run is pushed at this length, so that a long row that misses starts its reads early
  localparam int unsigned RUN_BEATS = 16;
  localparam int unsigned RUN_LENGTH_WIDTH = $clog2(RUN_BEATS);

  if (ROW_DEPTH != 2 ** ROW_WIDTH || RESULT_DEPTH != 2 ** RESULT_WIDTH) begin : g_size_check
    $error("ROW_DEPTH and RESULT_DEPTH must be powers of two");
  end

  if (CONTEXT_BITS > CACHE_CONTEXT_WIDTH) begin : g_context_check
    $error("entry, slot and beat index do not fit the cache context");
  end

  typedef struct packed {
    logic [ENTRY_WIDTH-1:0] entry;
    logic [BEAT_ADDRESS_WIDTH-1:0] beat_address;
    logic [BEATS_WIDTH-1:0] beats;
    logic [BEAT_INDEX_WIDTH-1:0] slot;
    logic quantized;
    logic [BEATS_WIDTH-1:0] tail_beat;
    logic [5:0] tail_shift;
  } row_t;

  typedef struct packed {
    logic hit;
    logic reserved;
    cache_way_t way;
    cache_context_t owner;
    logic [ROW_DATA_WIDTH-1:0] data;
  } result_t;

  // row queue, read twice: by the lookups and by their results
  row_t rows[ROW_DEPTH];
  logic [ROW_WIDTH:0] row_write;
  logic [ROW_WIDTH:0] row_issue;
  logic [ROW_WIDTH:0] row_result;
  logic row_done;

  assign push_ready = row_write - row_result != (ROW_WIDTH + 1)'(ROW_DEPTH);

  always_ff @(posedge clk) begin
    if (push_valid && push_ready) begin
      rows[row_write[ROW_WIDTH-1:0]] <= '{
          entry: push_entry,
          beat_address: push_beat_address,
          beats: push_beats,
          slot: push_slot,
          quantized: push_quantized,
          tail_beat: push_tail_beat,
          tail_shift: push_tail_shift
      };
    end
  end

  // lookups, one beat a cycle, raised only with room for every result in flight
  logic [ENTRY_WIDTH-1:0] issue_entry;
  logic [BEAT_ADDRESS_WIDTH-1:0] issue_beat_address;
  logic [BEATS_WIDTH-1:0] issue_beats;
  logic [BEAT_INDEX_WIDTH-1:0] issue_slot;
  logic [BEATS_WIDTH-1:0] issue_index;
  logic issue_pending;
  logic issue_load;
  logic issue_last;
  logic [RESULT_WIDTH:0] in_flight;
  logic result_pop;

  assign issue_entry = rows[row_issue[ROW_WIDTH-1:0]].entry;
  assign issue_beat_address = rows[row_issue[ROW_WIDTH-1:0]].beat_address;
  assign issue_beats = rows[row_issue[ROW_WIDTH-1:0]].beats;
  assign issue_slot = rows[row_issue[ROW_WIDTH-1:0]].slot;
  assign issue_pending = row_issue != row_write;
  assign issue_last = issue_index + 1'b1 == issue_beats;
  assign issue_load = issue_pending && (!lookup_valid || lookup_ready) &&
      in_flight != (RESULT_WIDTH + 1)'(RESULT_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
      issue_index <= '0;
      in_flight <= '0;
    end else begin
      if (issue_load) lookup_valid <= 1'b1;
      else if (lookup_ready) lookup_valid <= 1'b0;
      if (issue_load) issue_index <= issue_last ? '0 : issue_index + 1'b1;
      in_flight <= in_flight + (RESULT_WIDTH + 1)'(issue_load) - (RESULT_WIDTH + 1)'(result_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_load) begin
      lookup_line <= issue_beat_address + BEAT_ADDRESS_WIDTH'(issue_index);
      lookup_context <= CACHE_CONTEXT_WIDTH'({
        issue_entry, issue_slot + BEAT_INDEX_WIDTH'(issue_index), issue_index
      });
    end
  end

  // results in lookup order
  result_t results[RESULT_DEPTH];
  logic [RESULT_WIDTH:0] result_write;
  logic [RESULT_WIDTH:0] result_read;
  result_t result_head;
  logic result_waiting;

  always_ff @(posedge clk) begin
    if (result_valid) begin
      results[result_write[RESULT_WIDTH-1:0]] <= '{
          hit: result_hit,
          reserved: result_reserved,
          way: result_way,
          owner: result_context,
          data: result_data
      };
    end
  end

  assign result_head = results[result_read[RESULT_WIDTH-1:0]];
  assign result_waiting = result_write != result_read;

  // result processing for the oldest row, whose entry, slot and beat come back in the context
  row_t row;
  logic [ENTRY_WIDTH-1:0] result_entry;
  logic [BEAT_INDEX_WIDTH-1:0] result_slot;
  logic [BEATS_WIDTH-1:0] result_index;
  logic result_last;
  logic run_open;
  logic run_full;
  logic [RUN_LENGTH_WIDTH-1:0] run_length;
  logic [BEATS_WIDTH-1:0] run_start;
  logic [BEATS_WIDTH-1:0] run_first;
  logic [BEATS_WIDTH-1:0] run_end;
  logic all_hit;
  logic head_hit;
  logic head_miss;

  assign row = rows[row_result[ROW_WIDTH-1:0]];
  assign {result_entry, result_slot, result_index} = CONTEXT_BITS'(result_head.owner);
  assign result_last = result_index + 1'b1 == row.beats;
  assign head_hit = result_waiting && result_head.hit;
  assign head_miss = result_waiting && !result_head.hit;

  // an open run is pushed when a hit ends it, and a miss pushes the run it ends on the row's last
  // beat or at RUN_BEATS beats
  assign run_full = run_open && run_length == RUN_LENGTH_WIDTH'(RUN_BEATS - 1);
  assign run_valid = run_open && head_hit || head_miss && (result_last || run_full);
  assign run_first = run_open ? run_start : result_index;
  assign run_end = head_hit ? result_index : result_index + 1'b1;

  assign run_entry = row.entry;
  assign run_beat_address = row.beat_address + BEAT_ADDRESS_WIDTH'(run_first);
  assign run_beats = run_end - run_first;
  assign run_slot = row.slot + BEAT_INDEX_WIDTH'(run_first);
  assign run_quantized = row.quantized;
  assign run_tail_beat = 8'(row.tail_beat) - 8'(run_first);
  assign run_tail_shift = row.tail_shift;

  assign hit_valid = head_hit && (!run_open || run_ready);
  assign hit_entry = result_entry;
  assign hit_slot = result_slot;
  assign hit_data = result_head.data;
  assign hit_tail_first = row.quantized && result_index == row.tail_beat;
  assign hit_tail_second = row.quantized && result_index == row.tail_beat + 1'b1;
  assign hit_tail_shift = row.tail_shift;

  assign result_pop = head_hit ? hit_valid && hit_ready : head_miss && (!run_valid || run_ready);
  assign row_done = result_pop && result_last;

  assign reserve_valid = result_pop && !result_head.hit && result_head.reserved;
  assign reserve_slot = result_slot;
  assign reserve_way = result_head.way;
  assign reserve_line = row.beat_address + BEAT_ADDRESS_WIDTH'(result_index);

  assign row_hit = row_done && result_head.hit && (result_index == '0 || all_hit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_write <= '0;
      row_issue <= '0;
      row_result <= '0;
      result_write <= '0;
      result_read <= '0;
      run_open <= 1'b0;
      run_length <= '0;
    end else begin
      if (push_valid && push_ready) row_write <= row_write + 1'b1;
      if (issue_load && issue_last) row_issue <= row_issue + 1'b1;
      if (row_done) row_result <= row_result + 1'b1;
      if (result_valid) result_write <= result_write + 1'b1;
      if (result_pop) result_read <= result_read + 1'b1;
      if (run_valid && run_ready) run_open <= 1'b0;
      else if (result_pop && !result_head.hit) run_open <= 1'b1;
      if (result_pop && !result_head.hit)
        run_length <= run_open ? run_length + 1'b1 : RUN_LENGTH_WIDTH'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (result_pop && !result_head.hit && !run_open) run_start <= result_index;
    if (result_pop) all_hit <= (result_index == '0 || all_hit) && result_head.hit;
  end

  assign busy = row_write != row_result || lookup_valid || in_flight != '0 || run_open;

endmodule
