module mk_rob_cov
  import mk_pkg::*;
#(
    parameter int unsigned READS = READ_IDS * READS_PER_ID,
    parameter int unsigned ENTRIES = ROB_ENTRIES,
    localparam int unsigned ENTRY_WIDTH = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    input logic arvalid,
    input logic arready,
    input logic rvalid,
    input logic rready,
    input logic rlast,
    input logic [1:0] rresp,
    input logic [JOB_SLOTS-1:0] active,
    input logic [JOB_SLOTS-1:0] aborted,

    input logic allocate,
    input logic follower,
    input logic release_row,
    input logic release_follower,
    input logic leader_failed,
    input logic leader_aborted,
    input logic own_aborted,

    input logic [ENTRY_WIDTH-1:0] allocate_entry,
    input entry_kind_e allocate_kind,
    input logic r_push,
    input logic r_write,
    input logic r_read,
    input logic beat_write,
    input logic [ENTRY_WIDTH-1:0] beat_entry,
    input logic beat_error
);

  logic [15:0] bursts;
  logic [JOB_SLOTS-1:0] aborted_q;
  logic [2:0] running_jobs;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts <= '0;
      aborted_q <= '0;
    end else begin
      bursts <= bursts + 16'(arvalid && arready) - 16'(rvalid && rready && rlast);
      aborted_q <= aborted & active;
    end
  end

  always_comb begin
    running_jobs = '0;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      running_jobs = running_jobs + 3'(active[slot] && !aborted[slot]);
    end
  end

  // response and entry kind of each beat written to the beat buffer
  logic [1:0] r_resp[2];
  entry_kind_e entry_kind[ENTRIES];
  logic [1:0] beat_resp;
  entry_kind_e beat_kind;

  always_ff @(posedge clk) begin
    if (r_push) r_resp[r_write] <= rresp;
    if (allocate) entry_kind[allocate_entry] <= allocate_kind;
  end

  assign beat_resp = r_resp[r_read];
  assign beat_kind = entry_kind[beat_entry];

  // row errors while another job runs
  c_row_slverr_other_job_running :
  cover property (@(posedge clk) disable iff (!rst_n)
      rvalid && rready && rresp == AXI_RESP_SLVERR && running_jobs >= 3'd2);

  c_row_decerr_other_job_running :
  cover property (@(posedge clk) disable iff (!rst_n)
      rvalid && rready && rresp == AXI_RESP_DECERR && running_jobs >= 3'd2);

  // reads in flight
  c_reads_in_flight_250 :
  cover property (@(posedge clk) disable iff (!rst_n) bursts >= 16'd250);

  c_abort_with_256_reads_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      bursts == 16'(READS) && (aborted & active & ~aborted_q) != '0);

  // coalescing
  c_row_coalesced :
  cover property (@(posedge clk) disable iff (!rst_n) allocate && follower);

  c_follower_of_failed_leader :
  cover property (@(posedge clk) disable iff (!rst_n)
      release_row && release_follower && leader_failed);

  c_follower_of_aborted_leader :
  cover property (@(posedge clk) disable iff (!rst_n)
      release_row && release_follower && leader_aborted && !own_aborted);

  // scatter-add read errors
  c_scatter_row_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_write && beat_error && beat_kind == ENTRY_OPEN && beat_resp == AXI_RESP_SLVERR);

  c_scatter_row_read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_write && beat_error && beat_kind == ENTRY_OPEN && beat_resp == AXI_RESP_DECERR);

  c_scatter_gradient_read_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_write && beat_error && beat_kind == ENTRY_GRADIENT);

endmodule

bind mk_rob mk_rob_cov #(
    .READS  (IDS * READS_PER_ID),
    .ENTRIES(ENTRIES)
) u_mk_rob_cov (
    .clk(clk),
    .rst_n(rst_n),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .rvalid(axi.rvalid),
    .rready(axi.rready),
    .rlast(axi.rlast),
    .rresp(axi.rresp),
    .active(jobs.active),
    .aborted(jobs.aborted),
    .allocate(accept),
    .follower(follower),
    .release_row(issue && row_start),
    .release_follower(is_follower[head]),
    .leader_failed(failed[head_source]),
    .leader_aborted(jobs.aborted[entry_slot[leader_of[head]]]),
    .own_aborted(jobs.aborted[entry_slot[head]]),
    .allocate_entry(alloc_entry),
    .allocate_kind(request.scatter.kind),
    .r_push(u_tracker.r_push),
    .r_write(u_tracker.r_write),
    .r_read(u_tracker.r_read),
    .beat_write(read_write),
    .beat_entry(write_entry),
    .beat_error(write_error)
);
