module mk_reduce_probe (
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic step_valid,
    input logic step_ready,
    input logic hazard,
    input logic drain_block,
    input logic drain_read
);

  longint unsigned active;
  longint unsigned steps;
  longint unsigned idle;
  longint unsigned hazards;
  longint unsigned drain_blocks;
  longint unsigned drain_reads;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 0;
      steps <= 0;
      idle <= 0;
      hazards <= 0;
      drain_blocks <= 0;
      drain_reads <= 0;
    end else if (busy || step_valid) begin
      active <= active + 1;
      if (step_valid && step_ready) steps <= steps + 1;
      if (!step_valid) idle <= idle + 1;
      if (step_valid && hazard) hazards <= hazards + 1;
      if (step_valid && !hazard && drain_block) drain_blocks <= drain_blocks + 1;
      if (drain_read) drain_reads <= drain_reads + 1;
    end
  end

  final begin
    if ($test$plusargs("probe") && active != 0) begin
      $display(
          "probe %m: active %0d steps %0d idle %0d hazards %0d drain blocks %0d drain reads %0d",
          active, steps, idle, hazards, drain_blocks, drain_reads);
    end
  end

endmodule

bind mk_reduce mk_reduce_probe u_mk_reduce_probe (
    .clk(clk),
    .rst_n(rst_n),
    .busy(busy),
    .step_valid(step.valid),
    .step_ready(step.ready),
    .hazard(hazard),
    .drain_block(drain_starved && step_reads),
    .drain_read(drain_read)
);
