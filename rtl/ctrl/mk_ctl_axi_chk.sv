module mk_ctl_axi_chk
  import mk_pkg::*;
#(
    parameter int unsigned COUNT_WIDTH = 10,
    parameter int unsigned ORDER_DEPTH = 4,
    localparam int unsigned ORDER_POINTER_WIDTH = $clog2(ORDER_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // manager side
    input logic                          arvalid,
    input logic                          arready,
    input axi_id_t                       arid,
    input address_t                      araddr,
    input logic     [               7:0] arlen,
    input logic                          rvalid,
    input logic                          rready,
    input axi_id_t                       rid,
    input logic                          awvalid,
    input logic                          awready,
    input axi_id_t                       awid,
    input address_t                      awaddr,
    input logic     [               7:0] awlen,
    input logic                          wvalid,
    input logic                          wready,
    input logic     [CTL_DATA_WIDTH-1:0] wdata,
    input logic     [CTL_BEAT_BYTES-1:0] wstrb,
    input logic                          wlast,
    input logic                          bvalid,
    input logic                          bready,
    input axi_id_t                       bid,

    // slice heads
    input logic    r_head_valid,
    input axi_id_t r_head_id,
    input logic    b_head_valid,
    input axi_id_t b_head_id,

    // clients
    input logic descriptor_arvalid,
    input logic descriptor_arready,
    input logic array_arvalid,
    input logic array_arready,
    input logic descriptor_rvalid,
    input logic array_rvalid,
    input logic completion_awvalid,
    input logic completion_awready,
    input logic output_awvalid,
    input logic output_awready,
    input address_t output_awaddr,
    input logic completion_wvalid,
    input logic completion_wready,
    input logic output_wvalid,
    input logic output_wready,
    input logic completion_bvalid,
    input logic output_bvalid,

    // state
    input logic                         w_from_output,
    input logic                         w_accept,
    input logic                         w_last,
    input logic [ORDER_POINTER_WIDTH:0] order_count,
    input logic [      COUNT_WIDTH-1:0] reads_open,
    input logic [      COUNT_WIDTH-1:0] writes_open,
    input logic                         read_answered,
    input logic                         write_answered,
    input logic                         ar_grant,
    input logic                         aw_grant
);

  // manager handshakes
  read_address_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      arid
  ) && $stable(
      araddr
  ) && $stable(
      arlen
  ));

  write_address_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awid
  ) && $stable(
      awaddr
  ) && $stable(
      awlen
  ));

  write_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ));

  // the outputs are gated by rst_n itself, so this holds from the first edge
  idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !arvalid && !rready && !awvalid && !wvalid && !bready);

  // arbitration
  one_read_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(descriptor_arvalid && descriptor_arready && array_arvalid && array_arready));

  one_write_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(completion_awvalid && completion_awready && output_awvalid && output_awready));

  read_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
      descriptor_arvalid && array_arvalid && array_arready |=>
      !(descriptor_arvalid && array_arvalid && array_arready));

  write_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
      completion_awvalid && output_awvalid && output_awready |=>
      !(completion_awvalid && output_awvalid && output_awready));

  // An output address goes straight to the pins, so none waits behind the head when its job is
  // aborted.
  output_address_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_awvalid && output_awready |=> awvalid && awid == CTL_ID_OUTPUT && awaddr == $past(
      output_awaddr
  ));

  // routing by id
  read_data_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_head_valid |-> (r_head_id == CTL_ID_DESCRIPTOR ? descriptor_rvalid && !array_rvalid :
      array_rvalid && !descriptor_rvalid));

  read_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !r_head_valid |-> !descriptor_rvalid && !array_rvalid);

  read_id_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid |-> rid == CTL_ID_DESCRIPTOR || rid == CTL_ID_OFFSET || rid == CTL_ID_INDEX ||
      rid == CTL_ID_WEIGHT);

  write_response_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_head_valid |-> (b_head_id == CTL_ID_COMPLETION ? completion_bvalid && !output_bvalid :
      output_bvalid && !completion_bvalid));

  write_response_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !b_head_valid |-> !completion_bvalid && !output_bvalid);

  write_id_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> bid == CTL_ID_COMPLETION || bid == CTL_ID_OUTPUT);

  // write data locked to the burst at the head of the order
  write_data_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_accept |-> order_count != '0 && (w_from_output ? output_wvalid : completion_wvalid));

  write_data_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(completion_wready && output_wready) &&
      (!completion_wready || !w_from_output) && (!output_wready || w_from_output));

  write_burst_holds_owner :
  assert property (@(posedge clk) disable iff (!rst_n) w_accept && !w_last |=> $stable(
      w_from_output
  ));

  // open transactions
  reads_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!read_answered || reads_open != '0 || ar_grant) && (!ar_grant || ~&reads_open));

  writes_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!write_answered || writes_open != '0 || aw_grant) && (!aw_grant || ~&writes_open));

endmodule

bind mk_ctl_axi mk_ctl_axi_chk #(
    .COUNT_WIDTH(COUNT_WIDTH),
    .ORDER_DEPTH(ORDER_DEPTH)
) u_mk_ctl_axi_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arvalid(ctl_read.arvalid),
    .arready(ctl_read.arready),
    .arid(ctl_read.arid),
    .araddr(ctl_read.araddr),
    .arlen(ctl_read.arlen),
    .rvalid(ctl_read.rvalid),
    .rready(ctl_read.rready),
    .rid(ctl_read.rid),
    .awvalid(ctl_write.awvalid),
    .awready(ctl_write.awready),
    .awid(ctl_write.awid),
    .awaddr(ctl_write.awaddr),
    .awlen(ctl_write.awlen),
    .wvalid(ctl_write.wvalid),
    .wready(ctl_write.wready),
    .wdata(ctl_write.wdata),
    .wstrb(ctl_write.wstrb),
    .wlast(ctl_write.wlast),
    .bvalid(ctl_write.bvalid),
    .bready(ctl_write.bready),
    .bid(ctl_write.bid),
    .descriptor_arvalid(descriptor_read.arvalid),
    .descriptor_arready(descriptor_read.arready),
    .array_arvalid(array_read.arvalid),
    .array_arready(array_read.arready),
    .descriptor_rvalid(descriptor_read.rvalid),
    .array_rvalid(array_read.rvalid),
    .completion_awvalid(completion_write.awvalid),
    .completion_awready(completion_write.awready),
    .output_awvalid(output_write.awvalid),
    .output_awready(output_write.awready),
    .output_awaddr(output_write.awaddr),
    .completion_wvalid(completion_write.wvalid),
    .completion_wready(completion_write.wready),
    .output_wvalid(output_write.wvalid),
    .output_wready(output_write.wready),
    .completion_bvalid(completion_write.bvalid),
    .output_bvalid(output_write.bvalid),
    .r_head_valid(r_head_valid),
    .r_head_id(r_head.id),
    .b_head_valid(b_head_valid),
    .b_head_id(b_head.id),
    .w_from_output(w_from_output),
    .w_accept(w_accept),
    .w_last(w_beat.last),
    .order_count(order_count),
    .reads_open(reads_open),
    .writes_open(writes_open),
    .read_answered(read_answered),
    .write_answered(write_answered),
    .ar_grant(ar_grant),
    .aw_grant(aw_grant)
);
