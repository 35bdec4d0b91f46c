module mk_ram_1rw_bank_chk #(
    parameter int unsigned BANKS = 1
) (
    input logic             clk,
    input logic             enable,
    input logic [BANKS-1:0] bank_enable
);

  // The wrapper has no reset. Every check starts one edge late, so that the first edge, which
  // samples the users' state from before their reset, is never checked.
  sequence after_first_edge; 1'b1 ##1 1'b1; endsequence

  bank_only_on_access :
  assert property (@(posedge clk) after_first_edge |-> $onehot0(
      bank_enable
  ) && (bank_enable != '0) == enable);

endmodule

// the banks exist only in the macro build
`ifdef MK_ASAP7
bind mk_ram_1rw mk_ram_1rw_bank_chk #(
    .BANKS(BANKS)
) u_mk_ram_1rw_bank_chk (
    .clk(clk),
    .enable(enable),
    .bank_enable(bank_enable)
);
`endif
