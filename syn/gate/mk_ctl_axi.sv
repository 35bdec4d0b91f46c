module mk_ctl_axi
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mk_axi_read_if.subordinate descriptor_read,
    mk_axi_read_if.subordinate array_read,
    mk_axi_write_if.subordinate completion_write,
    mk_axi_write_if.subordinate output_write,
    mk_axi_read_if.manager ctl_read,
    mk_axi_write_if.manager ctl_write,
    output logic outstanding
);

  axi_id_t descriptor_read_arid;
  address_t descriptor_read_araddr;
  logic [7:0] descriptor_read_arlen;
  logic [2:0] descriptor_read_arsize;
  logic [1:0] descriptor_read_arburst;
  logic descriptor_read_arvalid;
  logic descriptor_read_arready;
  axi_id_t descriptor_read_rid;
  logic [CTL_DATA_WIDTH-1:0] descriptor_read_rdata;
  logic [1:0] descriptor_read_rresp;
  logic descriptor_read_rlast;
  logic descriptor_read_rvalid;
  logic descriptor_read_rready;
  axi_id_t array_read_arid;
  address_t array_read_araddr;
  logic [7:0] array_read_arlen;
  logic [2:0] array_read_arsize;
  logic [1:0] array_read_arburst;
  logic array_read_arvalid;
  logic array_read_arready;
  axi_id_t array_read_rid;
  logic [CTL_DATA_WIDTH-1:0] array_read_rdata;
  logic [1:0] array_read_rresp;
  logic array_read_rlast;
  logic array_read_rvalid;
  logic array_read_rready;
  axi_id_t completion_write_awid;
  address_t completion_write_awaddr;
  logic [7:0] completion_write_awlen;
  logic [2:0] completion_write_awsize;
  logic [1:0] completion_write_awburst;
  logic completion_write_awvalid;
  logic completion_write_awready;
  logic [CTL_DATA_WIDTH-1:0] completion_write_wdata;
  logic [CTL_DATA_WIDTH/8-1:0] completion_write_wstrb;
  logic completion_write_wlast;
  logic completion_write_wvalid;
  logic completion_write_wready;
  axi_id_t completion_write_bid;
  logic [1:0] completion_write_bresp;
  logic completion_write_bvalid;
  logic completion_write_bready;
  axi_id_t output_write_awid;
  address_t output_write_awaddr;
  logic [7:0] output_write_awlen;
  logic [2:0] output_write_awsize;
  logic [1:0] output_write_awburst;
  logic output_write_awvalid;
  logic output_write_awready;
  logic [CTL_DATA_WIDTH-1:0] output_write_wdata;
  logic [CTL_DATA_WIDTH/8-1:0] output_write_wstrb;
  logic output_write_wlast;
  logic output_write_wvalid;
  logic output_write_wready;
  axi_id_t output_write_bid;
  logic [1:0] output_write_bresp;
  logic output_write_bvalid;
  logic output_write_bready;
  axi_id_t ctl_read_arid;
  address_t ctl_read_araddr;
  logic [7:0] ctl_read_arlen;
  logic [2:0] ctl_read_arsize;
  logic [1:0] ctl_read_arburst;
  logic ctl_read_arvalid;
  logic ctl_read_arready;
  axi_id_t ctl_read_rid;
  logic [CTL_DATA_WIDTH-1:0] ctl_read_rdata;
  logic [1:0] ctl_read_rresp;
  logic ctl_read_rlast;
  logic ctl_read_rvalid;
  logic ctl_read_rready;
  axi_id_t ctl_write_awid;
  address_t ctl_write_awaddr;
  logic [7:0] ctl_write_awlen;
  logic [2:0] ctl_write_awsize;
  logic [1:0] ctl_write_awburst;
  logic ctl_write_awvalid;
  logic ctl_write_awready;
  logic [CTL_DATA_WIDTH-1:0] ctl_write_wdata;
  logic [CTL_DATA_WIDTH/8-1:0] ctl_write_wstrb;
  logic ctl_write_wlast;
  logic ctl_write_wvalid;
  logic ctl_write_wready;
  axi_id_t ctl_write_bid;
  logic [1:0] ctl_write_bresp;
  logic ctl_write_bvalid;
  logic ctl_write_bready;

  assign descriptor_read_arid = descriptor_read.arid;
  assign descriptor_read_araddr = descriptor_read.araddr;
  assign descriptor_read_arlen = descriptor_read.arlen;
  assign descriptor_read_arsize = descriptor_read.arsize;
  assign descriptor_read_arburst = descriptor_read.arburst;
  assign descriptor_read_arvalid = descriptor_read.arvalid;
  assign descriptor_read.arready = descriptor_read_arready;
  assign descriptor_read.rid = descriptor_read_rid;
  assign descriptor_read.rdata = descriptor_read_rdata;
  assign descriptor_read.rresp = descriptor_read_rresp;
  assign descriptor_read.rlast = descriptor_read_rlast;
  assign descriptor_read.rvalid = descriptor_read_rvalid;
  assign descriptor_read_rready = descriptor_read.rready;

  assign array_read_arid = array_read.arid;
  assign array_read_araddr = array_read.araddr;
  assign array_read_arlen = array_read.arlen;
  assign array_read_arsize = array_read.arsize;
  assign array_read_arburst = array_read.arburst;
  assign array_read_arvalid = array_read.arvalid;
  assign array_read.arready = array_read_arready;
  assign array_read.rid = array_read_rid;
  assign array_read.rdata = array_read_rdata;
  assign array_read.rresp = array_read_rresp;
  assign array_read.rlast = array_read_rlast;
  assign array_read.rvalid = array_read_rvalid;
  assign array_read_rready = array_read.rready;

  assign completion_write_awid = completion_write.awid;
  assign completion_write_awaddr = completion_write.awaddr;
  assign completion_write_awlen = completion_write.awlen;
  assign completion_write_awsize = completion_write.awsize;
  assign completion_write_awburst = completion_write.awburst;
  assign completion_write_awvalid = completion_write.awvalid;
  assign completion_write.awready = completion_write_awready;
  assign completion_write_wdata = completion_write.wdata;
  assign completion_write_wstrb = completion_write.wstrb;
  assign completion_write_wlast = completion_write.wlast;
  assign completion_write_wvalid = completion_write.wvalid;
  assign completion_write.wready = completion_write_wready;
  assign completion_write.bid = completion_write_bid;
  assign completion_write.bresp = completion_write_bresp;
  assign completion_write.bvalid = completion_write_bvalid;
  assign completion_write_bready = completion_write.bready;

  assign output_write_awid = output_write.awid;
  assign output_write_awaddr = output_write.awaddr;
  assign output_write_awlen = output_write.awlen;
  assign output_write_awsize = output_write.awsize;
  assign output_write_awburst = output_write.awburst;
  assign output_write_awvalid = output_write.awvalid;
  assign output_write.awready = output_write_awready;
  assign output_write_wdata = output_write.wdata;
  assign output_write_wstrb = output_write.wstrb;
  assign output_write_wlast = output_write.wlast;
  assign output_write_wvalid = output_write.wvalid;
  assign output_write.wready = output_write_wready;
  assign output_write.bid = output_write_bid;
  assign output_write.bresp = output_write_bresp;
  assign output_write.bvalid = output_write_bvalid;
  assign output_write_bready = output_write.bready;

  assign ctl_read.arid = ctl_read_arid;
  assign ctl_read.araddr = ctl_read_araddr;
  assign ctl_read.arlen = ctl_read_arlen;
  assign ctl_read.arsize = ctl_read_arsize;
  assign ctl_read.arburst = ctl_read_arburst;
  assign ctl_read.arvalid = ctl_read_arvalid;
  assign ctl_read_arready = ctl_read.arready;
  assign ctl_read_rid = ctl_read.rid;
  assign ctl_read_rdata = ctl_read.rdata;
  assign ctl_read_rresp = ctl_read.rresp;
  assign ctl_read_rlast = ctl_read.rlast;
  assign ctl_read_rvalid = ctl_read.rvalid;
  assign ctl_read.rready = ctl_read_rready;

  assign ctl_write.awid = ctl_write_awid;
  assign ctl_write.awaddr = ctl_write_awaddr;
  assign ctl_write.awlen = ctl_write_awlen;
  assign ctl_write.awsize = ctl_write_awsize;
  assign ctl_write.awburst = ctl_write_awburst;
  assign ctl_write.awvalid = ctl_write_awvalid;
  assign ctl_write_awready = ctl_write.awready;
  assign ctl_write.wdata = ctl_write_wdata;
  assign ctl_write.wstrb = ctl_write_wstrb;
  assign ctl_write.wlast = ctl_write_wlast;
  assign ctl_write.wvalid = ctl_write_wvalid;
  assign ctl_write_wready = ctl_write.wready;
  assign ctl_write_bid = ctl_write.bid;
  assign ctl_write_bresp = ctl_write.bresp;
  assign ctl_write_bvalid = ctl_write.bvalid;
  assign ctl_write.bready = ctl_write_bready;

  mk_ctl_axi_flat u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .descriptor_read_arid(descriptor_read_arid),
      .descriptor_read_araddr(descriptor_read_araddr),
      .descriptor_read_arlen(descriptor_read_arlen),
      .descriptor_read_arsize(descriptor_read_arsize),
      .descriptor_read_arburst(descriptor_read_arburst),
      .descriptor_read_arvalid(descriptor_read_arvalid),
      .descriptor_read_arready(descriptor_read_arready),
      .descriptor_read_rid(descriptor_read_rid),
      .descriptor_read_rdata(descriptor_read_rdata),
      .descriptor_read_rresp(descriptor_read_rresp),
      .descriptor_read_rlast(descriptor_read_rlast),
      .descriptor_read_rvalid(descriptor_read_rvalid),
      .descriptor_read_rready(descriptor_read_rready),
      .array_read_arid(array_read_arid),
      .array_read_araddr(array_read_araddr),
      .array_read_arlen(array_read_arlen),
      .array_read_arsize(array_read_arsize),
      .array_read_arburst(array_read_arburst),
      .array_read_arvalid(array_read_arvalid),
      .array_read_arready(array_read_arready),
      .array_read_rid(array_read_rid),
      .array_read_rdata(array_read_rdata),
      .array_read_rresp(array_read_rresp),
      .array_read_rlast(array_read_rlast),
      .array_read_rvalid(array_read_rvalid),
      .array_read_rready(array_read_rready),
      .completion_write_awid(completion_write_awid),
      .completion_write_awaddr(completion_write_awaddr),
      .completion_write_awlen(completion_write_awlen),
      .completion_write_awsize(completion_write_awsize),
      .completion_write_awburst(completion_write_awburst),
      .completion_write_awvalid(completion_write_awvalid),
      .completion_write_awready(completion_write_awready),
      .completion_write_wdata(completion_write_wdata),
      .completion_write_wstrb(completion_write_wstrb),
      .completion_write_wlast(completion_write_wlast),
      .completion_write_wvalid(completion_write_wvalid),
      .completion_write_wready(completion_write_wready),
      .completion_write_bid(completion_write_bid),
      .completion_write_bresp(completion_write_bresp),
      .completion_write_bvalid(completion_write_bvalid),
      .completion_write_bready(completion_write_bready),
      .output_write_awid(output_write_awid),
      .output_write_awaddr(output_write_awaddr),
      .output_write_awlen(output_write_awlen),
      .output_write_awsize(output_write_awsize),
      .output_write_awburst(output_write_awburst),
      .output_write_awvalid(output_write_awvalid),
      .output_write_awready(output_write_awready),
      .output_write_wdata(output_write_wdata),
      .output_write_wstrb(output_write_wstrb),
      .output_write_wlast(output_write_wlast),
      .output_write_wvalid(output_write_wvalid),
      .output_write_wready(output_write_wready),
      .output_write_bid(output_write_bid),
      .output_write_bresp(output_write_bresp),
      .output_write_bvalid(output_write_bvalid),
      .output_write_bready(output_write_bready),
      .ctl_read_arid(ctl_read_arid),
      .ctl_read_araddr(ctl_read_araddr),
      .ctl_read_arlen(ctl_read_arlen),
      .ctl_read_arsize(ctl_read_arsize),
      .ctl_read_arburst(ctl_read_arburst),
      .ctl_read_arvalid(ctl_read_arvalid),
      .ctl_read_arready(ctl_read_arready),
      .ctl_read_rid(ctl_read_rid),
      .ctl_read_rdata(ctl_read_rdata),
      .ctl_read_rresp(ctl_read_rresp),
      .ctl_read_rlast(ctl_read_rlast),
      .ctl_read_rvalid(ctl_read_rvalid),
      .ctl_read_rready(ctl_read_rready),
      .ctl_write_awid(ctl_write_awid),
      .ctl_write_awaddr(ctl_write_awaddr),
      .ctl_write_awlen(ctl_write_awlen),
      .ctl_write_awsize(ctl_write_awsize),
      .ctl_write_awburst(ctl_write_awburst),
      .ctl_write_awvalid(ctl_write_awvalid),
      .ctl_write_awready(ctl_write_awready),
      .ctl_write_wdata(ctl_write_wdata),
      .ctl_write_wstrb(ctl_write_wstrb),
      .ctl_write_wlast(ctl_write_wlast),
      .ctl_write_wvalid(ctl_write_wvalid),
      .ctl_write_wready(ctl_write_wready),
      .ctl_write_bid(ctl_write_bid),
      .ctl_write_bresp(ctl_write_bresp),
      .ctl_write_bvalid(ctl_write_bvalid),
      .ctl_write_bready(ctl_write_bready),
      .outstanding(outstanding)
  );

endmodule
