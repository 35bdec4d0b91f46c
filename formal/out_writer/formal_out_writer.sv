module formal_out_writer (
    input logic clk,
    input logic rst_n,
    input logic drain0_bag_valid,
    input mk_pkg::drain_bag_t drain0_bag,
    input logic drain0_word_valid,
    input mk_pkg::lane_data_t drain0_word,
    input logic drain0_word_last,
    input logic drain1_bag_valid,
    input mk_pkg::drain_bag_t drain1_bag,
    input logic drain1_word_valid,
    input mk_pkg::lane_data_t drain1_word,
    input logic drain1_word_last,
    input logic empty_header_valid,
    input mk_pkg::bag_header_t empty_header,
    input logic [mk_pkg::JOB_SLOTS-1:0] active,
    input logic [mk_pkg::JOB_SLOTS-1:0] aborted,
    input mk_pkg::job_t job[mk_pkg::JOB_SLOTS],
    input logic awready,
    input logic wready,
    input mk_pkg::axi_id_t bid,
    input logic [1:0] bresp,
    input logic bvalid
);

  import mk_pkg::*;

  mk_drain_if drain0 ();
  mk_drain_if drain1 ();
  mk_bag_if empty_bags ();
  mk_job_if jobs ();
  mk_axi_write_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) output_write ();
  mk_job_event_if events ();
  mk_log_if log ();
  logic outstanding;
  logic busy;

  // bag sources
  assign drain0.bag_valid = drain0_bag_valid;
  assign drain0.bag = drain0_bag;
  assign drain0.word_valid = drain0_word_valid;
  assign drain0.word = drain0_word;
  assign drain0.word_last = drain0_word_last;
  assign drain1.bag_valid = drain1_bag_valid;
  assign drain1.bag = drain1_bag;
  assign drain1.word_valid = drain1_word_valid;
  assign drain1.word = drain1_word;
  assign drain1.word_last = drain1_word_last;
  assign empty_bags.header_valid = empty_header_valid;
  assign empty_bags.header = empty_header;

  // job table and write responses
  assign jobs.active = active;
  assign jobs.aborted = aborted;
  assign jobs.job = job;
  assign output_write.awready = awready;
  assign output_write.wready = wready;
  assign output_write.bid = bid;
  assign output_write.bresp = bresp;
  assign output_write.bvalid = bvalid;

  mk_out_writer dut (
      .clk(clk),
      .rst_n(rst_n),
      .drain0(drain0),
      .drain1(drain1),
      .empty_bags(empty_bags),
      .jobs(jobs),
      .output_write(output_write),
      .events(events),
      .log(log),
      .outstanding(outstanding),
      .busy(busy)
  );

  // The power controller ORs busy with the writer's wake term, so busy must cover every valid of
  // that term for the wake term to make no difference.
  always_comb begin
    busy_while_offered :
    assert (busy || !(drain0.bag_valid || drain1.bag_valid || empty_bags.header_valid));
  end

endmodule
