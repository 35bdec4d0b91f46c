module mk_power_ctrl_chk (
    input logic clk,
    input logic rst_n,
    input logic request_sync,
    input logic qacceptn,
    input logic qdeny,
    input logic running,
    input logic quiet
);

  // q-channel protocol
  assert property (@(posedge clk) disable iff (!rst_n) !(!qacceptn && qdeny));

  assert property (@(posedge clk) disable iff (!rst_n) $fell(qacceptn) |-> $past(!request_sync));

  assert property (@(posedge clk) disable iff (!rst_n) $rose(qacceptn) |-> $past(request_sync));

  assert property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) |-> $past(!request_sync));

  assert property (@(posedge clk) disable iff (!rst_n) $fell(qdeny) |-> $past(request_sync));

  // accept only when quiet
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qacceptn) |-> $past(quiet));

  // stopped means no fetch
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
