module mk_index_streamer_probe (
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic [1:0] index_head,
    input logic [1:0] weight_head,
    input logic [1:0] index_pop,
    input logic [8:0] index_credits,
    input logic [8:0] weight_credits,
    input logic [2:0] request_valid,
    input logic [2:0] request_ready,
    input logic arvalid,
    input logic arready,
    input logic rvalid,
    input logic rready,
    input logic [1:0] port0_records,
    input logic port0_ready,
    input logic [1:0] port1_records,
    input logic port1_ready
);

  longint unsigned active;
  longint unsigned popped;
  longint unsigned index_none;
  longint unsigned index_one;
  longint unsigned weight_none;
  longint unsigned weight_one;
  longint unsigned index_credit_sum;
  longint unsigned weight_credit_sum;
  longint unsigned requests[3];
  longint unsigned request_waits[3];
  longint unsigned addresses;
  longint unsigned address_stalls;
  longint unsigned beats;
  longint unsigned sent;
  longint unsigned port_stalls;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 0;
      popped <= 0;
      index_none <= 0;
      index_one <= 0;
      weight_none <= 0;
      weight_one <= 0;
      index_credit_sum <= 0;
      weight_credit_sum <= 0;
      for (int i = 0; i < 3; i++) begin
        requests[i] <= 0;
        request_waits[i] <= 0;
      end
      addresses <= 0;
      address_stalls <= 0;
      beats <= 0;
      sent <= 0;
      port_stalls <= 0;
    end else if (busy) begin
      active <= active + 1;
      popped <= popped + longint'(index_pop);
      if (index_head == 2'd0) index_none <= index_none + 1;
      if (index_head == 2'd1) index_one <= index_one + 1;
      if (weight_head == 2'd0) weight_none <= weight_none + 1;
      if (weight_head == 2'd1) weight_one <= weight_one + 1;
      index_credit_sum  <= index_credit_sum + longint'(index_credits);
      weight_credit_sum <= weight_credit_sum + longint'(weight_credits);
      for (int i = 0; i < 3; i++) begin
        if (request_valid[i] && request_ready[i]) requests[i] <= requests[i] + 1;
        if (request_valid[i] && !request_ready[i]) request_waits[i] <= request_waits[i] + 1;
      end
      if (arvalid && arready) addresses <= addresses + 1;
      if (arvalid && !arready) address_stalls <= address_stalls + 1;
      if (rvalid && rready) beats <= beats + 1;
      sent <= sent + (port0_ready ? longint'($countones(
          port0_records
      )) : 0) + (port1_ready ? longint'($countones(
          port1_records
      )) : 0);
      if (port0_records != '0 && !port0_ready || port1_records != '0 && !port1_ready) begin
        port_stalls <= port_stalls + 1;
      end
    end
  end

  final begin
    if ($test$plusargs("probe") && active != 0) begin
      $display("probe %m: active %0d popped %0d sent %0d port stalls %0d", active, popped, sent,
               port_stalls);
      $display("probe %m: index head none %0d one %0d, weight head none %0d one %0d", index_none,
               index_one, weight_none, weight_one);
      $display("probe %m: mean credits index %0.1f weight %0.1f",
               real'(index_credit_sum) / real'(active), real'(weight_credit_sum) / real'(active));
      $display("probe %m: requests %0d %0d %0d waits %0d %0d %0d ar %0d ar stalls %0d r beats %0d",
               requests[0], requests[1], requests[2], request_waits[0], request_waits[1],
               request_waits[2], addresses, address_stalls, beats);
    end
  end

endmodule

bind mk_index_streamer mk_index_streamer_probe u_mk_index_streamer_probe (
    .clk(clk),
    .rst_n(rst_n),
    .busy(busy),
    .index_head(index_head),
    .weight_head(weight_head),
    .index_pop(index_pop),
    .index_credits(9'(credits[STREAM_INDEX])),
    .weight_credits(9'(weight_credits)),
    .request_valid(request_valid),
    .request_ready(request_ready),
    .arvalid(array_read.arvalid),
    .arready(array_read.arready),
    .rvalid(array_read.rvalid),
    .rready(array_read.rready),
    .port0_records(port0.record_valid),
    .port0_ready(port0.record_ready),
    .port1_records(port1.record_valid),
    .port1_ready(port1.record_ready)
);
