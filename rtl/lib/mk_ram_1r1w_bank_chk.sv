module mk_ram_1r1w_bank_chk #(
    parameter int unsigned BANKS = 1
) (
    input logic             clk,
    input logic             read_enable,
    input logic             write_enable,
    input logic [BANKS-1:0] bank_read,
    input logic [BANKS-1:0] bank_write
);

  // The wrapper has no reset. Every check starts one edge late, so that the first edge, which
  // samples the users' state from before their reset, is never checked.
  sequence after_first_edge; 1'b1 ##1 1'b1; endsequence

  bank_read_only_on_access :
  assert property (@(posedge clk) after_first_edge |-> $onehot0(
      bank_read
  ) && (bank_read != '0) == read_enable);

  bank_write_only_on_access :
  assert property (@(posedge clk) after_first_edge |-> $onehot0(
      bank_write
  ) && (bank_write != '0) == write_enable);

endmodule

// the banks exist only in the macro build
`ifdef MK_ASAP7
bind mk_ram_1r1w mk_ram_1r1w_bank_chk #(
    .BANKS(BANKS)
) u_mk_ram_1r1w_bank_chk (
    .clk(clk),
    .read_enable(read_enable),
    .write_enable(write_enable),
    .bank_read(bank_read),
    .bank_write(bank_write)
);
`endif
