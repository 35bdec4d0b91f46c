module mk_opt_fold_chk
  import mk_pkg::*;
  import mk_fp_pkg::*;
#(
    parameter int TAG_WIDTH = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        valid,
    input logic                        ready,
    input lane_data_t                  sums,
    input group_mask_t                 groups,
    input logic        [TAG_WIDTH-1:0] tag,
    input logic                        result_valid,
    input logic                        quarter_add,
    input logic                        low_half_add,
    input logic                        high_half_add,
    input logic                        whole_add
);

  // a fold waits at most the seven further passes of the fold ahead of it
  localparam int MAX_WAIT = 7;

  // tail adder uses
  logic [3:0] tail_uses;

  assign tail_uses = {quarter_add, low_half_add, high_half_add, whole_add};

  tail_one_use :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tail_uses));

  // offer handshake
  logic [2:0] waited;

  always_ff @(posedge clk) begin
    if (!rst_n || ready) waited <= '0;
    else waited <= waited + 1'b1;
  end

  offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
      sums
  ) && $stable(
      groups
  ) && $stable(
      tag
  ));

  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ready);

  ready_within_a_fold :
  assert property (@(posedge clk) disable iff (!rst_n) !ready |-> waited < 3'(MAX_WAIT));

  // every accepted fold leaves once, at the fixed latency
  logic [FOLD_LATENCY-1:0] accepted;

  always_ff @(posedge clk) begin
    if (!rst_n) accepted <= '0;
    else accepted <= {accepted[FOLD_LATENCY-2:0], valid && ready};
  end

  result_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid == accepted[FOLD_LATENCY-1]);

endmodule

bind mk_opt_fold mk_opt_fold_chk #(
    .TAG_WIDTH(TAG_WIDTH)
) u_mk_opt_fold_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(valid),
    .ready(ready),
    .sums(sums),
    .groups(groups),
    .tag(tag),
    .result_valid(result_valid),
    .quarter_add(quarter_add),
    .low_half_add(low_half_add),
    .high_half_add(high_half_add),
    .whole_add(whole_add)
);
