module mk_power_ctrl_chk (
    input logic clk,
    input logic rst_n,
    input logic request_sync,
    input logic qacceptn,
    input logic qdeny,
    input logic running,
    input logic quiet
);

  // q-channel protocol, with $past only over cycles out of reset
  logic was_running;

  always_ff @(posedge clk) was_running <= rst_n;

  accept_deny_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(!qacceptn && qdeny));

  accept_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      qacceptn
  ) && was_running |-> $past(
      !request_sync
  ));

  accept_released :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      qacceptn
  ) && was_running |-> $past(
      request_sync
  ));

  deny_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      qdeny
  ) && was_running |-> $past(
      !request_sync
  ));

  deny_released :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      qdeny
  ) && was_running |-> $past(
      request_sync
  ));

  // accept only when quiet
  accept_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      qacceptn
  ) && was_running |-> $past(
      quiet
  ));

  // stopped means no fetch
  stopped_not_running :
  assert property (@(posedge clk) disable iff (!rst_n) !qacceptn |-> !running);

endmodule

bind mk_power_ctrl mk_power_ctrl_chk power_ctrl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .request_sync(request_sync),
    .qacceptn(qacceptn),
    .qdeny(qdeny),
    .running(running),
    .quiet(quiet)
);
