module mk_ram_1r1w_chk #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned MASK_WIDTH = 64,
    localparam int unsigned ADDRESS_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input logic                     clk,
    input logic                     read_enable,
    input logic [ADDRESS_WIDTH-1:0] read_address,
    input logic                     write_enable,
    input logic [ADDRESS_WIDTH-1:0] write_address,
    input logic [   MASK_WIDTH-1:0] write_mask
);

  // The wrapper has no reset. Every check starts one edge late, so that the first edge, which
  // samples the users' state from before their reset, is never checked.
  sequence after_first_edge; 1'b1 ##1 1'b1; endsequence

  read_write_collision :
  assert property (@(posedge clk) after_first_edge |->
      !(read_enable && write_enable && read_address == write_address));

  read_address_range :
  assert property (@(posedge clk) after_first_edge |-> !read_enable || 32'(read_address) < DEPTH);

  write_address_range :
  assert property (@(posedge clk) after_first_edge |-> !write_enable || 32'(write_address) < DEPTH);

  // a write that changes no bit is no access, so it must not enable the macros
  write_with_mask :
  assert property (@(posedge clk) after_first_edge |-> !write_enable || write_mask != '0);

endmodule

bind mk_ram_1r1w mk_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .MASK_WIDTH(MASK_WIDTH)
) u_mk_ram_1r1w_chk (
    .clk(clk),
    .read_enable(read_enable),
    .read_address(read_address),
    .write_enable(write_enable),
    .write_address(write_address),
    .write_mask(write_mask)
);
