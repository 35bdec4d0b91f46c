module mk_job_engine_chk
  import mk_pkg::*;
#(
    parameter int unsigned COUNT_WIDTH   = 3,
    parameter int unsigned CLOSED_WIDTH  = 4,
    parameter int unsigned FLAGGED_WIDTH = 4
) (
    input logic clk,
    input logic rst_n,

    // control manager
    input logic arvalid,
    input logic arready,
    input address_t araddr,
    input logic rvalid,
    input logic rready,
    input logic [1:0] reads_outstanding,

    // slots
    input logic start_valid,
    input logic start_ready,
    input slot_t start_slot,
    input logic [JOB_SLOTS-1:0] active,
    input logic [JOB_SLOTS-1:0] aborted,
    input job_t slot_job[JOB_SLOTS],
    input logic [JOB_SLOTS-1:0] slot_load,
    input logic cache_invalidate,

    // job events
    input logic [JOB_SLOTS-1:0][COUNT_WIDTH-1:0] streamer_sent,
    input logic [JOB_SLOTS-1:0][COUNT_WIDTH-1:0] streamer_flagged,
    input logic [JOB_SLOTS-1:0][COUNT_WIDTH-1:0] port0_discarded,
    input logic [JOB_SLOTS-1:0][COUNT_WIDTH-1:0] port0_flagged,
    input logic [JOB_SLOTS-1:0][COUNT_WIDTH-1:0] port1_discarded,
    input logic [JOB_SLOTS-1:0][COUNT_WIDTH-1:0] port1_flagged,
    input logic [JOB_SLOTS-1:0][COUNT_WIDTH-1:0] writer_discarded,
    input logic [JOB_SLOTS-1:0][COUNT_WIDTH-1:0] writer_written,

    // aborts and records
    input logic abort_valid,
    input logic abort_ready,
    input logic [HELD_ABORTS-1:0] held_valid,
    input seq_t held_seq[HELD_ABORTS],
    input seq_t retire_seq,
    input seq_t check_seq,
    input seq_t head_seq,
    input seq_t fetch_seq,

    // rings
    input logic ring_enable,
    input logic enable_q,
    input logic ring_busy,
    input address_t submit_base,
    input logic [4:0] submit_log2_size,
    input seq_t submit_tail,
    input logic [4:0] complete_log2_size,
    input seq_t complete_head,
    input seq_t complete_tail
);

  // axi channels
  read_address_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ));

  read_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rready
      |-> reads_outstanding != '0);

  reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reads_outstanding <= 2'd2);

  // job start
  start_stable :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && !start_ready |=> start_valid
      && $stable(
      start_slot
  ));

  invalidate_only_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) cache_invalidate |-> $past(slot_load) != '0);

  start_of_active_slot :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> active[start_slot]);

  for (genvar slot = 0; slot < JOB_SLOTS; slot++) begin : g_slot
    // compared with a registered copy because $stable misjudges this wide struct in Verilator
    job_t job;
    job_t job_before;
    logic active_before;

    assign job = slot_job[slot];

    always_ff @(posedge clk) begin
      job_before <= job;
      active_before <= active[slot];
    end

    aborted_only_active :
    assert property (@(posedge clk) disable iff (!rst_n) aborted[slot] |-> active[slot]);

    aborted_until_free :
    assert property (@(posedge clk) disable iff (!rst_n) aborted[slot] |=> aborted[slot]
        || !active[slot]);

    job_stable :
    assert property (@(posedge clk) disable iff (!rst_n) active[slot] && active_before
        |-> job == job_before);

    writer_alone :
    assert property (@(posedge clk) disable iff (!rst_n) active[slot] && writes_rows(
        job
    ) |-> active == JOB_SLOTS'(1 << slot));

    writer_start_invalidates :
    assert property (@(posedge clk) disable iff (!rst_n) slot_load[slot] |=> cache_invalidate
        == writes_rows(
        job
    ));

    one_operation :
    assert property (@(posedge clk) disable iff (!rst_n) active[slot]
        |-> !(job.scatter && job.adagrad));

    adagrad_has_positions :
    assert property (@(posedge clk) disable iff (!rst_n) active[slot] && job.adagrad
        |-> job.positions != '0);

    gather_has_bags :
    assert property (@(posedge clk) disable iff (!rst_n) active[slot] && !job.adagrad
        |-> job.bags != '0);

    for (genvar other = slot + 1; other < JOB_SLOTS; other++) begin : g_other
      distinct_jobs :
      assert property (@(posedge clk) disable iff (!rst_n) active[slot] && active[other]
          |-> slot_job[slot].seq != slot_job[other].seq);
    end
  end

  // per-slot event sums fit the slot's adders, and no slot closes more bags than it was sent
  localparam int unsigned SUM_WIDTH = COUNT_WIDTH + 3;
  localparam int unsigned OPEN_WIDTH = BAG_NUMBER_WIDTH + 1;

  for (genvar slot = 0; slot < JOB_SLOTS; slot++) begin : g_events
    logic [ SUM_WIDTH-1:0] closed;
    logic [ SUM_WIDTH-1:0] flagged;
    logic [OPEN_WIDTH-1:0] open_bags;

    assign closed = SUM_WIDTH'(port0_discarded[slot]) + SUM_WIDTH'(port1_discarded[slot]) +
        SUM_WIDTH'(writer_discarded[slot]) + SUM_WIDTH'(writer_written[slot]);
    assign flagged = SUM_WIDTH'(streamer_flagged[slot]) + SUM_WIDTH'(port0_flagged[slot]) +
        SUM_WIDTH'(port1_flagged[slot]);

    always_ff @(posedge clk) begin
      if (!rst_n || slot_load[slot]) begin
        open_bags <= '0;
      end else begin
        open_bags <= open_bags + OPEN_WIDTH'(streamer_sent[slot]) - OPEN_WIDTH'(closed);
      end
    end

    closed_count_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) closed < SUM_WIDTH'(1 << CLOSED_WIDTH));

    flagged_count_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) flagged < SUM_WIDTH'(1 << FLAGGED_WIDTH));

    // the ports of an aborted scatter-add job may discard bags that were never counted as sent
    bags_closed_once :
    assert property (@(posedge clk) disable iff (!rst_n) !slot_load[slot] && !slot_job[slot].scatter
        |-> open_bags + OPEN_WIDTH'(streamer_sent[slot]) >= OPEN_WIDTH'(closed));

    adagrad_sends_no_bags :
    assert property (@(posedge clk) disable iff (!rst_n) slot_job[slot].adagrad && active[slot]
        |-> streamer_sent[slot] == '0 && writer_written[slot] == '0);
  end

  // aborts
  abort_answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n) abort_ready |-> abort_valid);

  for (genvar held = 0; held < HELD_ABORTS; held++) begin : g_held
    for (genvar other = held + 1; other < HELD_ABORTS; other++) begin : g_other
      held_distinct :
      assert property (@(posedge clk) disable iff (!rst_n) held_valid[held] && held_valid[other]
          |-> held_seq[held] != held_seq[other]);
    end
  end

  // ring order
  pointers_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) check_seq - retire_seq
      <= fetch_seq - retire_seq && head_seq - retire_seq <= fetch_seq - retire_seq
      && fetch_seq - retire_seq <= 32'd8);

  // ring counts
  logic ring_settled;
  seq_t reads_requested;
  seq_t posted_count;
  logic [32:0] submit_size;
  logic [15:0] submit_mask;
  logic [32:0] complete_size;

  assign ring_settled = ring_enable && enable_q;
  assign reads_requested = fetch_seq - head_seq;
  assign posted_count = submit_tail - head_seq;
  assign submit_size = 33'(1) << submit_log2_size;
  assign submit_mask = 16'(submit_size - 33'd1);
  assign complete_size = 33'(1) << complete_log2_size;

  // the ring counts restart from zero, so nothing may be in flight across the rise
  ring_enabled_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ring_enable && !enable_q |-> !ring_busy);

  // submission ring
  reads_counted :
  assert property (@(posedge clk) disable iff (!rst_n) reads_requested == 32'(reads_outstanding));

  reads_posted :
  assert property (@(posedge clk) disable iff (!rst_n) reads_requested <= posted_count);

  head_behind_tail :
  assert property (@(posedge clk) disable iff (!rst_n) ring_settled
      |-> {1'b0, posted_count} <= submit_size);

  read_address_of_count :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> araddr == submit_base
      + address_t'({(fetch_seq[15:0] - 16'd1) & submit_mask, 6'b0}));

  // completion ring
  completion_ring_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) ring_settled
      |-> {1'b0, complete_tail - complete_head} <= complete_size);

endmodule

bind mk_job_engine mk_job_engine_chk #(
    .COUNT_WIDTH  (EVENT_COUNT_WIDTH),
    .CLOSED_WIDTH (CLOSED_WIDTH),
    .FLAGGED_WIDTH(FLAGGED_WIDTH)
) job_engine_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arvalid(descriptor_read.arvalid),
    .arready(descriptor_read.arready),
    .araddr(descriptor_read.araddr),
    .rvalid(descriptor_read.rvalid),
    .rready(descriptor_read.rready),
    .reads_outstanding(reads_outstanding),
    .start_valid(jobs.start_valid),
    .start_ready(jobs.start_ready),
    .start_slot(jobs.start_slot),
    .active(jobs.active),
    .aborted(jobs.aborted),
    .slot_job(slot_job),
    .slot_load(slot_load),
    .cache_invalidate(cache_invalidate),
    .streamer_sent(events_streamer.bags_sent),
    .streamer_flagged(events_streamer.rows_flagged),
    .port0_discarded(events_port0.bags_discarded),
    .port0_flagged(events_port0.rows_flagged),
    .port1_discarded(events_port1.bags_discarded),
    .port1_flagged(events_port1.rows_flagged),
    .writer_discarded(events_writer.bags_discarded),
    .writer_written(events_writer.bags_written),
    .abort_valid(abort_request.valid),
    .abort_ready(abort_request.ready),
    .held_valid(held_valid),
    .held_seq(held_seq),
    .retire_seq(retire_seq),
    .check_seq(check_seq),
    .head_seq(head_seq),
    .fetch_seq(fetch_seq),
    .ring_enable(ring.enable),
    .enable_q(enable_q),
    .ring_busy(ring.busy),
    .submit_base(ring.submit_base),
    .submit_log2_size(ring.submit_log2_size),
    .submit_tail(ring.submit_tail),
    .complete_log2_size(ring.complete_log2_size),
    .complete_head(ring.complete_head),
    .complete_tail(complete_tail)
);
