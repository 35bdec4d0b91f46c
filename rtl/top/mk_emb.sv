module mk_emb
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // apb4 subordinate
    input  logic [APB_ADDR_WIDTH-1:0] paddr,
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [APB_DATA_WIDTH-1:0] pwdata,
    input  logic [               3:0] pstrb,
    input  logic [               2:0] pprot,
    output logic [APB_DATA_WIDTH-1:0] prdata,
    output logic                      pready,
    output logic                      pslverr,

    // row manager 0
    output axi_id_t                       m0_arid,
    output address_t                      m0_araddr,
    output logic     [               7:0] m0_arlen,
    output logic     [               2:0] m0_arsize,
    output logic     [               1:0] m0_arburst,
    output logic     [               3:0] m0_arcache,
    output logic     [               2:0] m0_arprot,
    output logic                          m0_arvalid,
    input  logic                          m0_arready,
    input  axi_id_t                       m0_rid,
    input  logic     [ROW_DATA_WIDTH-1:0] m0_rdata,
    input  logic     [               1:0] m0_rresp,
    input  logic                          m0_rlast,
    input  logic                          m0_rvalid,
    output logic                          m0_rready,
    output axi_id_t                       m0_awid,
    output address_t                      m0_awaddr,
    output logic     [               7:0] m0_awlen,
    output logic     [               2:0] m0_awsize,
    output logic     [               1:0] m0_awburst,
    output logic     [               3:0] m0_awcache,
    output logic     [               2:0] m0_awprot,
    output logic                          m0_awvalid,
    input  logic                          m0_awready,
    output logic     [ROW_DATA_WIDTH-1:0] m0_wdata,
    output logic     [ROW_BEAT_BYTES-1:0] m0_wstrb,
    output logic                          m0_wlast,
    output logic                          m0_wvalid,
    input  logic                          m0_wready,
    input  axi_id_t                       m0_bid,
    input  logic     [               1:0] m0_bresp,
    input  logic                          m0_bvalid,
    output logic                          m0_bready,

    // row manager 1
    output axi_id_t                       m1_arid,
    output address_t                      m1_araddr,
    output logic     [               7:0] m1_arlen,
    output logic     [               2:0] m1_arsize,
    output logic     [               1:0] m1_arburst,
    output logic     [               3:0] m1_arcache,
    output logic     [               2:0] m1_arprot,
    output logic                          m1_arvalid,
    input  logic                          m1_arready,
    input  axi_id_t                       m1_rid,
    input  logic     [ROW_DATA_WIDTH-1:0] m1_rdata,
    input  logic     [               1:0] m1_rresp,
    input  logic                          m1_rlast,
    input  logic                          m1_rvalid,
    output logic                          m1_rready,
    output axi_id_t                       m1_awid,
    output address_t                      m1_awaddr,
    output logic     [               7:0] m1_awlen,
    output logic     [               2:0] m1_awsize,
    output logic     [               1:0] m1_awburst,
    output logic     [               3:0] m1_awcache,
    output logic     [               2:0] m1_awprot,
    output logic                          m1_awvalid,
    input  logic                          m1_awready,
    output logic     [ROW_DATA_WIDTH-1:0] m1_wdata,
    output logic     [ROW_BEAT_BYTES-1:0] m1_wstrb,
    output logic                          m1_wlast,
    output logic                          m1_wvalid,
    input  logic                          m1_wready,
    input  axi_id_t                       m1_bid,
    input  logic     [               1:0] m1_bresp,
    input  logic                          m1_bvalid,
    output logic                          m1_bready,

    // control manager
    output axi_id_t                       mc_awid,
    output address_t                      mc_awaddr,
    output logic     [               7:0] mc_awlen,
    output logic     [               2:0] mc_awsize,
    output logic     [               1:0] mc_awburst,
    output logic     [               3:0] mc_awcache,
    output logic     [               2:0] mc_awprot,
    output logic                          mc_awvalid,
    input  logic                          mc_awready,
    output logic     [CTL_DATA_WIDTH-1:0] mc_wdata,
    output logic     [CTL_BEAT_BYTES-1:0] mc_wstrb,
    output logic                          mc_wlast,
    output logic                          mc_wvalid,
    input  logic                          mc_wready,
    input  axi_id_t                       mc_bid,
    input  logic     [               1:0] mc_bresp,
    input  logic                          mc_bvalid,
    output logic                          mc_bready,
    output axi_id_t                       mc_arid,
    output address_t                      mc_araddr,
    output logic     [               7:0] mc_arlen,
    output logic     [               2:0] mc_arsize,
    output logic     [               1:0] mc_arburst,
    output logic     [               3:0] mc_arcache,
    output logic     [               2:0] mc_arprot,
    output logic                          mc_arvalid,
    input  logic                          mc_arready,
    input  axi_id_t                       mc_rid,
    input  logic     [CTL_DATA_WIDTH-1:0] mc_rdata,
    input  logic     [               1:0] mc_rresp,
    input  logic                          mc_rlast,
    input  logic                          mc_rvalid,
    output logic                          mc_rready,

    // interrupt
    output logic irq,

    // q-channel
    input  logic qreqn,
    output logic qacceptn,
    output logic qdeny,
    output logic qactive
);

  // interfaces between units
  mk_ring_if ring ();
  mk_abort_if abort_request ();
  mk_table_if table_port ();
  mk_job_if jobs ();
  mk_job_event_if events_streamer ();
  mk_job_event_if events_port0 ();
  mk_job_event_if events_port1 ();
  mk_job_event_if events_writer ();
  mk_log_if log_engine ();
  mk_log_if log_streamer ();
  mk_log_if log_port0 ();
  mk_log_if log_port1 ();
  mk_log_if log_writer ();
  mk_log_if log_row_write0 ();
  mk_log_if log_row_write1 ();
  mk_counter_if counters_port0 ();
  mk_counter_if counters_port1 ();
  mk_cache_control_if cache_control ();
  mk_cache_if cache0 ();
  mk_cache_if cache1 ();
  mk_bag_if bags0 ();
  mk_bag_if bags1 ();
  mk_bag_if empty_bags ();
  mk_drain_if drain0 ();
  mk_drain_if drain1 ();
  mk_axi_read_if #(.DATA_WIDTH(ROW_DATA_WIDTH)) row_read0 ();
  mk_axi_read_if #(.DATA_WIDTH(ROW_DATA_WIDTH)) row_read1 ();
  mk_axi_write_if #(.DATA_WIDTH(ROW_DATA_WIDTH)) row_write0 ();
  mk_axi_write_if #(.DATA_WIDTH(ROW_DATA_WIDTH)) row_write1 ();
  mk_axi_read_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) descriptor_read ();
  mk_axi_read_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) array_read ();
  mk_axi_write_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) completion_write ();
  mk_axi_write_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) output_write ();
  mk_axi_read_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) ctl_read ();
  mk_axi_write_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) ctl_write ();

  logic running;
  logic apb_hold;
  logic clock_gating_enable;
  logic engine_outstanding;
  logic engine_busy;
  logic streamer_outstanding;
  logic streamer_busy;
  logic ctl_outstanding;
  logic writer_outstanding;
  logic writer_busy;
  logic port0_busy;
  logic port1_busy;
  logic cache_busy;
  logic [POWER_UNITS-1:0] unit_busy;
  logic [POWER_UNITS-1:0] unit_wake;
  logic [POWER_UNITS-1:0] unit_enable;
  logic control_enable;
  logic doorbell_pending;
  logic axi_outstanding;
  logic scatter_invalidate;

  // unit clocks
  logic engine_clk;
  logic streamer_clk;
  logic control_clk;
  logic port0_clk;
  logic port1_clk;
  logic writer_clk;
  logic cache_clk;

  mk_clock_gate engine_gate (
      .clk(clk),
      .enable(unit_enable[UNIT_JOB_ENGINE]),
      .test_enable(1'b0),
      .gated_clk(engine_clk)
  );

  mk_clock_gate streamer_gate (
      .clk(clk),
      .enable(unit_enable[UNIT_STREAMER]),
      .test_enable(1'b0),
      .gated_clk(streamer_clk)
  );

  mk_clock_gate control_gate (
      .clk(clk),
      .enable(control_enable),
      .test_enable(1'b0),
      .gated_clk(control_clk)
  );

  mk_clock_gate port0_gate (
      .clk(clk),
      .enable(unit_enable[UNIT_PORT0]),
      .test_enable(1'b0),
      .gated_clk(port0_clk)
  );

  mk_clock_gate port1_gate (
      .clk(clk),
      .enable(unit_enable[UNIT_PORT1]),
      .test_enable(1'b0),
      .gated_clk(port1_clk)
  );

  mk_clock_gate writer_gate (
      .clk(clk),
      .enable(unit_enable[UNIT_WRITER]),
      .test_enable(1'b0),
      .gated_clk(writer_clk)
  );

  mk_clock_gate cache_gate (
      .clk(clk),
      .enable(unit_enable[UNIT_CACHE]),
      .test_enable(1'b0),
      .gated_clk(cache_clk)
  );

  // register block
  mk_regs regs (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .apb_hold(apb_hold),
      .power_denied(qdeny),
      .unit_clock_enable(unit_enable),
      .ring(ring),
      .abort_request(abort_request),
      .table_port(table_port),
      .log_engine(log_engine),
      .log_streamer(log_streamer),
      .log_port0(log_port0),
      .log_port1(log_port1),
      .log_writer(log_writer),
      .log_row_write0(log_row_write0),
      .log_row_write1(log_row_write1),
      .counters_port0(counters_port0),
      .counters_port1(counters_port1),
      .cache_control(cache_control),
      .scatter_invalidate(scatter_invalidate),
      .clock_gating_enable(clock_gating_enable),
      .irq(irq)
  );

  // job engine
  mk_job_engine job_engine (
      .clk(engine_clk),
      .rst_n(rst_n),
      .running(running),
      .ring(ring),
      .abort_request(abort_request),
      .table_port(table_port),
      .jobs(jobs),
      .events_streamer(events_streamer),
      .events_port0(events_port0),
      .events_port1(events_port1),
      .events_writer(events_writer),
      .descriptor_read(descriptor_read),
      .completion_write(completion_write),
      .log(log_engine),
      .cache_invalidate(scatter_invalidate),
      .outstanding(engine_outstanding),
      .busy(engine_busy)
  );

  // index streamer
  mk_index_streamer index_streamer (
      .clk(streamer_clk),
      .rst_n(rst_n),
      .jobs(jobs),
      .array_read(array_read),
      .port0(bags0),
      .port1(bags1),
      .empty_bags(empty_bags),
      .events(events_streamer),
      .log(log_streamer),
      .outstanding(streamer_outstanding),
      .busy(streamer_busy)
  );

  // control manager
  mk_ctl_axi ctl_axi (
      .clk(control_clk),
      .rst_n(rst_n),
      .descriptor_read(descriptor_read),
      .array_read(array_read),
      .completion_write(completion_write),
      .output_write(output_write),
      .ctl_read(ctl_read),
      .ctl_write(ctl_write),
      .outstanding(ctl_outstanding)
  );

  // gather and scatter-add ports
  mk_port #(
      .PORT_INDEX(0)
  ) port0 (
      .clk(port0_clk),
      .rst_n(rst_n),
      .bags(bags0),
      .jobs(jobs),
      .axi(row_read0),
      .axi_write(row_write0),
      .drain(drain0),
      .cache_control(cache_control),
      .cache(cache0),
      .events(events_port0),
      .log(log_port0),
      .write_log(log_row_write0),
      .counters(counters_port0),
      .busy(port0_busy)
  );

  mk_port #(
      .PORT_INDEX(1)
  ) port1 (
      .clk(port1_clk),
      .rst_n(rst_n),
      .bags(bags1),
      .jobs(jobs),
      .axi(row_read1),
      .axi_write(row_write1),
      .drain(drain1),
      .cache_control(cache_control),
      .cache(cache1),
      .events(events_port1),
      .log(log_port1),
      .write_log(log_row_write1),
      .counters(counters_port1),
      .busy(port1_busy)
  );

  // hot-row cache
  mk_row_cache row_cache (
      .clk(cache_clk),
      .rst_n(rst_n),
      .clock_gating(clock_gating_enable),
      .control(cache_control),
      .port0(cache0),
      .port1(cache1),
      .busy(cache_busy)
  );

  // output writer
  mk_out_writer out_writer (
      .clk(writer_clk),
      .rst_n(rst_n),
      .drain0(drain0),
      .drain1(drain1),
      .empty_bags(empty_bags),
      .jobs(jobs),
      .output_write(output_write),
      .events(events_writer),
      .log(log_writer),
      .outstanding(writer_outstanding),
      .busy(writer_busy)
  );

  // power controller
  assign unit_busy[UNIT_JOB_ENGINE] = engine_busy;
  assign unit_busy[UNIT_STREAMER] = streamer_busy || streamer_outstanding;
  assign unit_busy[UNIT_PORT0] = port0_busy;
  assign unit_busy[UNIT_PORT1] = port1_busy;
  assign unit_busy[UNIT_WRITER] = writer_busy;
  assign unit_busy[UNIT_CACHE] = cache_busy;

  // valid inputs that wake a unit in the cycle they arrive
  assign unit_wake[UNIT_JOB_ENGINE] = 1'b0;
  assign unit_wake[UNIT_STREAMER] = jobs.start_valid;
  assign unit_wake[UNIT_PORT0] = bags0.header_valid || bags0.record_valid != '0
      || cache_control.invalidate;
  assign unit_wake[UNIT_PORT1] = bags1.header_valid || bags1.record_valid != '0
      || cache_control.invalidate;
  assign unit_wake[UNIT_WRITER] = drain0.bag_valid || drain1.bag_valid || empty_bags.header_valid;
  assign unit_wake[UNIT_CACHE] = cache0.lookup_valid || cache1.lookup_valid || cache0.fill_valid
      || cache1.fill_valid || cache_control.invalidate;

  // the control manager runs while any of its clients runs or a response is due
  assign control_enable = unit_enable[UNIT_JOB_ENGINE] || unit_enable[UNIT_STREAMER]
      || unit_enable[UNIT_WRITER] || ctl_outstanding || ctl_read.arvalid || ctl_write.awvalid
      || ctl_write.wvalid;
  assign doorbell_pending = ring.enable && ring.submit_tail != ring.submit_head;
  assign axi_outstanding = engine_outstanding | streamer_outstanding | ctl_outstanding
      | writer_outstanding | port0_busy | port1_busy | cache_busy;

  mk_power_ctrl power_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .qreqn(qreqn),
      .qacceptn(qacceptn),
      .qdeny(qdeny),
      .qactive(qactive),
      .psel(psel),
      .unit_busy(unit_busy),
      .unit_wake(unit_wake),
      .jobs_active(|jobs.active),
      .axi_outstanding(axi_outstanding),
      .doorbell_pending(doorbell_pending),
      .clock_gating_enable(clock_gating_enable),
      .unit_enable(unit_enable),
      .running(running),
      .apb_hold(apb_hold)
  );

  // pins to interfaces
  assign m0_arid = row_read0.arid;
  assign m0_araddr = row_read0.araddr;
  assign m0_arlen = row_read0.arlen;
  assign m0_arsize = row_read0.arsize;
  assign m0_arburst = row_read0.arburst;
  assign m0_arcache = 4'b0011;
  assign m0_arprot = 3'b000;
  assign m0_arvalid = row_read0.arvalid;
  assign row_read0.arready = m0_arready;
  assign row_read0.rid = m0_rid;
  assign row_read0.rdata = m0_rdata;
  assign row_read0.rresp = m0_rresp;
  assign row_read0.rlast = m0_rlast;
  assign row_read0.rvalid = m0_rvalid;
  assign m0_rready = row_read0.rready;

  assign m1_arid = row_read1.arid;
  assign m1_araddr = row_read1.araddr;
  assign m1_arlen = row_read1.arlen;
  assign m1_arsize = row_read1.arsize;
  assign m1_arburst = row_read1.arburst;
  assign m1_arcache = 4'b0011;
  assign m1_arprot = 3'b000;
  assign m1_arvalid = row_read1.arvalid;
  assign row_read1.arready = m1_arready;
  assign row_read1.rid = m1_rid;
  assign row_read1.rdata = m1_rdata;
  assign row_read1.rresp = m1_rresp;
  assign row_read1.rlast = m1_rlast;
  assign row_read1.rvalid = m1_rvalid;
  assign m1_rready = row_read1.rready;

  assign m0_awid = row_write0.awid;
  assign m0_awaddr = row_write0.awaddr;
  assign m0_awlen = row_write0.awlen;
  assign m0_awsize = row_write0.awsize;
  assign m0_awburst = row_write0.awburst;
  assign m0_awcache = 4'b0011;
  assign m0_awprot = 3'b000;
  assign m0_awvalid = row_write0.awvalid;
  assign row_write0.awready = m0_awready;
  assign m0_wdata = row_write0.wdata;
  assign m0_wstrb = row_write0.wstrb;
  assign m0_wlast = row_write0.wlast;
  assign m0_wvalid = row_write0.wvalid;
  assign row_write0.wready = m0_wready;
  assign row_write0.bid = m0_bid;
  assign row_write0.bresp = m0_bresp;
  assign row_write0.bvalid = m0_bvalid;
  assign m0_bready = row_write0.bready;

  assign m1_awid = row_write1.awid;
  assign m1_awaddr = row_write1.awaddr;
  assign m1_awlen = row_write1.awlen;
  assign m1_awsize = row_write1.awsize;
  assign m1_awburst = row_write1.awburst;
  assign m1_awcache = 4'b0011;
  assign m1_awprot = 3'b000;
  assign m1_awvalid = row_write1.awvalid;
  assign row_write1.awready = m1_awready;
  assign m1_wdata = row_write1.wdata;
  assign m1_wstrb = row_write1.wstrb;
  assign m1_wlast = row_write1.wlast;
  assign m1_wvalid = row_write1.wvalid;
  assign row_write1.wready = m1_wready;
  assign row_write1.bid = m1_bid;
  assign row_write1.bresp = m1_bresp;
  assign row_write1.bvalid = m1_bvalid;
  assign m1_bready = row_write1.bready;

  assign mc_arid = ctl_read.arid;
  assign mc_araddr = ctl_read.araddr;
  assign mc_arlen = ctl_read.arlen;
  assign mc_arsize = ctl_read.arsize;
  assign mc_arburst = ctl_read.arburst;
  assign mc_arcache = 4'b0011;
  assign mc_arprot = 3'b000;
  assign mc_arvalid = ctl_read.arvalid;
  assign ctl_read.arready = mc_arready;
  assign ctl_read.rid = mc_rid;
  assign ctl_read.rdata = mc_rdata;
  assign ctl_read.rresp = mc_rresp;
  assign ctl_read.rlast = mc_rlast;
  assign ctl_read.rvalid = mc_rvalid;
  assign mc_rready = ctl_read.rready;

  assign mc_awid = ctl_write.awid;
  assign mc_awaddr = ctl_write.awaddr;
  assign mc_awlen = ctl_write.awlen;
  assign mc_awsize = ctl_write.awsize;
  assign mc_awburst = ctl_write.awburst;
  assign mc_awcache = 4'b0011;
  assign mc_awprot = 3'b000;
  assign mc_awvalid = ctl_write.awvalid;
  assign ctl_write.awready = mc_awready;
  assign mc_wdata = ctl_write.wdata;
  assign mc_wstrb = ctl_write.wstrb;
  assign mc_wlast = ctl_write.wlast;
  assign mc_wvalid = ctl_write.wvalid;
  assign ctl_write.wready = mc_wready;
  assign ctl_write.bid = mc_bid;
  assign ctl_write.bresp = mc_bresp;
  assign ctl_write.bvalid = mc_bvalid;
  assign mc_bready = ctl_write.bready;

endmodule
