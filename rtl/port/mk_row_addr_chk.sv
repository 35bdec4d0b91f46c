module mk_row_addr_chk
  import mk_pkg::*;
#(
    parameter int unsigned COUNT_WIDTH = 3,
    localparam int unsigned RECORD_POINTER_WIDTH = $clog2(INDEX_RECORDS) + 1,
    localparam int unsigned BAG_POINTER_WIDTH = $clog2(BAG_QUEUE_DEPTH) + 1,
    localparam int unsigned KEY_WIDTH = ADDR_WIDTH + ROW_BYTES_WIDTH + $bits(row_format_e)
) (
    input logic clk,
    input logic rst_n,
    input logic header_valid,
    input logic header_ready,
    input bag_header_t header,
    input logic header_scatter,
    input logic [1:0] record_valid,
    input logic record_ready,
    input index_record_t record0,
    input index_record_t record1,
    input logic open_valid,
    input logic open_ready,
    input open_bag_t open_bag,
    input logic row_valid,
    input logic row_ready,
    input row_request_t request,
    input logic row_follower,
    input logic release_valid,
    input rob_entry_t release_entry,
    input logic invalidate,
    input logic [WINDOW_ENTRIES-1:0] window_valid,
    input logic [KEY_WIDTH-1:0] window_key[WINDOW_ENTRIES],
    input rob_entry_t window_leader[WINDOW_ENTRIES],
    input logic [WINDOW_ENTRIES-1:0] select_match,
    input logic select_ahead,
    input logic allocate_match,
    input logic [JOB_SLOTS-1:0][COUNT_WIDTH-1:0] bags_discarded,
    input logic [RECORD_POINTER_WIDTH-1:0] buffered,
    input logic [BAG_POINTER_WIDTH-1:0] bags_held,
    input logic [BAG_POINTER_WIDTH-1:0] bag_write,
    input logic [BAG_POINTER_WIDTH-1:0] bag_open,
    input logic [BAG_POINTER_WIDTH-1:0] bag_free,
    input logic [ISSUE_SLOTS-1:0] issue_valid,
    input logic [ISSUE_SLOTS-1:0] issue_ended,
    input logic [RECORD_POINTER_WIDTH-1:0] issue_pointer[ISSUE_SLOTS],
    input logic [RECORD_POINTER_WIDTH-1:0] issue_stop[ISSUE_SLOTS],
    input logic grant_valid,
    input logic grant_marker,
    input logic grant_leave,
    input logic grant_bank,
    input logic bank_last0,
    input logic bank_last1,
    input logic [ISSUE_SLOTS-1:0] issue_scatter,
    input logic window_row_valid,
    input logic table_row_valid,
    input logic occurrence_valid,
    input logic occurrence_zero,
    input logic occurrence_aborted,
    input logic occurrence_adagrad,
    input logic run_open,
    input logic run_purge,
    input logic head_pop
);

  // streamer handshakes
  header_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_valid && !header_ready |=> header_valid && $stable(
      header
  ));

  record_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid != 2'b10);

  record_stable :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid[0] && !record_ready |=> $stable(
      record_valid
  ) && record0 == $past(
      record0
  ) && (!record_valid[1] || record1 == $past(
      record1
  )));

  terminate_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid[0] && record0.terminate |-> record0.last);

  second_terminate_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid[1] && record1.terminate |-> record1.last);

  // empty bags of a gather job go from the streamer to the output writer
  gather_bag_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_valid && !header_scatter |-> header.count != '0);

  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !header_ready && !record_ready);

  // claim and row handshakes
  open_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid && !open_ready |=> open_valid && $stable(
      open_bag
  ));

  open_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid |-> open_bag.words <= 5'(MAX_BAG_WORDS) && open_bag.words != '0);

  // a waiting row may lose its leader, and nothing else of it changes
  row_request_t request_held;

  always_comb begin
    request_held = request;
    request_held.leader_valid = 1'b0;
  end

  row_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && !row_ready |=> row_valid && $stable(
      request_held
  ));

  leader_never_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && !row_ready && !request.leader_valid |=> !request.leader_valid);

  marker_ends_bag :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && request.marker |-> request.last_row && !request.zero);

  // coalescing window
  logic [KEY_WIDTH-1:0] request_key;
  logic leader_in_window;
  logic leaders_unique;

  assign request_key = {request.address, request.bytes, request.format};

  always_comb begin
    leader_in_window = 1'b0;
    leaders_unique   = 1'b1;
    for (int k = 0; k < WINDOW_ENTRIES; k++) begin
      if (window_valid[k] && window_leader[k] == request.leader && window_key[k] == request_key) begin
        leader_in_window = 1'b1;
      end
      for (int j = k + 1; j < WINDOW_ENTRIES; j++) begin
        if (window_valid[k] && window_valid[j] && window_leader[k] == window_leader[j]) begin
          leaders_unique = 1'b0;
        end
      end
    end
  end

  follower_has_leader :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_ready && row_follower |-> request.leader_valid && leader_in_window);

  leader_stands :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && request.leader_valid |-> leader_in_window && !request.zero && !request.marker);

  leader_not_released_before :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && row_valid && !row_ready && request.leader_valid &&
      release_entry == request.leader |=> !request.leader_valid);

  window_leaders_unique :
  assert property (@(posedge clk) disable iff (!rst_n) leaders_unique);

  select_within_window :
  assert property (@(posedge clk) disable iff (!rst_n) (select_match & ~window_valid) == '0);

  invalidate_drops_leader :
  assert property (@(posedge clk) disable iff (!rst_n) invalidate |-> !request.leader_valid);

  invalidate_clears_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      invalidate |=> window_valid == '0 && select_match == '0 && !select_ahead && !allocate_match);

  // buffer bookkeeping
  buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(buffered) <= INDEX_RECORDS);

  bag_table_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(bags_held) <= BAG_QUEUE_DEPTH);

  bag_table_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      BAG_POINTER_WIDTH'(bag_open - bag_free) <= bags_held &&
      BAG_POINTER_WIDTH'(bag_write - bag_open) <= bags_held);

  discard_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      bags_discarded[0] <= COUNT_WIDTH'(1) && bags_discarded[1] <= COUNT_WIDTH'(1) &&
      bags_discarded[2] <= COUNT_WIDTH'(1) && bags_discarded[3] <= COUNT_WIDTH'(1));

  // a slot leaves with its last record, so it never sits at its bag's stop
  for (genvar i = 0; i < ISSUE_SLOTS; i++) begin : g_slot
    slot_short_of_stop :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_valid[i] && issue_ended[i] |-> issue_pointer[i] != issue_stop[i]);
  end

  // the slot's own end tracking agrees with the last flag of the record it read
  logic read_pending;
  logic read_leave;
  logic read_bank;

  always_ff @(posedge clk) begin
    read_pending <= rst_n && grant_valid && !grant_marker;
    read_leave <= grant_leave;
    read_bank <= grant_bank;
  end

  record_end_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pending |-> (read_bank ? bank_last1 : bank_last0) == read_leave);

  // scatter-add occurrences
  one_row_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(window_row_valid && table_row_valid));

  logic scatter_issuing;

  assign scatter_issuing = (issue_valid & issue_scatter) != '0;

  scatter_slot_alone :
  assert property (@(posedge clk) disable iff (!rst_n) scatter_issuing |-> $onehot(issue_valid));

  // only a dropped position of an adagrad run goes to the table without a read
  occurrence_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      occurrence_valid && !occurrence_aborted && !occurrence_adagrad |-> !occurrence_zero);

  // adagrad runs open without a header, one at a time
  run_without_header :
  assert property (@(posedge clk) disable iff (!rst_n) run_open || run_purge |-> !head_pop);

  run_alone :
  assert property (@(posedge clk) disable iff (!rst_n) run_open |-> issue_valid == '0);

endmodule

bind mk_row_addr mk_row_addr_chk #(
    .COUNT_WIDTH(events.COUNT_WIDTH)
) u_mk_row_addr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .header_valid(bags.header_valid),
    .header_ready(bags.header_ready),
    .header(bags.header),
    .header_scatter(writes_rows(jobs.job[bags.header.slot])),
    .record_valid(bags.record_valid),
    .record_ready(bags.record_ready),
    .record0(bags.record[0]),
    .record1(bags.record[1]),
    .open_valid(open.valid),
    .open_ready(open.ready),
    .open_bag(open.bag),
    .row_valid(row.valid),
    .row_ready(row.ready),
    .request(row.request),
    .row_follower(row.follower),
    .release_valid(row.release_valid),
    .release_entry(row.release_entry),
    .invalidate(cache_control.invalidate),
    .window_valid(u_window.window_valid),
    .window_key(u_window.window_key),
    .window_leader(u_window.window_leader),
    .select_match(u_window.select_match),
    .select_ahead(u_window.select_ahead),
    .allocate_match(u_window.allocate_match),
    .bags_discarded(events.bags_discarded),
    .buffered(buffered),
    .bags_held(bags_held),
    .bag_write(bag_write),
    .bag_open(bag_open),
    .bag_free(bag_free),
    .issue_valid(issue_valid),
    .issue_ended(issue_ended),
    .issue_pointer(issue_pointer),
    .issue_stop(issue_stop),
    .grant_valid(grant_valid),
    .grant_marker(grant_marker),
    .grant_leave(grant_leave),
    .grant_bank(grant_pointer[0]),
    .bank_last0(bank_data[0].last),
    .bank_last1(bank_data[1].last),
    .issue_scatter(issue_scatter),
    .window_row_valid(window_row.valid),
    .table_row_valid(table_row.valid),
    .occurrence_valid(occurrence_valid),
    .occurrence_zero(occurrence.zero),
    .occurrence_aborted(jobs.aborted[occurrence.slot]),
    .occurrence_adagrad(jobs.job[occurrence.slot].adagrad),
    .run_open(run_open),
    .run_purge(run_purge),
    .head_pop(head_pop)
);
