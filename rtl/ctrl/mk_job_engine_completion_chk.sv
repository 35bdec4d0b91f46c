module mk_job_engine_completion_chk
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // control manager writes
    input logic awvalid,
    input logic awready,
    input address_t awaddr,
    input logic wvalid,
    input logic wready,
    input logic [CTL_DATA_WIDTH-1:0] wdata,
    input logic bvalid,
    input logic bready,
    input logic error_response,
    input logic [2:0] writes_outstanding,

    // records and log
    input logic retire_write,
    input seq_t retire_seq,
    input logic [32:0] retire_distance,
    input logic [32:0] complete_size,
    input seq_t complete_head,
    input seq_t complete_tail,
    input logic enable_rise,
    input logic ring_log_valid,
    input logic retire_log_valid,
    input logic log_pending_valid
);

  // axi channels
  write_address_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ));

  write_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ));

  write_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> writes_outstanding != '0);

  // ring order
  record_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) retire_write
      |-> retire_distance < complete_size);

  // records issued and not yet answered, oldest at answer_pointer
  localparam int unsigned RECORDS = 4;

  seq_t issued_seq[RECORDS];
  logic [1:0] issue_pointer;
  logic [1:0] answer_pointer;
  logic [2:0] issued_count;
  logic answered;

  assign answered = bvalid && bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_pointer  <= '0;
      answer_pointer <= '0;
      issued_count   <= '0;
    end else begin
      if (retire_write) issue_pointer <= issue_pointer + 1'b1;
      if (answered) answer_pointer <= answer_pointer + 1'b1;
      issued_count <= issued_count + 3'(retire_write) - 3'(answered);
    end
  end

  always_ff @(posedge clk) begin
    if (retire_write) issued_seq[issue_pointer] <= retire_seq;
  end

  // CQ_HEAD only moves forward, and a record keeps the room it was issued with until its response
  for (genvar record = 0; record < RECORDS; record++) begin : g_record
    logic issued;

    assign issued = 3'(2'(record) - answer_pointer) < issued_count;

    issued_record_has_room :
    assert property (@(posedge clk) disable iff (!rst_n) issued
        |-> {1'b0, issued_seq[record] - complete_head} < complete_size);
  end

  // CQ_TAIL moves only on the clean response of the record it counts
  logic tail_answered;

  assign tail_answered = answered && !error_response && issued_count != '0
      && issued_seq[answer_pointer] == complete_tail;

  tail_counts_its_record :
  assert property (@(posedge clk) disable iff (!rst_n) tail_answered |=> complete_tail == $past(
      complete_tail
  ) + 1'b1);

  tail_held_otherwise :
  assert property (@(posedge clk) disable iff (!rst_n) !tail_answered && !enable_rise |=> $stable(
      complete_tail
  ));

  // log
  log_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !(log_pending_valid && ring_log_valid
      && retire_log_valid));

endmodule

bind mk_job_engine_completion mk_job_engine_completion_chk completion_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(completion_write.awvalid),
    .awready(completion_write.awready),
    .awaddr(completion_write.awaddr),
    .wvalid(completion_write.wvalid),
    .wready(completion_write.wready),
    .wdata(completion_write.wdata),
    .bvalid(completion_write.bvalid),
    .bready(completion_write.bready),
    .error_response(completion_write.bresp[1]),
    .writes_outstanding(writes_outstanding),
    .retire_write(retire_write),
    .retire_seq(retire_seq),
    .retire_distance(retire_distance),
    .complete_size(complete_size),
    .complete_head(complete_head),
    .complete_tail(complete_tail),
    .enable_rise(enable_rise),
    .ring_log_valid(ring_log_valid),
    .retire_log_valid(retire_log_valid),
    .log_pending_valid(log_pending_valid)
);
