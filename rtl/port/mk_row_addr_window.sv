module mk_row_addr_window
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic request_valid,
    output logic request_ready,
    input row_request_t request,
    input logic invalidate,
    mk_row_if.requester row,
    output logic busy
);

  localparam int unsigned WINDOW_INDEX_WIDTH = $clog2(WINDOW_ENTRIES);

  typedef logic [WINDOW_INDEX_WIDTH-1:0] window_index_t;
  typedef logic [WINDOW_ENTRIES-1:0] window_mask_t;

  // the format is part of the key because a follower takes the tail captured for its leader
  typedef struct packed {
    address_t address;
    row_bytes_t bytes;
    row_format_e format;
  } row_key_t;

  // leaders
  logic [WINDOW_ENTRIES-1:0] window_valid;
  row_key_t window_key[WINDOW_ENTRIES];
  rob_entry_t window_leader[WINDOW_ENTRIES];
  window_index_t insert_pointer;

  // compare, select and allocation stages
  logic compare_valid;
  row_request_t compare_row;
  logic select_valid;
  row_request_t select_row;
  window_mask_t select_match;
  logic select_ahead;
  logic allocate_valid;
  row_request_t allocate_row;
  logic allocate_match;

  // zero and marker rows read nothing, so they neither lead nor follow
  row_key_t compare_key;
  row_key_t select_key;
  row_key_t allocate_key;
  logic compare_keyed;
  logic select_keyed;
  logic allocate_keyed;

  assign compare_key = '{compare_row.address, compare_row.bytes, compare_row.format};
  assign select_key = '{select_row.address, select_row.bytes, select_row.format};
  assign allocate_key = '{allocate_row.address, allocate_row.bytes, allocate_row.format};
  assign compare_keyed = compare_valid && !compare_row.zero && !compare_row.marker;
  assign select_keyed = select_valid && !select_row.zero && !select_row.marker;
  assign allocate_keyed = allocate_valid && !allocate_row.zero && !allocate_row.marker;

  // a stage moves when the stage ahead of it is empty or moves
  logic accept;
  logic allocate_advance;
  logic select_advance;
  logic compare_advance;
  logic insert;

  assign accept = allocate_valid && row.ready;
  assign allocate_advance = !allocate_valid || row.ready;
  assign select_advance = !select_valid || allocate_advance;
  assign compare_advance = !compare_valid || select_advance;
  assign request_ready = compare_advance;
  assign insert = accept && allocate_keyed && !row.follower;

  // slots that lose their leader this cycle
  window_mask_t released;
  window_mask_t inserted;
  window_mask_t kill;

  always_comb begin
    for (int k = 0; k < WINDOW_ENTRIES; k++) begin
      released[k] = row.release_valid && window_leader[k] == row.release_entry;
      inserted[k] = insert && insert_pointer == window_index_t'(k);
    end
  end

  assign kill = released | inserted | {WINDOW_ENTRIES{invalidate}};

  // the oldest slot is overwritten, and an invalidate in the same cycle wins over the insert
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_valid   <= '0;
      insert_pointer <= '0;
    end else begin
      window_valid <= invalidate ? '0 : (window_valid & ~kill) | inserted;
      if (insert) insert_pointer <= insert_pointer + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (insert) begin
      window_key[insert_pointer] <= allocate_key;
      window_leader[insert_pointer] <= row.entry;
    end
  end

  // compare stage
  window_mask_t stored_match;
  window_mask_t compare_match;
  logic compare_live;
  logic same_as_select;
  logic same_as_allocate;
  logic compare_ahead;

  always_comb begin
    for (int k = 0; k < WINDOW_ENTRIES; k++) begin
      stored_match[k] = window_valid[k] && window_key[k] == compare_key;
    end
  end

  assign compare_live = compare_keyed && !invalidate;
  assign same_as_select = select_keyed && select_key == compare_key;
  assign same_as_allocate = allocate_keyed && allocate_key == compare_key;

  // A row allocated this cycle is matched in the slot it is written to. The row that will sit in
  // the allocation stage next is matched by key, and gets a slot only when it allocates.
  assign compare_match = compare_live ?
      (stored_match & ~kill) | (same_as_allocate ? inserted : '0) : '0;
  assign compare_ahead = compare_live && (allocate_advance ? same_as_select : same_as_allocate);

  always_ff @(posedge clk) begin
    if (!rst_n) compare_valid <= 1'b0;
    else if (compare_advance) compare_valid <= request_valid;
  end

  always_ff @(posedge clk) begin
    if (compare_advance && request_valid) compare_row <= request;
  end

  // select stage
  window_index_t select_slot;
  logic use_ahead;
  logic select_stands;

  always_comb begin
    select_slot = '0;
    for (int k = WINDOW_ENTRIES - 1; k >= 0; k--) begin
      if (select_match[k]) select_slot = window_index_t'(k);
    end
  end

  // keys are unique among valid slots, so a killed pick leaves no other match behind
  assign use_ahead = select_ahead && insert;
  assign select_stands = !invalidate && (use_ahead || (|select_match && !kill[select_slot]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid <= 1'b0;
      select_match <= '0;
      select_ahead <= 1'b0;
    end else if (select_advance) begin
      select_valid <= compare_valid;
      select_match <= compare_match;
      select_ahead <= compare_ahead;
    end else begin
      select_match <= select_match & ~kill;
      select_ahead <= select_ahead && !invalidate;
    end
  end

  always_ff @(posedge clk) begin
    if (select_advance && compare_valid) select_row <= compare_row;
  end

  // allocation stage, whose match stands only while the leader keeps its slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocate_valid <= 1'b0;
      allocate_match <= 1'b0;
    end else if (allocate_advance) begin
      allocate_valid <= select_valid;
      allocate_match <= select_valid && select_stands;
    end else begin
      allocate_match <= allocate_match && !invalidate &&
          !(row.release_valid && row.release_entry == allocate_row.leader);
    end
  end

  always_ff @(posedge clk) begin
    if (allocate_advance && select_valid) begin
      allocate_row <= select_row;
      allocate_row.leader <= use_ahead ? row.entry : window_leader[select_slot];
    end
  end

  always_comb begin
    row.request = allocate_row;
    row.request.leader_valid = allocate_match && !invalidate;
  end

  assign row.valid = allocate_valid;
  assign busy = compare_valid || select_valid || allocate_valid;

endmodule
