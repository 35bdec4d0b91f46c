module mk_job_engine_completion_chk
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // control manager writes
    input logic awvalid,
    input logic awready,
    input address_t awaddr,
    input logic wvalid,
    input logic wready,
    input logic [CTL_DATA_WIDTH-1:0] wdata,
    input logic bvalid,
    input logic [2:0] writes_outstanding,

    // records and log
    input logic retire_write,
    input logic [32:0] retire_distance,
    input logic [32:0] complete_size,
    input logic ring_log_valid,
    input logic retire_log_valid,
    input logic log_pending_valid
);

  // axi channels
  write_address_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ));

  write_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ));

  write_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> writes_outstanding != '0);

  // ring order
  record_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) retire_write
      |-> retire_distance < complete_size);

  // log
  log_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !(log_pending_valid && ring_log_valid
      && retire_log_valid));

endmodule

bind mk_job_engine_completion mk_job_engine_completion_chk completion_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(completion_write.awvalid),
    .awready(completion_write.awready),
    .awaddr(completion_write.awaddr),
    .wvalid(completion_write.wvalid),
    .wready(completion_write.wready),
    .wdata(completion_write.wdata),
    .bvalid(completion_write.bvalid),
    .writes_outstanding(writes_outstanding),
    .retire_write(retire_write),
    .retire_distance(retire_distance),
    .complete_size(complete_size),
    .ring_log_valid(ring_log_valid),
    .retire_log_valid(retire_log_valid),
    .log_pending_valid(log_pending_valid)
);
