module mk_ctl_axi_flat
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input axi_id_t descriptor_read_arid,
    input address_t descriptor_read_araddr,
    input logic [7:0] descriptor_read_arlen,
    input logic [2:0] descriptor_read_arsize,
    input logic [1:0] descriptor_read_arburst,
    input logic descriptor_read_arvalid,
    output logic descriptor_read_arready,
    output axi_id_t descriptor_read_rid,
    output logic [CTL_DATA_WIDTH-1:0] descriptor_read_rdata,
    output logic [1:0] descriptor_read_rresp,
    output logic descriptor_read_rlast,
    output logic descriptor_read_rvalid,
    input logic descriptor_read_rready,
    input axi_id_t array_read_arid,
    input address_t array_read_araddr,
    input logic [7:0] array_read_arlen,
    input logic [2:0] array_read_arsize,
    input logic [1:0] array_read_arburst,
    input logic array_read_arvalid,
    output logic array_read_arready,
    output axi_id_t array_read_rid,
    output logic [CTL_DATA_WIDTH-1:0] array_read_rdata,
    output logic [1:0] array_read_rresp,
    output logic array_read_rlast,
    output logic array_read_rvalid,
    input logic array_read_rready,
    input axi_id_t completion_write_awid,
    input address_t completion_write_awaddr,
    input logic [7:0] completion_write_awlen,
    input logic [2:0] completion_write_awsize,
    input logic [1:0] completion_write_awburst,
    input logic completion_write_awvalid,
    output logic completion_write_awready,
    input logic [CTL_DATA_WIDTH-1:0] completion_write_wdata,
    input logic [CTL_DATA_WIDTH/8-1:0] completion_write_wstrb,
    input logic completion_write_wlast,
    input logic completion_write_wvalid,
    output logic completion_write_wready,
    output axi_id_t completion_write_bid,
    output logic [1:0] completion_write_bresp,
    output logic completion_write_bvalid,
    input logic completion_write_bready,
    input axi_id_t output_write_awid,
    input address_t output_write_awaddr,
    input logic [7:0] output_write_awlen,
    input logic [2:0] output_write_awsize,
    input logic [1:0] output_write_awburst,
    input logic output_write_awvalid,
    output logic output_write_awready,
    input logic [CTL_DATA_WIDTH-1:0] output_write_wdata,
    input logic [CTL_DATA_WIDTH/8-1:0] output_write_wstrb,
    input logic output_write_wlast,
    input logic output_write_wvalid,
    output logic output_write_wready,
    output axi_id_t output_write_bid,
    output logic [1:0] output_write_bresp,
    output logic output_write_bvalid,
    input logic output_write_bready,
    output axi_id_t ctl_read_arid,
    output address_t ctl_read_araddr,
    output logic [7:0] ctl_read_arlen,
    output logic [2:0] ctl_read_arsize,
    output logic [1:0] ctl_read_arburst,
    output logic ctl_read_arvalid,
    input logic ctl_read_arready,
    input axi_id_t ctl_read_rid,
    input logic [CTL_DATA_WIDTH-1:0] ctl_read_rdata,
    input logic [1:0] ctl_read_rresp,
    input logic ctl_read_rlast,
    input logic ctl_read_rvalid,
    output logic ctl_read_rready,
    output axi_id_t ctl_write_awid,
    output address_t ctl_write_awaddr,
    output logic [7:0] ctl_write_awlen,
    output logic [2:0] ctl_write_awsize,
    output logic [1:0] ctl_write_awburst,
    output logic ctl_write_awvalid,
    input logic ctl_write_awready,
    output logic [CTL_DATA_WIDTH-1:0] ctl_write_wdata,
    output logic [CTL_DATA_WIDTH/8-1:0] ctl_write_wstrb,
    output logic ctl_write_wlast,
    output logic ctl_write_wvalid,
    input logic ctl_write_wready,
    input axi_id_t ctl_write_bid,
    input logic [1:0] ctl_write_bresp,
    input logic ctl_write_bvalid,
    output logic ctl_write_bready,
    output logic outstanding
);

  mk_axi_read_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) descriptor_read ();
  mk_axi_read_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) array_read ();
  mk_axi_write_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) completion_write ();
  mk_axi_write_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) output_write ();
  mk_axi_read_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) ctl_read ();
  mk_axi_write_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) ctl_write ();

  assign descriptor_read.arid = descriptor_read_arid;
  assign descriptor_read.araddr = descriptor_read_araddr;
  assign descriptor_read.arlen = descriptor_read_arlen;
  assign descriptor_read.arsize = descriptor_read_arsize;
  assign descriptor_read.arburst = descriptor_read_arburst;
  assign descriptor_read.arvalid = descriptor_read_arvalid;
  assign descriptor_read_arready = descriptor_read.arready;
  assign descriptor_read_rid = descriptor_read.rid;
  assign descriptor_read_rdata = descriptor_read.rdata;
  assign descriptor_read_rresp = descriptor_read.rresp;
  assign descriptor_read_rlast = descriptor_read.rlast;
  assign descriptor_read_rvalid = descriptor_read.rvalid;
  assign descriptor_read.rready = descriptor_read_rready;

  assign array_read.arid = array_read_arid;
  assign array_read.araddr = array_read_araddr;
  assign array_read.arlen = array_read_arlen;
  assign array_read.arsize = array_read_arsize;
  assign array_read.arburst = array_read_arburst;
  assign array_read.arvalid = array_read_arvalid;
  assign array_read_arready = array_read.arready;
  assign array_read_rid = array_read.rid;
  assign array_read_rdata = array_read.rdata;
  assign array_read_rresp = array_read.rresp;
  assign array_read_rlast = array_read.rlast;
  assign array_read_rvalid = array_read.rvalid;
  assign array_read.rready = array_read_rready;

  assign completion_write.awid = completion_write_awid;
  assign completion_write.awaddr = completion_write_awaddr;
  assign completion_write.awlen = completion_write_awlen;
  assign completion_write.awsize = completion_write_awsize;
  assign completion_write.awburst = completion_write_awburst;
  assign completion_write.awvalid = completion_write_awvalid;
  assign completion_write_awready = completion_write.awready;
  assign completion_write.wdata = completion_write_wdata;
  assign completion_write.wstrb = completion_write_wstrb;
  assign completion_write.wlast = completion_write_wlast;
  assign completion_write.wvalid = completion_write_wvalid;
  assign completion_write_wready = completion_write.wready;
  assign completion_write_bid = completion_write.bid;
  assign completion_write_bresp = completion_write.bresp;
  assign completion_write_bvalid = completion_write.bvalid;
  assign completion_write.bready = completion_write_bready;

  assign output_write.awid = output_write_awid;
  assign output_write.awaddr = output_write_awaddr;
  assign output_write.awlen = output_write_awlen;
  assign output_write.awsize = output_write_awsize;
  assign output_write.awburst = output_write_awburst;
  assign output_write.awvalid = output_write_awvalid;
  assign output_write_awready = output_write.awready;
  assign output_write.wdata = output_write_wdata;
  assign output_write.wstrb = output_write_wstrb;
  assign output_write.wlast = output_write_wlast;
  assign output_write.wvalid = output_write_wvalid;
  assign output_write_wready = output_write.wready;
  assign output_write_bid = output_write.bid;
  assign output_write_bresp = output_write.bresp;
  assign output_write_bvalid = output_write.bvalid;
  assign output_write.bready = output_write_bready;

  assign ctl_read_arid = ctl_read.arid;
  assign ctl_read_araddr = ctl_read.araddr;
  assign ctl_read_arlen = ctl_read.arlen;
  assign ctl_read_arsize = ctl_read.arsize;
  assign ctl_read_arburst = ctl_read.arburst;
  assign ctl_read_arvalid = ctl_read.arvalid;
  assign ctl_read.arready = ctl_read_arready;
  assign ctl_read.rid = ctl_read_rid;
  assign ctl_read.rdata = ctl_read_rdata;
  assign ctl_read.rresp = ctl_read_rresp;
  assign ctl_read.rlast = ctl_read_rlast;
  assign ctl_read.rvalid = ctl_read_rvalid;
  assign ctl_read_rready = ctl_read.rready;

  assign ctl_write_awid = ctl_write.awid;
  assign ctl_write_awaddr = ctl_write.awaddr;
  assign ctl_write_awlen = ctl_write.awlen;
  assign ctl_write_awsize = ctl_write.awsize;
  assign ctl_write_awburst = ctl_write.awburst;
  assign ctl_write_awvalid = ctl_write.awvalid;
  assign ctl_write.awready = ctl_write_awready;
  assign ctl_write_wdata = ctl_write.wdata;
  assign ctl_write_wstrb = ctl_write.wstrb;
  assign ctl_write_wlast = ctl_write.wlast;
  assign ctl_write_wvalid = ctl_write.wvalid;
  assign ctl_write.wready = ctl_write_wready;
  assign ctl_write.bid = ctl_write_bid;
  assign ctl_write.bresp = ctl_write_bresp;
  assign ctl_write.bvalid = ctl_write_bvalid;
  assign ctl_write_bready = ctl_write.bready;

  mk_ctl_axi u_ctl_axi (
      .clk(clk),
      .rst_n(rst_n),
      .descriptor_read(descriptor_read.subordinate),
      .array_read(array_read.subordinate),
      .completion_write(completion_write.subordinate),
      .output_write(output_write.subordinate),
      .ctl_read(ctl_read.manager),
      .ctl_write(ctl_write.manager),
      .outstanding(outstanding)
  );

endmodule
