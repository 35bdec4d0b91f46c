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
    input mk_pkg::row_info_t                              beat_info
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
  logic slot_owned[BEAT_SLOTS];
  entry_t slot_owner[BEAT_SLOTS];

  // allocation and release order
  entry_t alloc_order[ENTRIES];
  logic [ENTRY_WIDTH:0] alloc_order_write;
  logic [ENTRY_WIDTH:0] alloc_order_read;
  entry_t release_order[ENTRIES];
  logic [ENTRY_WIDTH:0] release_order_write;
  logic [ENTRY_WIDTH:0] release_order_read;

  // expected beat count of the request
  logic [BEATS_WIDTH-1:0] expected_beats;
  logic consume;
  entry_t consumed_entry;

  assign expected_beats = row_request.zero || row_request.marker ? '0 :
      BEATS_WIDTH'((14'(row_request.address[5:0]) + 14'(row_request.bytes) + 14'd63) >> 6);
  assign consume = beat_valid && beat_ready && beat_last;

  // slots taken by the request, counted circularly from beat_alloc
  logic [BEAT_SLOTS-1:0] allocated_slots;

  always_comb begin
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      allocated_slots[s] = 32'(BEAT_INDEX_WIDTH'(BEAT_INDEX_WIDTH'(s) - beat_alloc)) <
          32'(expected_beats);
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
        remaining[alloc_entry]   <= expected_beats;
        slot_base[alloc_entry]   <= beat_alloc;
        for (int s = 0; s < BEAT_SLOTS; s++) begin
          if (allocated_slots[s]) begin
            slot_owned[s] <= 1'b1;
            slot_owner[s] <= alloc_entry;
          end
        end
        alloc_order[alloc_order_write[ENTRY_WIDTH-1:0]] <= alloc_entry;
        alloc_order_write <= alloc_order_write + 1'b1;
      end
      if (buffer_write) remaining[buffer_write_entry] <= remaining[buffer_write_entry] - 1'b1;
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
      (!slot_owned[buffer_read_slot] || slot_owner[buffer_read_slot] != head ||
      buffer_read_slot != slot_base[head] + BEAT_INDEX_WIDTH'(release_index));
  assign consumed_unreleased = consume &&
      (release_order_read == release_order_write || entry_state[consumed_entry] != ENTRY_RELEASED);
  assign freed_unconsumed = free_enable && entry_state[free_entry] != ENTRY_CONSUMED;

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

  no_leader_yet :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> !row_request.leader_valid);

  // handshakes
  row_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && !row_ready |=> row_valid && $stable(
      row_request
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
    .release_index(release_index),
    .buffer_read_slot(release_slot + BEAT_INDEX_WIDTH'(release_index)),
    .free_enable(free_enable),
    .free_entry(free_entry),
    .beat_valid(beat.valid),
    .beat_ready(beat.ready),
    .beat_data(beat.data),
    .beat_first(beat.first),
    .beat_last(beat.last),
    .beat_info(beat.info)
);
