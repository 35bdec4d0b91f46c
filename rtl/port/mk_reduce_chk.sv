module mk_reduce_chk
  import mk_pkg::*;
#(
    parameter int unsigned WRITE_STAGE = 6,
    parameter int unsigned SCATTER_WRITE_STAGE = 7
) (
    input logic clk,
    input logic rst_n,

    // steps
    input logic                step_valid,
    input logic                step_ready,
    input acc_word_t           step_word,
    input acc_word_t           step_bag,
    input slot_t               step_slot,
    input group_mask_t         step_groups,
    input logic         [31:0] step_weight,
    input lane_data_t          step_value,
    input logic                step_first_row,
    input logic                step_row_end,
    input logic                step_bag_end,
    input logic                step_discard,
    input scatter_tag_t        step_scatter,
    input logic                step_error,
    input group_mask_t         step_write_groups,

    // optimizer steps, which take the lanes ahead of unpack steps
    input logic        optimizer_accept,
    input logic        optimizer_square,
    input acc_word_t   issue_word,
    input group_mask_t issue_groups,

    // accumulator tiles
    input logic      [LANE_GROUPS-1:0] tile_read_enable,
    input acc_word_t                   tile_read_address [LANE_GROUPS],
    input logic      [LANE_GROUPS-1:0] tile_write_enable,
    input acc_word_t                   tile_write_address,
    input logic                        gather_write,
    input logic                        scatter_write,

    // gradient tiles
    input logic [LANE_GROUPS-1:0] gradient_read_enable,
    input logic [LANE_GROUPS-1:0] gradient_write_enable,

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
    input logic       [          4:0] drain_started_words,
    input acc_word_t                  drain_address,
    input logic                       read_row,
    input acc_word_t                  read_address,
    input logic                       read_last,
    input logic                       read_pending,
    input logic                       word_valid,
    input logic                       drain_starved,
    input logic                       drain_read,
    input logic       [JOB_SLOTS-1:0] aborted,
    input slot_t                      write_slot,

    // closes and row drains
    input logic                                close_valid,
    input logic                                close_ready,
    input close_request_t                      close_request,
    input logic                                row_valid,
    input logic                                row_ready,
    input row_drain_t                          row,
    input logic                                row_word_valid,
    input logic                                row_word_ready,
    input lane_data_t                          row_word,
    input logic                                row_word_last,
    input logic                                occurrence_valid,
    input destination_t                        occurrence_destination,
    input logic                                occurrence_bag_end,
    input logic                                pipeline_empty,
    input logic           [JOB_SLOTS-1:0][2:0] rows_flagged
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

  // writes in flight, tracked apart from the design's scoreboard; scatter steps write a stage later
  logic step_scatter_kind;
  logic step_update;
  logic accept;
  logic [SCATTER_WRITE_STAGE:1] flight_valid;
  logic flight_scatter[1:SCATTER_WRITE_STAGE];
  acc_word_t flight_word[1:SCATTER_WRITE_STAGE];
  group_mask_t flight_groups[1:SCATTER_WRITE_STAGE];
  logic overlap;
  logic drain_overlap;

  logic step_adagrad;
  logic issue;

  assign step_scatter_kind = step_scatter.kind != ENTRY_GATHER;
  assign step_update = step_scatter.kind == ENTRY_OPEN || step_scatter.kind == ENTRY_JOIN;
  assign step_adagrad = step_scatter.kind == ENTRY_MOMENTUM ||
      step_scatter.kind == ENTRY_PARK || step_scatter.kind == ENTRY_RUN_GRADIENT;
  assign accept = step_valid && step_ready;
  assign issue = accept || optimizer_accept;

  one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) !(accept && optimizer_accept));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid <= '0;
    end else begin
      flight_valid <= {
        flight_valid[WRITE_STAGE] && flight_scatter[WRITE_STAGE],
        flight_valid[WRITE_STAGE-1:1],
        issue
      };
    end
    flight_scatter[1] <= step_scatter_kind || optimizer_accept;
    flight_word[1] <= issue_word;
    flight_groups[1] <= issue_groups;
    for (int unsigned position = 2; position <= SCATTER_WRITE_STAGE; position++) begin
      flight_scatter[position] <= flight_scatter[position-1];
      flight_word[position] <= flight_word[position-1];
      flight_groups[position] <= flight_groups[position-1];
    end
  end

  always_comb begin
    overlap = 1'b0;
    drain_overlap = 1'b0;
    for (int unsigned position = 1; position <= SCATTER_WRITE_STAGE; position++) begin
      if (flight_valid[position] && flight_word[position] == issue_word &&
          (flight_groups[position] & issue_groups) != '0) begin
        overlap = 1'b1;
      end
      if (flight_valid[position] && flight_word[position] == read_address &&
          flight_groups[position] != '0) begin
        drain_overlap = 1'b1;
      end
    end
  end

  one_write_stage :
  assert property (@(posedge clk) disable iff (!rst_n) !(gather_write && scatter_write));

  row_drain_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) drain_read && read_row |-> !drain_overlap);

  step_over_write_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue && overlap));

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
        step_discard,
        step_scatter,
        step_error
      }
  ));

  // region ring: claimed words are free, released words are live
  logic [ACC_WORDS-1:0] live;
  logic [ACC_WORDS-1:0] claim_words;
  logic [ACC_WORDS-1:0] release_words_mask;
  logic [ACC_WORDS-1:0] closed;
  logic claim;

  assign claim = open_valid && open_ready;

  // empty bags go from the streamer to the output writer and never claim words
  no_empty_claim :
  assert property (@(posedge clk) disable iff (!rst_n) open_valid |-> open_bag.words != '0);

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
      end else if (accept && !step_scatter_kind && step_word == acc_word_t'(word)) begin
        written_groups[word] <= written_groups[word] | step_write_groups;
      end
    end
  end

  drain_tiles :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_read && !read_row |-> tile_read_enable == written_groups[drain_address]);

  drain_tiles_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_read && !read_row |-> written_groups[drain_address] != '0);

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

  drain_never_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_bag_valid |-> !drain_bag.empty && drain_bag.words != '0);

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
  assign push = drain_started;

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

  // gradient tiles are enabled only by the steps that use them
  gradient_write_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      gradient_write_enable != '0 |-> accept &&
      (step_scatter.kind == ENTRY_GRADIENT || step_scatter.kind == ENTRY_PARK));

  gradient_read_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      gradient_read_enable != '0 |->
      (accept && step_update) || (optimizer_accept && !optimizer_square));

  gradient_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(gradient_read_enable != '0 && gradient_write_enable != '0));

  // close and row drain handshakes
  close_stable :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid && !close_ready |=>
      close_valid && $stable(
      close_request
  ));

  row_stable :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && !row_ready |=>
      row_valid && $stable(
      row
  ));

  row_word_stable :
  assert property (@(posedge clk) disable iff (!rst_n) row_word_valid && !row_word_ready |=>
      row_word_valid && $stable(
      {row_word, row_word_last}
  ));

  close_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> close_request.words != '0 && 32'(close_request.words) <= MAX_BAG_WORDS);

  // Destinations between their close and the read of their last word. Reads of row words come
  // in close order, so a queue of destinations pairs each last read with its close.
  localparam int unsigned CLOSE_TRACK_DEPTH = 32;
  localparam int unsigned CLOSE_TRACK_WIDTH = $clog2(CLOSE_TRACK_DEPTH);

  logic [DESTINATIONS-1:0] draining;
  destination_t close_track[CLOSE_TRACK_DEPTH];
  logic [CLOSE_TRACK_WIDTH-1:0] close_track_write;
  logic [CLOSE_TRACK_WIDTH-1:0] close_track_read;
  logic [CLOSE_TRACK_WIDTH:0] close_track_count;
  logic close_accept;
  logic row_drained;

  assign close_accept = close_valid && close_ready;
  assign row_drained  = drain_read && read_row && read_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining <= '0;
      close_track_write <= '0;
      close_track_read <= '0;
      close_track_count <= '0;
    end else begin
      if (row_drained) begin
        draining[close_track[close_track_read]] <= 1'b0;
        close_track_read <= close_track_read + CLOSE_TRACK_WIDTH'(1);
      end
      if (close_accept) begin
        draining[close_request.destination] <= 1'b1;
        close_track[close_track_write] <= close_request.destination;
        close_track_write <= close_track_write + CLOSE_TRACK_WIDTH'(1);
      end
      close_track_count <= close_track_count + (CLOSE_TRACK_WIDTH + 1)'(close_accept) -
          (CLOSE_TRACK_WIDTH + 1)'(row_drained);
    end
  end

  close_of_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_accept |-> !draining[close_request.destination]);

  close_track_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_accept |-> close_track_count < (CLOSE_TRACK_WIDTH + 1)'(CLOSE_TRACK_DEPTH));

  row_drain_without_close :
  assert property (@(posedge clk) disable iff (!rst_n) row_drained |-> close_track_count != '0);

  step_of_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && (step_update || step_adagrad) |-> !draining[step_scatter.destination]);

  // row words against their headers
  logic [4:0] row_queue[WORD_QUEUE_DEPTH];
  logic [WORD_POINTER_WIDTH-1:0] row_queue_write;
  logic [WORD_POINTER_WIDTH-1:0] row_queue_read;
  logic [WORD_COUNT_WIDTH-1:0] row_queue_count;
  logic [4:0] row_words_sent;
  logic row_transfer;
  logic row_push;

  assign row_transfer = row_word_valid && row_word_ready;
  assign row_push = row_valid && row_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_queue_write <= '0;
      row_queue_read  <= '0;
      row_queue_count <= '0;
      row_words_sent  <= '0;
    end else begin
      if (row_push) begin
        row_queue[row_queue_write] <= row.words;
        row_queue_write <= row_queue_write + WORD_POINTER_WIDTH'(1);
      end
      if (row_transfer && row_word_last) begin
        row_queue_read <= row_queue_read + WORD_POINTER_WIDTH'(1);
        row_words_sent <= '0;
      end else if (row_transfer) begin
        row_words_sent <= row_words_sent + 5'd1;
      end
      row_queue_count <= row_queue_count + WORD_COUNT_WIDTH'(row_push) -
          WORD_COUNT_WIDTH'(row_transfer && row_word_last);
    end
  end

  row_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_push |-> row_queue_count < WORD_COUNT_WIDTH'(WORD_QUEUE_DEPTH));

  row_word_without_row :
  assert property (@(posedge clk) disable iff (!rst_n) row_transfer |-> row_queue_count != '0);

  row_word_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_transfer |-> row_word_last == (row_words_sent + 5'd1 == row_queue[row_queue_read]));

  // one occurrence pulse per accepted occurrence, in acceptance order
  localparam int unsigned OCCURRENCE_DEPTH = 8;
  localparam int unsigned OCCURRENCE_WIDTH = $clog2(OCCURRENCE_DEPTH);

  typedef struct packed {
    destination_t destination;
    logic bag_end;
  } occurrence_t;

  occurrence_t occurrences[OCCURRENCE_DEPTH];
  logic [OCCURRENCE_WIDTH-1:0] occurrence_write;
  logic [OCCURRENCE_WIDTH-1:0] occurrence_read;
  logic [OCCURRENCE_WIDTH:0] occurrence_count;
  logic occurrence_accept;

  assign occurrence_accept = accept && step_row_end &&
      (step_update || step_scatter.kind == ENTRY_RUN_GRADIENT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occurrence_write <= '0;
      occurrence_read  <= '0;
      occurrence_count <= '0;
    end else begin
      if (occurrence_accept) begin
        occurrences[occurrence_write] <= '{
            destination: step_scatter.destination,
            bag_end: step_bag_end
        };
        occurrence_write <= occurrence_write + OCCURRENCE_WIDTH'(1);
      end
      if (occurrence_valid) occurrence_read <= occurrence_read + OCCURRENCE_WIDTH'(1);
      occurrence_count <= occurrence_count + (OCCURRENCE_WIDTH + 1)'(occurrence_accept) -
          (OCCURRENCE_WIDTH + 1)'(occurrence_valid);
    end
  end

  occurrence_pulse_expected :
  assert property (@(posedge clk) disable iff (!rst_n) occurrence_valid |-> occurrence_count != '0);

  occurrence_pulse_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      occurrence_valid |-> occurrences[occurrence_read].destination == occurrence_destination &&
      occurrences[occurrence_read].bag_end == occurrence_bag_end);

  occurrence_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(occurrence_count) <= SCATTER_WRITE_STAGE);

  occurrence_pulse_missing :
  assert property (@(posedge clk) disable iff (!rst_n) pipeline_empty |-> occurrence_count == '0);

  // a flag follows its occurrence's pulse by one cycle
  flag_with_occurrence :
  assert property (@(posedge clk) disable iff (!rst_n) rows_flagged != '0 |-> $past(
      occurrence_valid
  ));

  // an adagrad run writes its momentum only when it ran the optimizer
  row_momentum :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && row.momentum_valid |-> !row.failed);

  flag_once :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(rows_flagged) <= 1);

endmodule

bind mk_reduce mk_reduce_chk #(
    .WRITE_STAGE(WRITE_STAGE),
    .SCATTER_WRITE_STAGE(SCATTER_WRITE_STAGE)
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
    .step_scatter(step.scatter),
    .step_error(step.error),
    .step_write_groups(step_groups),
    .optimizer_accept(optimizer_accept),
    .optimizer_square(optimizer_square),
    .issue_word(issue_word),
    .issue_groups(issue_groups),
    .tile_read_enable(tile_read_enable),
    .tile_read_address(tile_read_address),
    .tile_write_enable(tile_write_enable),
    .tile_write_address(tile_write_address),
    .gather_write(write_allowed),
    .scatter_write(scatter_write),
    .gradient_read_enable(gradient_read_enable),
    .gradient_write_enable(gradient_write_enable),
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
    .drain_started_words(u_bags.current_words),
    .drain_address(drain_address),
    .read_row(read_row),
    .read_address(read_address),
    .read_last(read_last),
    .read_pending(read_pending),
    .word_valid(word_valid_q),
    .drain_starved(drain_starved),
    .drain_read(drain_read),
    .aborted(jobs.aborted),
    .write_slot(write_stage.slot),
    .close_valid(close.valid),
    .close_ready(close.ready),
    .close_request(close.request),
    .row_valid(row_drain.row_valid),
    .row_ready(row_drain.row_ready),
    .row(row_drain.row),
    .row_word_valid(row_drain.word_valid),
    .row_word_ready(row_drain.word_ready),
    .row_word(row_drain.word),
    .row_word_last(row_drain.word_last),
    .occurrence_valid(status.occurrence_valid),
    .occurrence_destination(status.occurrence_destination),
    .occurrence_bag_end(status.occurrence_bag_end),
    .pipeline_empty(stage_valid == '0),
    .rows_flagged(events.rows_flagged)
);
