module mk_rob_chk #(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned BEAT_SLOTS = 512,
    localparam int unsigned ENTRY_WIDTH = $clog2(ENTRIES),
    localparam int unsigned BEAT_INDEX_WIDTH = $clog2(BEAT_SLOTS),
    localparam int unsigned BEATS_WIDTH = mk_pkg::ROW_BEATS_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // allocation
    input logic                                        row_valid,
    input logic                                        row_ready,
    input mk_pkg::row_request_t                        row_request,
    input logic                                        row_follower,
    input logic                                        row_aborted,
    input logic                                        release_valid,
    input logic                 [     ENTRY_WIDTH-1:0] release_entry,
    input logic                                        accept,
    input logic                 [     ENTRY_WIDTH-1:0] alloc_entry,
    input logic                 [     BEATS_WIDTH-1:0] need_beats,
    input logic                 [BEAT_INDEX_WIDTH-1:0] beat_alloc,

    // beat buffer write port
    input logic                        buffer_write,
    input logic [BEAT_INDEX_WIDTH-1:0] buffer_write_slot,
    input logic [     ENTRY_WIDTH-1:0] buffer_write_entry,

    // release
    input logic                        issue,
    input logic                        row_start,
    input logic                        head_single,
    input logic [     ENTRY_WIDTH-1:0] head,
    input logic [     ENTRY_WIDTH-1:0] head_source,
    input logic [     BEATS_WIDTH-1:0] release_index,
    input logic [BEAT_INDEX_WIDTH-1:0] buffer_read_slot,

    // consumption and free
    input logic                   free_enable,
    input logic [ENTRY_WIDTH-1:0] free_entry,

    // released beats
    input logic                                           beat_valid,
    input logic                                           beat_ready,
    input logic              [mk_pkg::ROW_DATA_WIDTH-1:0] beat_data,
    input logic                                           beat_first,
    input logic                                           beat_last,
    input mk_pkg::row_info_t                              beat_info,

    // cache lookups
    input logic                   lookup_valid,
    input logic                   lookup_ready,
    input mk_pkg::line_address_t  lookup_line,
    input mk_pkg::cache_context_t lookup_context,
    input logic                   result_valid,
    input logic                   result_overflow,
    input logic                   result_waiting,
    input logic                   result_context_bad,
    input logic                   hit_valid,
    input logic                   hit_ready,
    input logic                   write_valid,
    input logic                   write_ready,

    // missed runs towards the tracker
    input logic                   run_valid,
    input logic                   run_ready,
    input logic [BEATS_WIDTH-1:0] run_beats
);

  import mk_pkg::*;

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_ALLOCATED,
    ENTRY_RELEASED,
    ENTRY_CONSUMED
  } entry_state_e;

  typedef logic [ENTRY_WIDTH-1:0] entry_t;

  // shadow of every entry and beat slot
  entry_state_e entry_state[ENTRIES];
  logic [BEATS_WIDTH-1:0] remaining[ENTRIES];
  logic [BEAT_INDEX_WIDTH-1:0] slot_base[ENTRIES];
  logic follows[ENTRIES];
  entry_t leader_of[ENTRIES];
  logic slot_owned[BEAT_SLOTS];
  logic slot_written[BEAT_SLOTS];
  entry_t slot_owner[BEAT_SLOTS];

  // allocation and release order
  entry_t alloc_order[ENTRIES];
  logic [ENTRY_WIDTH:0] alloc_order_write;
  logic [ENTRY_WIDTH:0] alloc_order_read;
  entry_t release_order[ENTRIES];
  logic [ENTRY_WIDTH:0] release_order_write;
  logic [ENTRY_WIDTH:0] release_order_read;

  // expected beat count of the request, and the beats it owns
  logic [BEATS_WIDTH-1:0] expected_beats;
  logic [BEATS_WIDTH-1:0] owned_beats;
  logic consume;
  entry_t consumed_entry;
  entry_t leader;

  assign expected_beats = row_request.zero || row_request.marker || row_aborted ? '0 :
      BEATS_WIDTH'((14'(row_request.address[5:0]) + 14'(row_request.bytes) + 14'd63) >> 6);
  assign owned_beats = row_follower ? '0 : expected_beats;
  assign consume = beat_valid && beat_ready && beat_last;
  assign leader = row_request.leader[ENTRY_WIDTH-1:0];

  // slots taken by the request, counted circularly from beat_alloc
  logic [BEAT_SLOTS-1:0] allocated_slots;

  always_comb begin
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      allocated_slots[s] = 32'(BEAT_INDEX_WIDTH'(BEAT_INDEX_WIDTH'(s) - beat_alloc)) <
          32'(owned_beats);
    end
  end
  assign consumed_entry = release_order[release_order_read[ENTRY_WIDTH-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ENTRIES; e++) entry_state[e] <= ENTRY_FREE;
      for (int s = 0; s < BEAT_SLOTS; s++) slot_owned[s] <= 1'b0;
      alloc_order_write <= '0;
      alloc_order_read <= '0;
      release_order_write <= '0;
      release_order_read <= '0;
    end else begin
      if (free_enable) begin
        entry_state[free_entry] <= ENTRY_FREE;
        for (int s = 0; s < BEAT_SLOTS; s++) begin
          if (slot_owned[s] && slot_owner[s] == free_entry) slot_owned[s] <= 1'b0;
        end
      end
      if (accept) begin
        entry_state[alloc_entry] <= ENTRY_ALLOCATED;
        remaining[alloc_entry] <= owned_beats;
        slot_base[alloc_entry] <= row_follower ? slot_base[leader] : beat_alloc;
        follows[alloc_entry] <= row_follower;
        leader_of[alloc_entry] <= leader;
        for (int s = 0; s < BEAT_SLOTS; s++) begin
          if (allocated_slots[s]) begin
            slot_owned[s]   <= 1'b1;
            slot_written[s] <= 1'b0;
            slot_owner[s]   <= alloc_entry;
          end
        end
        alloc_order[alloc_order_write[ENTRY_WIDTH-1:0]] <= alloc_entry;
        alloc_order_write <= alloc_order_write + 1'b1;
      end
      if (buffer_write) begin
        remaining[buffer_write_entry]   <= remaining[buffer_write_entry] - 1'b1;
        slot_written[buffer_write_slot] <= 1'b1;
      end
      if (issue && row_start) begin
        entry_state[head] <= ENTRY_RELEASED;
        alloc_order_read <= alloc_order_read + 1'b1;
        release_order[release_order_write[ENTRY_WIDTH-1:0]] <= head;
        release_order_write <= release_order_write + 1'b1;
      end
      if (consume) begin
        entry_state[consumed_entry] <= ENTRY_CONSUMED;
        release_order_read <= release_order_read + 1'b1;
      end
    end
  end

  // violations, one flag per property
  logic double_allocation;
  logic allocated_twice;
  logic write_unowned;
  logic write_complete;
  logic released_twice;
  logic released_out_of_order;
  logic released_incomplete;
  logic read_unowned;
  logic consumed_unreleased;
  logic freed_unconsumed;
  logic write_repeated;
  logic read_unwritten;
  logic follower_late;
  logic leader_freed_early;
  logic release_mismatch;
  logic freed_with_beats_pending;
  logic follower_misread;

  always_comb begin
    double_allocation = 1'b0;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      if (allocated_slots[s] && slot_owned[s]) double_allocation = accept;
    end
  end

  assign allocated_twice = accept && entry_state[alloc_entry] != ENTRY_FREE;
  assign write_unowned = buffer_write && (!slot_owned[buffer_write_slot] ||
      slot_owner[buffer_write_slot] != buffer_write_entry);
  assign write_complete = buffer_write &&
      (entry_state[buffer_write_entry] != ENTRY_ALLOCATED || remaining[buffer_write_entry] == '0);
  assign released_twice = issue && row_start && entry_state[head] != ENTRY_ALLOCATED;
  assign released_out_of_order = issue && row_start &&
      (alloc_order_read == alloc_order_write ||
      alloc_order[alloc_order_read[ENTRY_WIDTH-1:0]] != head);
  assign released_incomplete = issue && remaining[head] != '0;
  assign read_unowned = issue && !head_single &&
      (!slot_owned[buffer_read_slot] || slot_owner[buffer_read_slot] != head_source ||
      buffer_read_slot != slot_base[head] + BEAT_INDEX_WIDTH'(release_index));
  assign read_unwritten = issue && !head_single && !slot_written[buffer_read_slot];
  assign consumed_unreleased = consume &&
      (release_order_read == release_order_write || entry_state[consumed_entry] != ENTRY_RELEASED);
  assign freed_unconsumed = free_enable && entry_state[free_entry] != ENTRY_CONSUMED;
  assign write_repeated = buffer_write && slot_written[buffer_write_slot];
  assign follower_late = accept && row_follower &&
      (entry_state[leader] != ENTRY_ALLOCATED || follows[leader] ||
      release_valid && release_entry == leader);
  assign release_mismatch = release_valid != (issue && row_start) || release_entry != head;
  assign follower_misread = issue && !head_single && follows[head] &&
      (head_source != leader_of[head] || slot_owner[buffer_read_slot] != leader_of[head]);

  // an entry leaves with every beat it owns written, so no read of an aborted row is left behind
  always_comb begin
    freed_with_beats_pending = free_enable && remaining[free_entry] != '0;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      if (free_enable && slot_owned[s] && slot_owner[s] == free_entry && !slot_written[s]) begin
        freed_with_beats_pending = 1'b1;
      end
    end
  end

  always_comb begin
    leader_freed_early = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (free_enable && follows[e] && leader_of[e] == free_entry &&
          (entry_state[e] == ENTRY_ALLOCATED || entry_state[e] == ENTRY_RELEASED)) begin
        leader_freed_early = 1'b1;
      end
    end
  end

`ifdef FORMAL

  always_comb begin
    if (rst_n) begin
      no_double_allocation : assert (!double_allocation);
      no_entry_allocated_twice : assert (!allocated_twice);
      write_to_owned_slot : assert (!write_unowned);
      write_to_incomplete_entry : assert (!write_complete);
      released_once : assert (!released_twice);
      released_in_order : assert (!released_out_of_order);
      released_complete : assert (!released_incomplete);
      read_from_owned_slot : assert (!read_unowned);
      consumed_after_release : assert (!consumed_unreleased);
      freed_after_consumption : assert (!freed_unconsumed);
      slot_written_once : assert (!write_repeated);
      read_of_written_slot : assert (!read_unwritten);
      follower_of_waiting_leader : assert (!follower_late);
      leader_outlives_followers : assert (!leader_freed_early);
      freed_when_drained : assert (!freed_with_beats_pending);
      follower_reads_leader : assert (!follower_misread);
    end
  end

`else

  no_double_allocation :
  assert property (@(posedge clk) disable iff (!rst_n) !double_allocation);

  no_entry_allocated_twice :
  assert property (@(posedge clk) disable iff (!rst_n) !allocated_twice);

  write_to_owned_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !write_unowned);

  write_to_incomplete_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !write_complete);

  released_once :
  assert property (@(posedge clk) disable iff (!rst_n) !released_twice);

  released_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !released_out_of_order);

  released_complete :
  assert property (@(posedge clk) disable iff (!rst_n) !released_incomplete);

  read_from_owned_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !read_unowned);

  consumed_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) !consumed_unreleased);

  freed_after_consumption :
  assert property (@(posedge clk) disable iff (!rst_n) !freed_unconsumed);

  slot_written_once :
  assert property (@(posedge clk) disable iff (!rst_n) !write_repeated);

  read_of_written_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !read_unwritten);

  follower_of_waiting_leader :
  assert property (@(posedge clk) disable iff (!rst_n) !follower_late);

  leader_outlives_followers :
  assert property (@(posedge clk) disable iff (!rst_n) !leader_freed_early);

  freed_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n) !freed_with_beats_pending);

  follower_reads_leader :
  assert property (@(posedge clk) disable iff (!rst_n) !follower_misread);

  release_reported :
  assert property (@(posedge clk) disable iff (!rst_n) !release_mismatch);

  follower_only_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_follower |-> row_valid && row_request.leader_valid &&
      !row_request.zero && !row_request.marker && !row_aborted);

  // cache lookups and the write port
  lookup_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      lookup_line
  ) && $stable(
      lookup_context
  ));

  result_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !result_overflow);

  result_matches_row :
  assert property (@(posedge clk) disable iff (!rst_n) result_waiting |-> !result_context_bad);

  one_write_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_valid && write_ready && hit_valid && hit_ready));

  // the write stage writes exactly the beats granted the cycle before
  stage_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> buffer_write == $past(write_valid && write_ready || hit_valid && hit_ready));

  run_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_valid |-> run_beats != '0 && run_beats <= BEATS_WIDTH'(16));

  run_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_valid && !run_ready |=> run_valid && $stable(
      run_beats
  ));

  // request checks
  beat_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> need_beats == expected_beats);

  row_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && !row_request.zero && !row_request.marker |->
      row_request.bytes != '0 && expected_beats <= BEATS_WIDTH'(MAX_ROW_BEATS) &&
      row_request.address[1:0] == 2'b00);

  marker_ends_bag :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_request.marker |-> row_request.last_row);

  // scatter entries
  scatter_read_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_request.scatter.kind != ENTRY_GATHER |->
      !row_request.leader_valid && !row_request.cacheable);

  join_without_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_request.scatter.kind == ENTRY_JOIN |-> row_request.zero);

  // handshakes, with the window free to withdraw a match while the row waits
  row_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && !row_ready |=> row_valid && $stable(
      {row_request.slot, row_request.bag, row_request.first_row, row_request.last_row,
       row_request.address, row_request.bytes, row_request.format, row_request.weight,
       row_request.zero, row_request.marker, row_request.cacheable, row_request.scatter}
  ));

  beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready |=> beat_valid && $stable(
      beat_data
  ) && $stable(
      beat_first
  ) && $stable(
      beat_last
  ) && $stable(
      beat_info
  ));

  single_beat_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && (beat_info.zero || beat_info.marker || beat_info.discard) |->
      beat_first && beat_last);

`endif

endmodule

bind mk_rob mk_rob_chk #(
    .ENTRIES(ENTRIES),
    .BEAT_SLOTS(BEAT_SLOTS)
) u_mk_rob_chk (
    .clk(clk),
    .rst_n(rst_n),
    .row_valid(row.valid),
    .row_ready(row.ready),
    .row_request(row.request),
    .row_follower(row.follower),
    .row_aborted(jobs.aborted[row.request.slot]),
    .release_valid(row.release_valid),
    .release_entry(row.release_entry[ENTRY_WIDTH-1:0]),
    .accept(accept),
    .alloc_entry(alloc_entry),
    .need_beats(need_beats),
    .beat_alloc(beat_alloc),
    .buffer_write(buffer_write),
    .buffer_write_slot(buffer_write_slot),
    .buffer_write_entry(buffer_write_entry),
    .issue(issue),
    .row_start(row_start),
    .head_single(head_single),
    .head(head),
    .head_source(head_source),
    .release_index(release_index),
    .buffer_read_slot(release_slot),
    .free_enable(free_enable),
    .free_entry(free_entry),
    .beat_valid(beat.valid),
    .beat_ready(beat.ready),
    .beat_data(beat.data),
    .beat_first(beat.first),
    .beat_last(beat.last),
    .beat_info(beat.info),
    .lookup_valid(cache.lookup_valid),
    .lookup_ready(cache.lookup_ready),
    .lookup_line(cache.lookup_line),
    .lookup_context(cache.lookup_context),
    .result_valid(cache.result_valid),
    .result_overflow(32'(u_lookup.result_write - u_lookup.result_read) == 32'(u_lookup.RESULT_DEPTH)),
    .result_waiting(u_lookup.result_waiting),
    .result_context_bad(u_lookup.result_entry != u_lookup.row.entry ||
        u_lookup.result_index >= u_lookup.row.beats ||
        u_lookup.result_slot != u_lookup.row.slot + BEAT_INDEX_WIDTH'(u_lookup.result_index) ||
        u_lookup.row_result == u_lookup.row_write),
    .hit_valid(hit_valid),
    .hit_ready(hit_ready),
    .write_valid(write_valid),
    .write_ready(write_ready),
    .run_valid(run_valid),
    .run_ready(run_ready),
    .run_beats(run_beats)
);
