module mk_fifo_chk #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             pop_valid,
    input logic [WIDTH-1:0] pop_data,
    input logic             full
);

  localparam int unsigned POINTER_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);

  // no overflow or underflow
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop);

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> pop_valid);

  // occupancy and contents kept apart from the queue's own pointers
  logic [WIDTH-1:0] shadow[DEPTH];
  logic [POINTER_WIDTH-1:0] shadow_tail;
  logic [POINTER_WIDTH-1:0] shadow_head;
  logic [COUNT_WIDTH-1:0] occupancy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_tail <= '0;
      shadow_head <= '0;
      occupancy   <= '0;
    end else begin
      if (push) begin
        shadow[shadow_tail] <= push_data;
        shadow_tail <= 32'(shadow_tail) == DEPTH - 1 ? '0 : shadow_tail + 1'b1;
      end
      if (pop) shadow_head <= 32'(shadow_head) == DEPTH - 1 ? '0 : shadow_head + 1'b1;
      occupancy <= occupancy + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
    end
  end

  valid_with_entries :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (occupancy != '0));

  full_at_depth :
  assert property (@(posedge clk) disable iff (!rst_n) full == (32'(occupancy) == DEPTH));

  data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> pop_data == shadow[shadow_head]);

endmodule

bind mk_fifo mk_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_mk_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .push_data(push_data),
    .pop(pop),
    .pop_valid(pop_valid),
    .pop_data(pop_data),
    .full(full)
);
