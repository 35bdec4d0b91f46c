module mk_job_engine_cov
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic abort_eval,
    input logic abort_queue,
    input logic abort_fetched,
    input logic [1:0] abort_state,
    input abort_result_e abort_outcome,
    input logic [HELD_ABORTS-1:0] held_valid,

    input logic [JOB_SLOTS-1:0] slot_active,
    input logic [JOB_SLOTS-1:0] slot_aborted,
    input logic [JOB_SLOTS-1:0] slot_finished,
    input logic [JOB_SLOTS-1:0] slot_room,
    input job_t slot_job[JOB_SLOTS],
    input logic check_result_valid,
    input logic check_scatter,
    input logic scatter_running,
    input logic [INVALID_CAUSES-1:0] check_cause,
    input logic halted,
    input logic read_error,
    input logic response_error
);

  localparam logic [1:0] STATE_RUN = 2'd2;

  // aborts
  c_abort_taken_running :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_eval && !abort_queue && abort_fetched && abort_state == STATE_RUN
      && abort_outcome == ABORT_TAKEN);

  c_abort_ignored_committed :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_eval && !abort_queue && abort_fetched && abort_outcome == ABORT_IGNORED);

  c_abort_held :
  cover property (@(posedge clk) disable iff (!rst_n) abort_eval && abort_outcome == ABORT_HELD);

  c_abort_fifth_rejected :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_eval && held_valid == '1 && abort_outcome == ABORT_REJECTED);

  c_abort_queue_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_eval && abort_queue && slot_active != '0);

  // completion ring
  c_completion_ring_full_four_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      !halted && slot_active == '1 && (slot_finished & ~slot_room) == '1);

  c_completion_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) response_error);

  c_invalid_descriptor :
  cover property (@(posedge clk) disable iff (!rst_n) check_result_valid && check_cause != '0);

  c_descriptor_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) read_error);

  // scatter-add isolation
  c_scatter_waits_for_slots :
  cover property (@(posedge clk) disable iff (!rst_n)
      check_result_valid && check_scatter && check_cause == '0 && slot_active != '0);

  c_job_waits_behind_scatter :
  cover property (@(posedge clk) disable iff (!rst_n)
      check_result_valid && check_cause == '0 && scatter_running);

  c_scatter_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) scatter_running && slot_aborted != '0);

  // output vectors of two running jobs that overlap
  logic [63:0] output_start[JOB_SLOTS];
  logic [63:0] output_end[JOB_SLOTS];
  logic [JOB_SLOTS-1:0] writing;
  logic overlap;

  always_comb begin
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      output_start[slot] = 64'(slot_job[slot].output_base);
      output_end[slot] = output_start[slot]
          + 64'(slot_job[slot].bags - 1) * 64'(slot_job[slot].output_stride)
          + 64'(slot_job[slot].table_desc.dim)
          * (slot_job[slot].output_format == OUTPUT_FP32 ? 64'd4 : 64'd2);
      writing[slot] = slot_active[slot] && !slot_aborted[slot] && slot_job[slot].bags != '0;
    end
    overlap = 1'b0;
    for (int first = 0; first < JOB_SLOTS; first++) begin
      for (int second = first + 1; second < JOB_SLOTS; second++) begin
        if (writing[first] && writing[second] && output_start[first] < output_end[second]
            && output_start[second] < output_end[first]) begin
          overlap = 1'b1;
        end
      end
    end
  end

  c_overlapping_outputs :
  cover property (@(posedge clk) disable iff (!rst_n) overlap);

endmodule

bind mk_job_engine mk_job_engine_cov u_mk_job_engine_cov (
    .clk(clk),
    .rst_n(rst_n),
    .abort_eval(abort_eval),
    .abort_queue(abort_request.queue),
    .abort_fetched(abort_fetched),
    .abort_state(abort_state),
    .abort_outcome(abort_outcome),
    .held_valid(held_valid),
    .slot_active(slot_active),
    .slot_aborted(slot_aborted),
    .slot_finished(slot_finished),
    .slot_room(slot_room),
    .slot_job(slot_job),
    .check_result_valid(check_result_valid),
    .check_scatter(check_job.scatter),
    .scatter_running(scatter_running),
    .check_cause(check_cause),
    .halted(halted),
    .read_error(read_error),
    .response_error(completion.response_error)
);
