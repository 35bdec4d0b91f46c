module mk_row_writer_cov
  import mk_pkg::*;
#(
    parameter int unsigned ROWS = 64,
    localparam int unsigned ROW_WIDTH = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,
    input logic [JOB_SLOTS-1:0] active,
    input logic [JOB_SLOTS-1:0] aborted,

    // address side
    input logic header_valid,
    input logic header_dead,
    input logic header_failed,
    input logic header_aborted,
    input logic header_split,
    input logic second_pending,
    input logic aw_free,
    input logic aw_handshake,
    input logic queue_full,
    input logic drop,
    input logic drop_ready,
    input logic issue_first,
    input logic issue_second,

    // data side
    input logic beat_valid,
    input logic addressed,
    input logic word_loaded,
    input logic credit_ok,

    // responses
    input logic allocate,
    input logic [ROW_WIDTH-1:0] allocate_row,
    input logic response_valid,
    input logic response_last,
    input logic [ROW_WIDTH-1:0] response_row,
    input logic [1:0] bresp,
    input logic [ROW_WRITE_IDS-1:0] id_busy
);

  // rows awaiting responses, each with its issue number
  logic [ROWS-1:0] row_live;
  logic [15:0] row_number[ROWS];
  logic [15:0] next_number;
  logic older_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_live <= '0;
      next_number <= '0;
    end else begin
      if (allocate) begin
        row_live[allocate_row] <= 1'b1;
        row_number[allocate_row] <= next_number;
        next_number <= next_number + 16'd1;
      end
      if (response_last) row_live[response_row] <= 1'b0;
    end
  end

  always_comb begin
    older_live = 1'b0;
    for (int row = 0; row < ROWS; row++) begin
      logic [15:0] distance;
      distance = row_number[response_row] - row_number[row];
      if (row_live[row] && distance != '0 && !distance[15]) older_live = 1'b1;
    end
  end

  // aborts of running jobs
  logic [JOB_SLOTS-1:0] aborted_q;
  logic abort_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) aborted_q <= '0;
    else aborted_q <= aborted & active;
  end

  assign abort_taken = (aborted & active & ~aborted_q) != '0;

  // second burst of a row presented and not yet taken
  logic second_presented;

  always_ff @(posedge clk) begin
    if (!rst_n) second_presented <= 1'b0;
    else if (issue_second) second_presented <= 1'b1;
    else if (aw_handshake) second_presented <= 1'b0;
  end

  // rows
  c_row_written_in_two_bursts :
  cover property (@(posedge clk) disable iff (!rst_n) issue_first && header_split);

  c_second_burst_waits :
  cover property (@(posedge clk) disable iff (!rst_n) second_pending && !aw_free);

  c_failed_row_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) drop && header_failed && !header_aborted);

  c_aborted_row_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) drop && header_aborted);

  // abort
  c_abort_with_row_writes_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) abort_taken && id_busy != '0);

  c_abort_between_two_bursts :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_taken && (second_pending || second_presented));

  // queues
  c_row_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_valid && !second_pending && !header_dead && queue_full);

  c_beat_waits_for_address :
  cover property (@(posedge clk) disable iff (!rst_n) beat_valid && !addressed);

  c_beat_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) word_loaded && !credit_ok);

  c_drop_waits_for_response :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_valid && !second_pending && header_dead && !queue_full && !drop_ready);

  // responses
  c_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) response_valid && bresp == AXI_RESP_SLVERR);

  c_write_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) response_valid && bresp == AXI_RESP_DECERR);

  c_write_response_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n) response_last && older_live);

endmodule

bind mk_row_writer mk_row_writer_cov u_mk_row_writer_cov (
    .clk(clk),
    .rst_n(rst_n),
    .active(jobs.active),
    .aborted(jobs.aborted),
    .header_valid(header_valid),
    .header_dead(header_dead),
    .header_failed(header.failed),
    .header_aborted(jobs.aborted[header.slot]),
    .header_split(header_split),
    .second_pending(second_pending),
    .aw_free(aw_free),
    .aw_handshake(axi.awvalid && axi.awready),
    .queue_full(queue_full),
    .drop(drop),
    .drop_ready(drop_ready),
    .issue_first(issue_first),
    .issue_second(issue_second),
    .beat_valid(beat_valid),
    .addressed(addressed != '0),
    .word_loaded(u_pack.word_loaded),
    .credit_ok(u_pack.credit_ok),
    .allocate(issue_first),
    .allocate_row(u_response.allocate_row),
    .response_valid(axi.bvalid && axi.bready),
    .response_last(u_response.response_last),
    .response_row(u_response.response_row),
    .bresp(axi.bresp),
    .id_busy(u_response.id_busy)
);
