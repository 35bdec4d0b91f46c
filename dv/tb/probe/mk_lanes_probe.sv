module mk_lanes_probe
  import mk_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          step_valid,
    input logic                          step_ready,
    input group_mask_t                   step_groups,
    input logic        [LANE_GROUPS-1:0] fma_clk,
    input logic        [LANE_GROUPS-1:0] float_clk,
    input logic        [LANE_GROUPS-1:0] dequant_clk
);

  localparam int unsigned FMA_STAGES = mk_fp_pkg::FMA_LATENCY;

  typedef enum int {
    LANE_FMA_EDGE = 0,
    LANE_FMA_IDLE_EDGE = 1,
    LANE_FLOAT_EDGE = 2,
    LANE_DEQUANT_EDGE = 3,
    LANE_STEP = 4
  } lane_event_e;

  import "DPI-C" function void mk_probe_lane(
    input int port,
    input int group,
    input int lane_event
  );

  // reported only when a test asks, so other tests pay nothing
  bit enabled;

  initial enabled = $test$plusargs("lane_probe");

  // Cycles left in which a group's fma lanes have a step of their own. An edge of the lane clock
  // with none left is a group clocked without work.
  logic [LANE_GROUPS-1:0][$clog2(FMA_STAGES+2)-1:0] work_left;
  logic accept;

  assign accept = step_valid && step_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      work_left <= '0;
    end else begin
      for (int group = 0; group < LANE_GROUPS; group++) begin
        if (accept && step_groups[group]) begin
          work_left[group] <= ($clog2(FMA_STAGES + 2))'(FMA_STAGES + 1);
        end else if (work_left[group] != '0) begin
          work_left[group] <= work_left[group] - 1'b1;
        end
        if (enabled && accept && step_groups[group]) mk_probe_lane(PORT_INDEX, group, LANE_STEP);
      end
    end
  end

  for (genvar group = 0; group < LANE_GROUPS; group++) begin : g_group
    always @(posedge fma_clk[group]) begin
      if (enabled && rst_n) begin
        mk_probe_lane(PORT_INDEX, group, LANE_FMA_EDGE);
        if (work_left[group] == '0 && !(accept && step_groups[group])) begin
          mk_probe_lane(PORT_INDEX, group, LANE_FMA_IDLE_EDGE);
        end
      end
    end

    always @(posedge float_clk[group]) begin
      if (enabled && rst_n) mk_probe_lane(PORT_INDEX, group, LANE_FLOAT_EDGE);
    end

    always @(posedge dequant_clk[group]) begin
      if (enabled && rst_n) mk_probe_lane(PORT_INDEX, group, LANE_DEQUANT_EDGE);
    end
  end

endmodule

bind mk_port mk_lanes_probe #(
    .PORT_INDEX(PORT_INDEX)
) u_mk_lanes_probe (
    .clk(clk),
    .rst_n(rst_n),
    .step_valid(steps.valid),
    .step_ready(steps.ready),
    .step_groups(steps.groups),
    .fma_clk({
      u_reduce.g_group[7].u_group.lane_clk,
      u_reduce.g_group[6].u_group.lane_clk,
      u_reduce.g_group[5].u_group.lane_clk,
      u_reduce.g_group[4].u_group.lane_clk,
      u_reduce.g_group[3].u_group.lane_clk,
      u_reduce.g_group[2].u_group.lane_clk,
      u_reduce.g_group[1].u_group.lane_clk,
      u_reduce.g_group[0].u_group.lane_clk
    }),
    .float_clk({
      u_unpack.g_group[7].float_clk,
      u_unpack.g_group[6].float_clk,
      u_unpack.g_group[5].float_clk,
      u_unpack.g_group[4].float_clk,
      u_unpack.g_group[3].float_clk,
      u_unpack.g_group[2].float_clk,
      u_unpack.g_group[1].float_clk,
      u_unpack.g_group[0].float_clk
    }),
    .dequant_clk({
      u_unpack.g_group[7].dequant_clk,
      u_unpack.g_group[6].dequant_clk,
      u_unpack.g_group[5].dequant_clk,
      u_unpack.g_group[4].dequant_clk,
      u_unpack.g_group[3].dequant_clk,
      u_unpack.g_group[2].dequant_clk,
      u_unpack.g_group[1].dequant_clk,
      u_unpack.g_group[0].dequant_clk
    })
);
