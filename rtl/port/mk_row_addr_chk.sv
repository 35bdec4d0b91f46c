module mk_row_addr_chk
  import mk_pkg::*;
#(
    localparam int unsigned RECORD_POINTER_WIDTH = $clog2(INDEX_RECORDS) + 1,
    localparam int unsigned BAG_POINTER_WIDTH = $clog2(BAG_QUEUE_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic header_valid,
    input logic header_ready,
    input bag_header_t header,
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
    input logic [JOB_SLOTS-1:0][1:0] bags_discarded,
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
    input logic bank_last1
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
      open_valid |-> open_bag.words <= 5'(MAX_BAG_WORDS) && (open_bag.words == 0) == (open_bag.count == 0));

  row_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && !row_ready |=> row_valid && $stable(
      request
  ));

  marker_ends_bag :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && request.marker |-> request.last_row && !request.zero);

  no_leader :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> !request.leader_valid);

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
      bags_discarded[0] != 2'd3 && bags_discarded[1] != 2'd3 &&
      bags_discarded[2] != 2'd3 && bags_discarded[3] != 2'd3);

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

endmodule

bind mk_row_addr mk_row_addr_chk u_mk_row_addr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .header_valid(bags.header_valid),
    .header_ready(bags.header_ready),
    .header(bags.header),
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
    .bank_last1(bank_data[1].last)
);
