module mk_job_engine_probe
  import mk_pkg::*;
#(
    parameter int unsigned CLOSED_WIDTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [JOB_SLOTS-1:0][CLOSED_WIDTH-1:0] closed,
    input logic abort_eval,
    input seq_t abort_seq,
    input logic [1:0] abort_state,
    input logic [1:0] abort_outcome,
    input seq_t retire_seq,
    input seq_t head_seq,
    input logic [JOB_SLOTS-1:0] slot_commit,
    input logic retire_write
);

  import "DPI-C" function void mk_probe_peak(
    input int unit,
    input int source,
    input int value
  );

  // unit 2 is the job engine, source 0 the bags closed in one cycle
  int peak;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak <= 0;
    end else begin
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        if (int'(closed[slot]) > peak) begin
          peak <= int'(closed[slot]);
          mk_probe_peak(2, 0, int'(closed[slot]));
        end
      end
    end
  end

  // abort decisions, for +probe_abort
  logic trace;

  initial trace = $test$plusargs("probe_abort");

  always_ff @(posedge clk) begin
    if (trace && rst_n && abort_eval) begin
      $display("probe %m: abort of %0d, state %0d outcome %0d retire %0d head %0d commit %b",
               abort_seq, abort_state, abort_outcome, retire_seq, head_seq, slot_commit);
    end
    if (trace && rst_n && retire_write) $display("probe %m: retire %0d", retire_seq);
  end

endmodule

bind mk_job_engine mk_job_engine_probe #(
    .CLOSED_WIDTH(CLOSED_WIDTH)
) u_mk_job_engine_probe (
    .clk(clk),
    .rst_n(rst_n),
    .closed({
      g_slot[3].bags_closed, g_slot[2].bags_closed, g_slot[1].bags_closed, g_slot[0].bags_closed
    }),
    .abort_eval(abort_eval),
    .abort_seq(abort_request.seq),
    .abort_state(abort_state),
    .abort_outcome(abort_outcome),
    .retire_seq(retire_seq),
    .head_seq(head_seq),
    .slot_commit(slot_commit),
    .retire_write(retire_write)
);
