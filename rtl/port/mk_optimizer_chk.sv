module mk_optimizer_chk
  import mk_pkg::*;
#(
    parameter int unsigned RUNS = 16,
    parameter int unsigned POINTER_WIDTH = 5
) (
    input logic clk,
    input logic rst_n,

    input logic                  intake_valid,
    input logic                  intake_ready,
    input close_request_t        intake_request,
    input logic           [31:0] intake_momentum,

    input logic        step_valid,
    input logic        step_ready,
    input logic        step_square,
    input group_mask_t step_groups,

    input logic                  done_valid,
    input logic                  done_ready,
    input close_request_t        done_request,
    input logic           [31:0] done_momentum,
    input logic                  park_free,

    input logic [POINTER_WIDTH-1:0] intake_pointer,
    input logic [POINTER_WIDTH-1:0] fold_pointer,
    input logic [POINTER_WIDTH-1:0] apply_pointer,
    input logic [POINTER_WIDTH-1:0] done_pointer,
    input logic [              1:0] set_pending,
    input logic                     issued_set,
    input logic                     fold_valid,
    input logic                     fold_set,
    input logic [              1:0] set_unwritten,
    input logic                     apply_load,
    input logic                     apply_scalar_done,
    input logic                     done_written
);

  // Handshakes. A run's skip flag follows an abort while it waits.
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !intake_ready && !step_valid);

  intake_stable :
  assert property (@(posedge clk) disable iff (!rst_n) intake_valid && !intake_ready |=>
      intake_valid && $stable(
      {intake_request, intake_momentum}
  ));

  done_stable :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && !done_ready |=>
      done_valid && $stable(
      {done_request, done_momentum}
  ));

  step_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> step_groups != '0);

  // the run table's phases never pass each other
  logic [POINTER_WIDTH-1:0] held;
  logic [POINTER_WIDTH-1:0] unfolded;
  logic [POINTER_WIDTH-1:0] unapplied;

  assign held = intake_pointer - done_pointer;
  assign unfolded = intake_pointer - fold_pointer;
  assign unapplied = intake_pointer - apply_pointer;

  table_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held) <= RUNS);

  phase_order :
  assert property (@(posedge clk) disable iff (!rst_n) unfolded <= unapplied && unapplied <= held);

  // A square step waits for the last one of its set to be written, and a fold for every square
  // step of its set.
  square_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid && step_ready && step_square |-> !set_pending[issued_set]);

  fold_after_squares :
  assert property (@(posedge clk) disable iff (!rst_n) fold_valid |-> !set_unwritten[fold_set]);

  apply_after_scalar :
  assert property (@(posedge clk) disable iff (!rst_n) apply_load |-> apply_scalar_done);

  drain_after_apply :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> done_written);

  // one parking slot back per run, never ahead of the runs taken in
  logic [31:0] runs_taken;
  logic [31:0] slots_freed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      runs_taken  <= '0;
      slots_freed <= '0;
    end else begin
      runs_taken  <= runs_taken + 32'(intake_valid && intake_ready);
      slots_freed <= slots_freed + 32'(park_free);
    end
  end

  park_free_per_run :
  assert property (@(posedge clk) disable iff (!rst_n) slots_freed <= runs_taken);

endmodule

bind mk_optimizer mk_optimizer_chk #(
    .RUNS(RUNS),
    .POINTER_WIDTH(POINTER_WIDTH)
) u_mk_optimizer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .intake_valid(intake_valid),
    .intake_ready(intake_ready),
    .intake_request(intake_request),
    .intake_momentum(intake_momentum),
    .step_valid(step_valid),
    .step_ready(step_ready),
    .step_square(step_square),
    .step_groups(step_groups),
    .done_valid(done_valid),
    .done_ready(done_ready),
    .done_request(done_request),
    .done_momentum(done_momentum),
    .park_free(park_free),
    .intake_pointer(intake_pointer),
    .fold_pointer(fold_pointer),
    .apply_pointer(apply_pointer),
    .done_pointer(done_pointer),
    .set_pending(set_pending),
    .issued_set(offer_shadow.set),
    .fold_valid(fold_valid),
    .fold_set(fold_set),
    .set_unwritten(set_unwritten),
    .apply_load(load && !candidate_square),
    .apply_scalar_done(scalar_done[apply_run]),
    .done_written(written[done_run])
);
