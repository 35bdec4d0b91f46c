module mk_rob_cov
  import mk_pkg::*;
#(
    parameter int unsigned READS = READ_IDS * READS_PER_ID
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
    input logic own_aborted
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

endmodule

bind mk_rob mk_rob_cov #(
    .READS(IDS * READS_PER_ID)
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
    .own_aborted(jobs.aborted[entry_slot[head]])
);
