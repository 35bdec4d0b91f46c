module mk_update_table_chk
  import mk_pkg::*;
#(
    parameter  int unsigned DESTINATION_COUNT = DESTINATIONS,
    parameter  int unsigned CLOSING_COUNT     = CLOSING_ROWS,
    parameter  int unsigned COUNT_WIDTH       = 10,
    localparam int unsigned RING_WIDTH        = GRADIENT_WORD_WIDTH + 1
) (
    input logic clk,
    input logic rst_n,
    input logic occurrence_valid,
    input logic occurrence_ready,
    input row_request_t occurrence,
    input address_t occurrence_gradient,
    input logic row_valid,
    input logic row_ready,
    input row_request_t request,
    input dim_t request_dim,
    input logic close_valid,
    input logic close_ready,
    input close_request_t close_request,
    input logic occurrence_done,
    input destination_t done_destination,
    input logic written_valid,
    input closing_t written_closing,
    input logic [DESTINATION_COUNT-1:0] destination_valid,
    input address_t destination_address[DESTINATION_COUNT],
    input logic [COUNT_WIDTH-1:0] destination_count[DESTINATION_COUNT],
    input logic [CLOSING_COUNT-1:0] closing_valid,
    input address_t closing_address[CLOSING_COUNT],
    input logic occurrence_push,
    input logic close_push,
    input logic action_leave,
    input logic [RING_WIDTH-1:0] gradient_bags
);

  // handshakes
  occurrence_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      occurrence_valid && !occurrence_ready |=> occurrence_valid && $stable(
      occurrence
  ) && $stable(
      occurrence_gradient
  ));

  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !occurrence_ready);

  row_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && !row_ready |=> row_valid && $stable(
      request
  ));

  close_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid && !close_ready |=> close_valid && $stable(
      close_request
  ));

  // a row in at most one entry
  for (genvar d = 0; d < DESTINATION_COUNT; d++) begin : g_destination
    for (genvar j = d + 1; j < DESTINATION_COUNT; j++) begin : g_other
      destination_rows_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(destination_valid[d] && destination_valid[j] &&
            destination_address[d] == destination_address[j]));
    end
    for (genvar c = 0; c < CLOSING_COUNT; c++) begin : g_closing
      open_row_not_closing :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(destination_valid[d] && closing_valid[c] &&
            destination_address[d] == closing_address[c]));
    end
  end

  for (genvar c = 0; c < CLOSING_COUNT; c++) begin : g_closing
    for (genvar k = c + 1; k < CLOSING_COUNT; k++) begin : g_other
      closing_rows_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(closing_valid[c] && closing_valid[k] && closing_address[c] == closing_address[k]));
    end
  end

  // a closing row is not read before its written pulse
  logic [CLOSING_COUNT-1:0] request_meets_closing;

  always_comb begin
    for (int c = 0; c < CLOSING_COUNT; c++) begin
      request_meets_closing[c] = closing_valid[c] && closing_address[c] == request.address;
    end
  end

  open_never_reads_closing_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && request.scatter.kind == ENTRY_OPEN |-> request_meets_closing == '0);

  written_only_when_closing :
  assert property (@(posedge clk) disable iff (!rst_n)
      written_valid |-> closing_valid[written_closing]);

  // counts match the occurrences issued and not yet done
  localparam int unsigned TOTAL_WIDTH = COUNT_WIDTH + $clog2(DESTINATION_COUNT);

  logic [TOTAL_WIDTH-1:0] outstanding;
  logic [TOTAL_WIDTH-1:0] count_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + TOTAL_WIDTH'(occurrence_push) - TOTAL_WIDTH'(occurrence_done);
    end
  end

  always_comb begin
    count_sum = '0;
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      count_sum = count_sum + TOTAL_WIDTH'(destination_count[d]);
    end
  end

  counts_match :
  assert property (@(posedge clk) disable iff (!rst_n) count_sum == outstanding);

  done_has_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      occurrence_done |-> destination_count[done_destination] != '0);

  // closes
  close_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> destination_count[close_request.destination] == '0);

  close_holds_action :
  assert property (@(posedge clk) disable iff (!rst_n) close_push |-> !action_leave);

  close_words_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> 32'(close_request.base) + 32'(close_request.words) <= ACC_WORDS);

  // the words of a destination belong to it alone
  logic [4:0] request_words;

  assign request_words = bag_words(request_dim);

  destination_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && request.scatter.kind != ENTRY_GRADIENT |->
      32'(request.bag) == 32'(request.scatter.destination) * 32'(request_words) &&
      (32'(request.scatter.destination) + 1) * 32'(request_words) <= ACC_WORDS);

  gradient_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && request.scatter.kind == ENTRY_GRADIENT |->
      32'(request.bag) + 32'(request_words) <= GRADIENT_WORDS &&
      request.bag == acc_word_t'(request.scatter.gradient));

  gradient_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(gradient_bags) <= GRADIENT_WORDS);

  scatter_requests_uncached :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid |-> !request.cacheable && !request.leader_valid && !request.marker &&
      request.scatter.kind != ENTRY_GATHER);

endmodule

bind mk_update_table mk_update_table_chk #(
    .DESTINATION_COUNT(DESTINATION_COUNT),
    .CLOSING_COUNT(CLOSING_COUNT),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_mk_update_table_chk (
    .clk(clk),
    .rst_n(rst_n),
    .occurrence_valid(occurrence_valid),
    .occurrence_ready(occurrence_ready),
    .occurrence(occurrence),
    .occurrence_gradient(occurrence_gradient),
    .row_valid(row.valid),
    .row_ready(row.ready),
    .request(row.request),
    .request_dim(jobs.job[row.request.slot].table_desc.dim),
    .close_valid(close.valid),
    .close_ready(close.ready),
    .close_request(close.request),
    .occurrence_done(status.occurrence_valid),
    .done_destination(status.occurrence_destination),
    .written_valid(status.written_valid),
    .written_closing(status.written_closing),
    .destination_valid(destination_valid),
    .destination_address(destination_address),
    .destination_count(destination_count),
    .closing_valid(closing_valid),
    .closing_address(closing_address),
    .occurrence_push(touch),
    .close_push(close_push),
    .action_leave(action_leave),
    .gradient_bags(gradient_bags)
);
