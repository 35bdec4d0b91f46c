module mk_ram_1rw_chk #(
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDRESS_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input logic                     clk,
    input logic                     enable,
    input logic [ADDRESS_WIDTH-1:0] address
);

  // the first edge samples state from before reset
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  address_range :
  assert property (@(posedge clk) disable iff (!armed) enable |-> 32'(address) < DEPTH);

endmodule

bind mk_ram_1rw mk_ram_1rw_chk #(
    .DEPTH(DEPTH)
) u_mk_ram_1rw_chk (
    .clk(clk),
    .enable(enable),
    .address(address)
);
