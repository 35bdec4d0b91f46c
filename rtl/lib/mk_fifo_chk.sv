module mk_fifo_chk (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic pop_valid,
    input logic full
);

  // no overflow or underflow
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop);

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> pop_valid);

  assert property (@(posedge clk) disable iff (!rst_n) full |-> pop_valid);

endmodule

bind mk_fifo mk_fifo_chk u_mk_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .pop(pop),
    .pop_valid(pop_valid),
    .full(full)
);
