module mk_index_streamer_queue_chk #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned FIFO_DEPTH = 16,
    parameter bit WIDE = 1'b0,
    localparam int unsigned ADDRESS_WIDTH = $clog2(DEPTH),
    localparam int unsigned CREDIT_WIDTH = $clog2(DEPTH + 1),
    localparam int unsigned FIFO_POINTER_WIDTH = $clog2(FIFO_DEPTH)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [    CREDIT_WIDTH-1:0] credits,
    input logic                        reserve_valid,
    input logic [                 4:0] reserve_beats,
    input logic                        release_valid,
    input logic                        write_valid,
    input logic [                 2:0] write_first,
    input logic [                 3:0] write_end,
    input logic                        write_wide,
    input logic [     ADDRESS_WIDTH:0] ram_count,
    input logic                        read_issue,
    input logic [FIFO_POINTER_WIDTH:0] fifo_count,
    input logic [                 3:0] write_count,
    input logic [                 1:0] total_pop,
    input logic [                 1:0] pop,
    input logic [                 1:0] head_count
);

  // space accounting
  credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credits) + 32'(ram_count) <= DEPTH);

  reserve_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_valid |-> reserve_beats != '0 && 32'(reserve_beats) <= 32'(credits));

  release_of_reserved_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> 32'(credits) + 32'(ram_count) < DEPTH);

  store_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> 32'(ram_count) < DEPTH);

  write_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> {1'b0, write_first} < write_end &&
      write_end <= (WIDE && write_wide ? 4'd4 : 4'd8));

  read_of_stored_beat :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> ram_count != '0);

  // entry fifo
  fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(fifo_count) + 32'(write_count) <= FIFO_DEPTH + 32'(total_pop));

  fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(total_pop) <= 32'(fifo_count));

  pop_of_offered_entries :
  assert property (@(posedge clk) disable iff (!rst_n) pop <= head_count);

endmodule

bind mk_index_streamer_queue mk_index_streamer_queue_chk #(
    .DEPTH(DEPTH),
    .FIFO_DEPTH(FIFO_DEPTH),
    .WIDE(WIDE)
) u_mk_index_streamer_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .credits(credits),
    .reserve_valid(reserve_valid),
    .reserve_beats(reserve_beats),
    .release_valid(release_valid),
    .write_valid(write_valid),
    .write_first(write_first),
    .write_end(write_end),
    .write_wide(write_wide),
    .ram_count(ram_count),
    .read_issue(read_issue),
    .fifo_count(fifo_count),
    .write_count(write_count),
    .total_pop(total_pop),
    .pop(pop),
    .head_count(head_count)
);
