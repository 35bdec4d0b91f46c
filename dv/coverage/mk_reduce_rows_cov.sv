module mk_reduce_rows_cov
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic close_valid,
    input logic queue_full,
    input logic [3:0] queue_count,
    input logic pop,
    input logic head_failed,
    input logic head_updated,
    input logic header_valid,
    input logic header_ready
);

  // close queue
  c_close_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) close_valid && queue_full);

  c_close_queue_four_rows :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count >= 4'd4);

  // drains
  c_failed_row_drained :
  cover property (@(posedge clk) disable iff (!rst_n) pop && head_failed);

  c_row_without_update_drained :
  cover property (@(posedge clk) disable iff (!rst_n) pop && !head_failed && !head_updated);

  c_drain_waits_for_writer :
  cover property (@(posedge clk) disable iff (!rst_n) header_valid && !header_ready);

endmodule

bind mk_reduce_rows mk_reduce_rows_cov u_mk_reduce_rows_cov (
    .clk(clk),
    .rst_n(rst_n),
    .close_valid(close.valid),
    .queue_full(queue_full),
    .queue_count(4'(u_queue.count)),
    .pop(pop),
    .head_failed(failed[queue_head.destination]),
    .head_updated(updated[queue_head.destination]),
    .header_valid(header_valid_q),
    .header_ready(header_ready)
);
