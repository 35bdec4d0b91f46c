module mk_reduce_chk
  import mk_pkg::*;
#(
    parameter int unsigned WRITE_STAGE = 6
) (
    input logic clk,
    input logic rst_n,

    // steps
    input logic               step_valid,
    input logic               step_ready,
    input acc_word_t          step_word,
    input acc_word_t          step_bag,
    input slot_t              step_slot,
    input group_mask_t        step_groups,
    input logic        [31:0] step_weight,
    input lane_data_t         step_value,
    input logic               step_first_row,
    input logic               step_row_end,
    input logic               step_bag_end,
    input logic               step_discard,
    input group_mask_t        step_write_groups,

    // accumulator tiles
    input logic      [LANE_GROUPS-1:0] tile_read_enable,
    input acc_word_t                   tile_read_address [LANE_GROUPS],
    input logic      [LANE_GROUPS-1:0] tile_write_enable,
    input acc_word_t                   tile_write_address,

    // claims and closes
    input logic            open_valid,
    input logic            open_ready,
    input open_bag_t       open_bag,
    input acc_word_t       open_base,
    input logic            release_region,
    input acc_word_t       release_base,
    input logic      [4:0] release_words,
    input logic            close,
    input acc_word_t       close_bag,

    // drain
    input logic                       drain_bag_valid,
    input logic                       drain_bag_ready,
    input drain_bag_t                 drain_bag,
    input logic                       drain_word_valid,
    input logic                       drain_word_ready,
    input lane_data_t                 drain_word,
    input logic                       drain_word_last,
    input logic                       drain_started,
    input logic                       drain_started_empty,
    input logic       [          4:0] drain_started_words,
    input acc_word_t                  drain_address,
    input logic                       read_pending,
    input logic                       word_valid,
    input logic                       drain_starved,
    input logic                       drain_read,
    input logic       [JOB_SLOTS-1:0] aborted,
    input slot_t                      write_slot
);

  localparam int unsigned WORD_QUEUE_DEPTH = 4;
  localparam int unsigned WORD_POINTER_WIDTH = $clog2(WORD_QUEUE_DEPTH);
  localparam int unsigned WORD_COUNT_WIDTH = WORD_POINTER_WIDTH + 1;

  // same-address read and write in one tile
  for (genvar group = 0; group < LANE_GROUPS; group++) begin : g_tile
    tile_read_write_collision :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(tile_read_enable[group] && tile_write_enable[group] &&
          tile_read_address[group] == tile_write_address));
  end

  aborted_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_write_enable != '0 |-> !aborted[write_slot]);

  // writes in flight, tracked apart from the design's scoreboard
  logic [WRITE_STAGE:1] flight_valid;
  acc_word_t flight_word[1:WRITE_STAGE];
  group_mask_t flight_groups[1:WRITE_STAGE];
  logic overlap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid <= '0;
    end else begin
      flight_valid <= {flight_valid[WRITE_STAGE-1:1], step_valid && step_ready};
    end
    flight_word[1]   <= step_word;
    flight_groups[1] <= step_write_groups;
    for (int unsigned position = 2; position <= WRITE_STAGE; position++) begin
      flight_word[position]   <= flight_word[position-1];
      flight_groups[position] <= flight_groups[position-1];
    end
  end

  always_comb begin
    overlap = 1'b0;
    for (int unsigned position = 1; position <= WRITE_STAGE; position++) begin
      if (flight_valid[position] && flight_word[position] == step_word &&
          (flight_groups[position] & step_write_groups) != '0) begin
        overlap = 1'b1;
      end
    end
  end

  step_over_write_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !(step_valid && step_ready && overlap));

  step_stable :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid && !step_ready |=>
      step_valid && $stable(
      {
        step_word,
        step_bag,
        step_slot,
        step_groups,
        step_weight,
        step_value,
        step_first_row,
        step_row_end,
        step_bag_end,
        step_discard
      }
  ));

  // region ring: claimed words are free, released words are live
  logic [ACC_WORDS-1:0] live;
  logic [ACC_WORDS-1:0] claim_words;
  logic [ACC_WORDS-1:0] release_words_mask;
  logic [ACC_WORDS-1:0] closed;
  logic claim;

  assign claim = open_valid && open_ready && open_bag.words != '0;

  always_comb begin
    claim_words = '0;
    release_words_mask = '0;
    for (int unsigned offset = 0; offset < MAX_BAG_WORDS; offset++) begin
      if (offset < 32'(open_bag.words)) claim_words[open_base+acc_word_t'(offset)] = 1'b1;
      if (offset < 32'(release_words)) release_words_mask[release_base+acc_word_t'(offset)] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live   <= '0;
      closed <= '0;
    end else begin
      live <= (live & ~(release_region ? release_words_mask : '0)) | (claim ? claim_words : '0);
      if (claim) closed[open_base] <= 1'b0;
      if (close) closed[close_bag] <= 1'b1;
    end
  end

  // Lane groups that accepted steps wrote since each word was claimed. A drain read enables
  // exactly these tiles.
  group_mask_t written_groups[ACC_WORDS];

  always_ff @(posedge clk) begin
    for (int unsigned word = 0; word < ACC_WORDS; word++) begin
      if (!rst_n || (claim && claim_words[word])) begin
        written_groups[word] <= '0;
      end else if (step_valid && step_ready && step_word == acc_word_t'(word)) begin
        written_groups[word] <= written_groups[word] | step_write_groups;
      end
    end
  end

  drain_tiles :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_read |-> tile_read_enable == written_groups[drain_address]);

  drain_tiles_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_read |-> written_groups[drain_address] != '0);

  region_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> (live & claim_words) == '0);

  region_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid && open_ready |-> 32'(open_bag.words) <= MAX_BAG_WORDS);

  release_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_region |-> (live & release_words_mask) == release_words_mask);

  close_once :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> !closed[close_bag]);

  close_live :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> live[close_bag]);

  open_stable :
  assert property (@(posedge clk) disable iff (!rst_n) open_valid && !open_ready |=>
      open_valid && $stable(
      open_bag
  ));

  // drain handshakes
  drain_bag_stable :
  assert property (@(posedge clk) disable iff (!rst_n) drain_bag_valid && !drain_bag_ready |=>
      drain_bag_valid && $stable(
      drain_bag
  ));

  drain_word_stable :
  assert property (@(posedge clk) disable iff (!rst_n) drain_word_valid && !drain_word_ready |=>
      drain_word_valid && $stable(
      {drain_word, drain_word_last}
  ));

  drain_empty_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_bag_valid |-> drain_bag.empty == (drain_bag.words == '0));

  word_register_free :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> !word_valid);

  // a starved drain holds reading steps, so it waits at most for the late reads of max steps
  logic [3:0] starved_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !drain_starved || drain_read) starved_cycles <= '0;
    else starved_cycles <= starved_cycles + 4'd1;
  end

  drain_starvation :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(starved_cycles) < WRITE_STAGE);

  // words sent for each bag against its header
  logic [4:0] word_queue[WORD_QUEUE_DEPTH];
  logic [WORD_POINTER_WIDTH-1:0] word_queue_write;
  logic [WORD_POINTER_WIDTH-1:0] word_queue_read;
  logic [WORD_COUNT_WIDTH-1:0] word_queue_count;
  logic [4:0] words_sent;
  logic word_transfer;
  logic push;

  assign word_transfer = drain_word_valid && drain_word_ready;
  assign push = drain_started && !drain_started_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_queue_write <= '0;
      word_queue_read <= '0;
      word_queue_count <= '0;
      words_sent <= '0;
    end else begin
      if (push) begin
        word_queue[word_queue_write] <= drain_started_words;
        word_queue_write <= word_queue_write + WORD_POINTER_WIDTH'(1);
      end
      if (word_transfer && drain_word_last) begin
        word_queue_read <= word_queue_read + WORD_POINTER_WIDTH'(1);
        words_sent <= '0;
      end else if (word_transfer) begin
        words_sent <= words_sent + 5'd1;
      end
      word_queue_count <= word_queue_count + WORD_COUNT_WIDTH'(push) -
          WORD_COUNT_WIDTH'(word_transfer && drain_word_last);
    end
  end

  word_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> word_queue_count < WORD_COUNT_WIDTH'(WORD_QUEUE_DEPTH));

  drain_word_without_bag :
  assert property (@(posedge clk) disable iff (!rst_n) word_transfer |-> word_queue_count != '0);

  drain_word_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_transfer |-> drain_word_last == (words_sent + 5'd1 == word_queue[word_queue_read]));

endmodule

bind mk_reduce mk_reduce_chk #(
    .WRITE_STAGE(WRITE_STAGE)
) u_mk_reduce_chk (
    .clk(clk),
    .rst_n(rst_n),
    .step_valid(step.valid),
    .step_ready(step.ready),
    .step_word(step.word),
    .step_bag(step.bag),
    .step_slot(step.slot),
    .step_groups(step.groups),
    .step_weight(step.weight),
    .step_value(step.value),
    .step_first_row(step.first_row),
    .step_row_end(step.row_end),
    .step_bag_end(step.bag_end),
    .step_discard(step.discard),
    .step_write_groups(step_groups),
    .tile_read_enable(tile_read_enable),
    .tile_read_address(tile_read_address),
    .tile_write_enable(tile_write_enable),
    .tile_write_address(write_stage.word),
    .open_valid(open.valid),
    .open_ready(open.ready),
    .open_bag(open.bag),
    .open_base(open.base),
    .release_region(u_bags.release_region),
    .release_base(u_bags.tail),
    .release_words(u_bags.tail_words),
    .close(u_bags.close),
    .close_bag(u_bags.written_bag),
    .drain_bag_valid(drain.bag_valid),
    .drain_bag_ready(drain.bag_ready),
    .drain_bag(drain.bag),
    .drain_word_valid(drain.word_valid),
    .drain_word_ready(drain.word_ready),
    .drain_word(drain.word),
    .drain_word_last(drain.word_last),
    .drain_started(u_bags.drain_start),
    .drain_started_empty(u_bags.current.empty),
    .drain_started_words(u_bags.current_words),
    .drain_address(drain_address),
    .read_pending(read_pending),
    .word_valid(word_valid_q),
    .drain_starved(drain_starved),
    .drain_read(drain_read),
    .aborted(jobs.aborted),
    .write_slot(write_stage.slot)
);
