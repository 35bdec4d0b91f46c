module mk_reduce_cov
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic accept,
    input logic discard,
    input pool_mode_e pool,
    input lane_data_t value,
    input group_mask_t groups,
    input logic [31:0] weight,
    input entry_kind_e kind,
    input logic failed,
    input logic held,
    input logic round_half,
    input logic round_brain,
    input logic scatter_write
);

  logic weighted;
  logic max_step;
  logic [LANES-1:0] lane_nan;
  logic [LANES-1:0] lane_positive_infinity;
  logic [LANES-1:0] lane_negative_infinity;
  logic [LANES-1:0] lane_subnormal;

  assign weighted = accept && !discard && pool == POOL_WEIGHTED_SUM;
  assign max_step = accept && !discard && pool == POOL_MAX;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic live;

    assign live = groups[lane/GROUP_LANES];
    assign lane_nan[lane] = live && value[lane][30:23] == 8'hFF && value[lane][22:0] != '0;
    assign lane_positive_infinity[lane] = live && value[lane] == 32'h7F80_0000;
    assign lane_negative_infinity[lane] = live && value[lane] == 32'hFF80_0000;
    assign lane_subnormal[lane] = live && value[lane][30:23] == 8'h00 && value[lane][22:0] != '0;
  end

  // weights
  c_weight_nan :
  cover property (@(posedge clk) disable iff (!rst_n)
      weighted && weight[30:23] == 8'hFF && weight[22:0] != '0);

  c_weight_positive_infinity :
  cover property (@(posedge clk) disable iff (!rst_n) weighted && weight == 32'h7F80_0000);

  c_weight_negative_infinity :
  cover property (@(posedge clk) disable iff (!rst_n) weighted && weight == 32'hFF80_0000);

  c_weight_subnormal :
  cover property (@(posedge clk) disable iff (!rst_n)
      weighted && weight[30:23] == 8'h00 && weight[22:0] != '0);

  // max pooling
  c_max_nan :
  cover property (@(posedge clk) disable iff (!rst_n) max_step && lane_nan != '0);

  c_max_positive_infinity :
  cover property (@(posedge clk) disable iff (!rst_n) max_step && lane_positive_infinity != '0);

  c_max_negative_infinity :
  cover property (@(posedge clk) disable iff (!rst_n) max_step && lane_negative_infinity != '0);

  c_max_subnormal :
  cover property (@(posedge clk) disable iff (!rst_n) max_step && lane_subnormal != '0);

  // scatter-add
  c_scatter_round_half :
  cover property (@(posedge clk) disable iff (!rst_n) scatter_write && round_half);

  c_scatter_round_brain :
  cover property (@(posedge clk) disable iff (!rst_n) scatter_write && round_brain);

  c_scatter_kept_value :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && !discard && kind == ENTRY_OPEN && failed);

  c_scatter_failed_join :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && !discard && kind == ENTRY_JOIN && failed);

  c_scatter_held_for_drain :
  cover property (@(posedge clk) disable iff (!rst_n) held);

endmodule

bind mk_reduce mk_reduce_cov u_mk_reduce_cov (
    .clk(clk),
    .rst_n(rst_n),
    .accept(step.valid && step.ready),
    .discard(step.discard),
    .pool(jobs.job[step.slot].pool),
    .value(step.value),
    .groups(step.groups),
    .weight(step.weight),
    .kind(step.scatter.kind),
    .failed(occurrence_failed),
    .held(step.valid && step_update && step_hold),
    .round_half(scatter_stage[SCATTER_WRITE_STAGE].round_half),
    .round_brain(scatter_stage[SCATTER_WRITE_STAGE].round_brain),
    .scatter_write(scatter_write)
);
