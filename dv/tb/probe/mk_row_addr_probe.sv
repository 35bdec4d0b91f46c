module mk_row_addr_probe (
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic grant_valid,
    input logic credit,
    input logic [7:0] issue_valid,
    input logic [7:0] eligible,
    input logic head_valid,
    input logic open_valid,
    input logic open_ready,
    input logic issue_free,
    input logic [1:0] record_valid,
    input logic record_ready,
    input logic header_valid,
    input logic header_ready,
    input logic [9:0] buffered
);

  longint unsigned active;
  longint unsigned granted;
  longint unsigned no_credit;
  longint unsigned nothing_eligible;
  longint unsigned slots_empty;
  longint unsigned slots_sum;
  longint unsigned eligible_sum;
  longint unsigned open_waits;
  longint unsigned slots_full;
  longint unsigned records;
  longint unsigned record_stalls;
  longint unsigned header_stalls;
  longint unsigned buffered_sum;
  longint unsigned buffer_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 0;
      granted <= 0;
      no_credit <= 0;
      nothing_eligible <= 0;
      slots_empty <= 0;
      slots_sum <= 0;
      eligible_sum <= 0;
      open_waits <= 0;
      slots_full <= 0;
      records <= 0;
      record_stalls <= 0;
      header_stalls <= 0;
      buffered_sum <= 0;
      buffer_empty <= 0;
    end else if (busy) begin
      active <= active + 1;
      if (grant_valid) granted <= granted + 1;
      if (eligible != '0 && !credit) no_credit <= no_credit + 1;
      if (eligible == '0 && issue_valid != '0) nothing_eligible <= nothing_eligible + 1;
      if (issue_valid == '0) slots_empty <= slots_empty + 1;
      slots_sum <= slots_sum + longint'($countones(issue_valid));
      eligible_sum <= eligible_sum + longint'($countones(eligible));
      if (open_valid && !open_ready) open_waits <= open_waits + 1;
      if (head_valid && !issue_free) slots_full <= slots_full + 1;
      if (record_ready) records <= records + longint'($countones(record_valid));
      if (record_valid != '0 && !record_ready) record_stalls <= record_stalls + 1;
      if (header_valid && !header_ready) header_stalls <= header_stalls + 1;
      buffered_sum <= buffered_sum + longint'(buffered);
      if (buffered == '0) buffer_empty <= buffer_empty + 1;
    end
  end

  final begin
    if ($test$plusargs("probe") && active != 0) begin
      $display("probe %m: active %0d granted %0d no credit %0d none eligible %0d slots empty %0d",
               active, granted, no_credit, nothing_eligible, slots_empty);
      $display("probe %m: mean slots %0.2f eligible %0.2f, open waits %0d slots full %0d",
               real'(slots_sum) / real'(active), real'(eligible_sum) / real'(active), open_waits,
               slots_full);
      $display(
          "probe %m: records %0d record stalls %0d header stalls %0d mean buffered %0.1f empty %0d",
          records, record_stalls, header_stalls, real'(buffered_sum) / real'(active), buffer_empty);
    end
  end

endmodule

bind mk_row_addr mk_row_addr_probe u_mk_row_addr_probe (
    .clk(clk),
    .rst_n(rst_n),
    .busy(busy),
    .grant_valid(grant_valid),
    .credit(credit),
    .issue_valid(8'(issue_valid)),
    .eligible(8'(eligible)),
    .head_valid(head_valid),
    .open_valid(open.valid),
    .open_ready(open.ready),
    .issue_free(issue_free),
    .record_valid(bags.record_valid),
    .record_ready(bags.record_ready),
    .header_valid(bags.header_valid),
    .header_ready(bags.header_ready),
    .buffered(10'(buffered))
);
