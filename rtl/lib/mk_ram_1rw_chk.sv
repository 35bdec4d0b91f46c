module mk_ram_1rw_chk #(
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDRESS_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input logic                     clk,
    input logic                     enable,
    input logic [ADDRESS_WIDTH-1:0] address
);

  // The wrapper has no reset. Every check starts one edge late, so that the first edge, which
  // samples the users' state from before their reset, is never checked.
  sequence after_first_edge; 1'b1 ##1 1'b1; endsequence

  address_range :
  assert property (@(posedge clk) after_first_edge |-> !enable || 32'(address) < DEPTH);

endmodule

bind mk_ram_1rw mk_ram_1rw_chk #(
    .DEPTH(DEPTH)
) u_mk_ram_1rw_chk (
    .clk(clk),
    .enable(enable),
    .address(address)
);
