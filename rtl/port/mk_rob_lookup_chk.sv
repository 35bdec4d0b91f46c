module mk_rob_lookup_chk #(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned BEAT_SLOTS = 512,
    parameter int unsigned RESULT_DEPTH = 8,
    localparam int unsigned ENTRY_WIDTH = $clog2(ENTRIES),
    localparam int unsigned BEAT_INDEX_WIDTH = $clog2(BEAT_SLOTS),
    localparam int unsigned BEATS_WIDTH = mk_pkg::ROW_BEATS_WIDTH,
    localparam int unsigned RESULT_WIDTH = $clog2(RESULT_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // lookups and their results
    input logic                                    lookup_valid,
    input logic                                    lookup_ready,
    input mk_pkg::cache_context_t                  lookup_context,
    input logic                                    result_valid,
    input mk_pkg::cache_context_t                  result_context,
    input logic                   [RESULT_WIDTH:0] in_flight,
    input logic                   [RESULT_WIDTH:0] results_waiting,

    // oldest row and its result
    input logic                        row_waiting,
    input logic [     ENTRY_WIDTH-1:0] row_entry,
    input logic [     BEATS_WIDTH-1:0] row_beats,
    input logic [BEAT_INDEX_WIDTH-1:0] row_slot,
    input logic                        result_pop,
    input logic                        result_hit,
    input logic [     ENTRY_WIDTH-1:0] result_entry,
    input logic [BEAT_INDEX_WIDTH-1:0] result_slot,
    input logic [     BEATS_WIDTH-1:0] result_index,
    input logic                        row_done,

    // runs, reservations and hit writes
    input logic                        run_valid,
    input logic                        run_ready,
    input logic [     ENTRY_WIDTH-1:0] run_entry,
    input logic [     BEATS_WIDTH-1:0] run_first,
    input logic [     BEATS_WIDTH-1:0] run_beats,
    input logic [BEAT_INDEX_WIDTH-1:0] run_slot,
    input logic                        reserve_valid,
    input logic [BEAT_INDEX_WIDTH-1:0] reserve_slot,
    input logic                        hit_valid,
    input logic                        hit_ready,
    input logic [BEAT_INDEX_WIDTH-1:0] hit_slot
);

  import mk_pkg::*;

  // accepted lookups still unanswered
  cache_context_t pending_context[RESULT_DEPTH];
  logic [RESULT_WIDTH:0] pending_write;
  logic [RESULT_WIDTH:0] pending_read;
  logic [RESULT_WIDTH:0] pending_count;
  logic lookup_accept;

  assign lookup_accept = lookup_valid && lookup_ready;
  assign pending_count = pending_write - pending_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_write <= '0;
      pending_read  <= '0;
    end else begin
      if (lookup_accept) begin
        pending_context[pending_write[RESULT_WIDTH-1:0]] <= lookup_context;
        pending_write <= pending_write + 1'b1;
      end
      if (result_valid) pending_read <= pending_read + 1'b1;
    end
  end

  // beats of the oldest row taken from the result queue, and those already hit or pushed
  logic [BEATS_WIDTH-1:0] popped;
  logic [BEATS_WIDTH-1:0] resolved;
  logic [BEATS_WIDTH-1:0] resolved_next;
  logic run_push;
  logic hit_pop;
  logic [BEATS_WIDTH-1:0] run_end;

  assign run_push = run_valid && run_ready;
  assign hit_pop = result_pop && result_hit;
  assign run_end = run_first + run_beats;
  assign resolved_next = hit_pop ? result_index + 1'b1 : run_push ? run_end : resolved;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      popped   <= '0;
      resolved <= '0;
    end else if (row_done) begin
      popped   <= '0;
      resolved <= '0;
    end else begin
      if (result_pop) popped <= popped + 1'b1;
      resolved <= resolved_next;
    end
  end

  // violations, one flag per property
  logic result_unexpected;
  logic result_out_of_sequence;
  logic run_misplaced;
  logic hit_after_unpushed_miss;
  logic row_left_unresolved;
  logic reservation_misplaced;
  logic flight_mismatch;

  assign result_unexpected = result_valid &&
      (pending_count == '0 || result_context != pending_context[pending_read[RESULT_WIDTH-1:0]]);
  assign result_out_of_sequence = result_pop &&
      (!row_waiting || result_entry != row_entry || result_index != popped ||
       result_index >= row_beats || result_slot != row_slot + BEAT_INDEX_WIDTH'(result_index));
  assign run_misplaced = run_push &&
      (!row_waiting || run_entry != row_entry || run_beats == '0 || run_first != resolved ||
       run_end > popped + BEATS_WIDTH'(result_pop && !result_hit) || run_end > row_beats ||
       run_slot != row_slot + BEAT_INDEX_WIDTH'(run_first));
  assign hit_after_unpushed_miss = hit_pop && (run_push ? run_end : resolved) != result_index;
  assign row_left_unresolved = row_done && resolved_next != row_beats;
  assign reservation_misplaced = reserve_valid &&
      (!result_pop || result_hit || reserve_slot != result_slot);
  assign flight_mismatch = 32'(in_flight) > 32'(RESULT_DEPTH) ||
      in_flight != pending_count + results_waiting + (RESULT_WIDTH + 1)'(lookup_valid);

`ifdef FORMAL

  always_comb begin
    if (rst_n) begin
      result_in_lookup_order : assert (!result_unexpected);
      result_taken_in_sequence : assert (!result_out_of_sequence);
      run_starts_at_first_miss : assert (!run_misplaced);
      hit_ends_run : assert (!hit_after_unpushed_miss);
      row_resolved_at_last_result : assert (!row_left_unresolved);
      reservation_of_popped_miss : assert (!reservation_misplaced);
      lookups_in_flight_counted : assert (!flight_mismatch);
    end
  end

`else

  result_in_lookup_order :
  assert property (@(posedge clk) disable iff (!rst_n) !result_unexpected);

  result_taken_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) !result_out_of_sequence);

  run_starts_at_first_miss :
  assert property (@(posedge clk) disable iff (!rst_n) !run_misplaced);

  hit_ends_run :
  assert property (@(posedge clk) disable iff (!rst_n) !hit_after_unpushed_miss);

  row_resolved_at_last_result :
  assert property (@(posedge clk) disable iff (!rst_n) !row_left_unresolved);

  reservation_of_popped_miss :
  assert property (@(posedge clk) disable iff (!rst_n) !reservation_misplaced);

  lookups_in_flight_counted :
  assert property (@(posedge clk) disable iff (!rst_n) !flight_mismatch);

  hit_write_in_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_valid && hit_ready |-> hit_slot == result_slot && result_pop && result_hit);

`endif

endmodule

bind mk_rob_lookup mk_rob_lookup_chk #(
    .ENTRIES(ENTRIES),
    .BEAT_SLOTS(BEAT_SLOTS),
    .RESULT_DEPTH(RESULT_DEPTH)
) u_mk_rob_lookup_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_valid(lookup_valid),
    .lookup_ready(lookup_ready),
    .lookup_context(lookup_context),
    .result_valid(result_valid),
    .result_context(result_context),
    .in_flight(in_flight),
    .results_waiting(result_write - result_read),
    .row_waiting(row_result != row_write),
    .row_entry(row.entry),
    .row_beats(row.beats),
    .row_slot(row.slot),
    .result_pop(result_pop),
    .result_hit(result_head.hit),
    .result_entry(result_entry),
    .result_slot(result_slot),
    .result_index(result_index),
    .row_done(row_done),
    .run_valid(run_valid),
    .run_ready(run_ready),
    .run_entry(run_entry),
    .run_first(run_first),
    .run_beats(run_beats),
    .run_slot(run_slot),
    .reserve_valid(reserve_valid),
    .reserve_slot(reserve_slot),
    .hit_valid(hit_valid),
    .hit_ready(hit_ready),
    .hit_slot(hit_slot)
);
