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

  localparam int unsigned COUNT_WIDTH = 10;
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned ORDER_POINTER_WIDTH = $clog2(ORDER_DEPTH);
  localparam int unsigned SLICE_DEPTH = 2;

  typedef struct packed {
    axi_id_t id;
    address_t address;
    logic [7:0] length;
    logic [2:0] size;
    logic [1:0] burst;
  } request_t;

  typedef struct packed {
    axi_id_t id;
    logic [CTL_DATA_WIDTH-1:0] data;
    logic [1:0] response;
    logic last;
  } read_beat_t;

  typedef struct packed {
    logic [CTL_DATA_WIDTH-1:0] data;
    logic [CTL_BEAT_BYTES-1:0] strobe;
    logic last;
  } write_beat_t;

  typedef struct packed {
    axi_id_t id;
    logic [1:0] response;
  } response_t;

  // Every channel passes a two-entry register slice on its way to or from the pins. A pin then
  // reaches only slice registers, but for awready (below), and every ready toward a pin comes
  // from a flop.

  // ready outputs stay low until the cycle after reset
  logic enabled;

  always_ff @(posedge clk) begin
    if (!rst_n) enabled <= 1'b0;
    else enabled <= 1'b1;
  end

  // read address, round robin between the job engine and the streamer
  logic ar_full;
  logic ar_free;
  logic ar_last_array;
  logic ar_choose_array;
  logic ar_grant;
  request_t ar_request;
  logic ar_head_valid;
  request_t ar_head;
  logic ar_send;

  assign ar_free = enabled && !ar_full;
  assign ar_choose_array = array_read.arvalid && (!descriptor_read.arvalid || !ar_last_array);
  assign ar_grant = ar_free && (descriptor_read.arvalid || array_read.arvalid);
  assign descriptor_read.arready = ar_free && !ar_choose_array;
  assign array_read.arready = ar_free && ar_choose_array;

  always_ff @(posedge clk) begin
    if (!rst_n) ar_last_array <= 1'b0;
    else if (ar_grant) ar_last_array <= ar_choose_array;
  end

  assign ar_request = ar_choose_array ?
      '{
          id: array_read.arid,
          address: array_read.araddr,
          length: array_read.arlen,
          size: array_read.arsize,
          burst: array_read.arburst
      }
      :
      '{
          id: descriptor_read.arid,
          address: descriptor_read.araddr,
          length: descriptor_read.arlen,
          size: descriptor_read.arsize,
          burst: descriptor_read.arburst
      };

  mk_fifo #(
      .DEPTH(SLICE_DEPTH),
      .WIDTH($bits(request_t))
  ) u_ar_slice (
      .clk(clk),
      .rst_n(rst_n),
      .push(ar_grant),
      .push_data(ar_request),
      .pop(ar_send),
      .pop_valid(ar_head_valid),
      .pop_data(ar_head),
      .full(ar_full)
  );

  // valid outputs are qualified with the reset so that they are low in its first cycle too
  assign ctl_read.arvalid = ar_head_valid && rst_n;
  assign ctl_read.arid = ar_head.id;
  assign ctl_read.araddr = ar_head.address;
  assign ctl_read.arlen = ar_head.length;
  assign ctl_read.arsize = ar_head.size;
  assign ctl_read.arburst = ar_head.burst;
  assign ar_send = ctl_read.arvalid && ctl_read.arready;

  // read data, routed by id from the slice head
  logic r_full;
  logic r_accept;
  logic r_head_valid;
  read_beat_t r_head;
  logic r_to_descriptor;
  logic r_take;

  assign ctl_read.rready = enabled && rst_n && !r_full;
  assign r_accept = ctl_read.rvalid && ctl_read.rready;

  mk_fifo #(
      .DEPTH(SLICE_DEPTH),
      .WIDTH($bits(read_beat_t))
  ) u_r_slice (
      .clk(clk),
      .rst_n(rst_n),
      .push(r_accept),
      .push_data({ctl_read.rid, ctl_read.rdata, ctl_read.rresp, ctl_read.rlast}),
      .pop(r_take),
      .pop_valid(r_head_valid),
      .pop_data(r_head),
      .full(r_full)
  );

  assign r_to_descriptor = r_head.id == CTL_ID_DESCRIPTOR;
  assign r_take = r_head_valid &&
      (r_to_descriptor ? descriptor_read.rready : array_read.rready);

  assign descriptor_read.rvalid = r_head_valid && r_to_descriptor;
  assign descriptor_read.rid = r_head.id;
  assign descriptor_read.rdata = r_head.data;
  assign descriptor_read.rresp = r_head.response;
  assign descriptor_read.rlast = r_head.last;
  assign array_read.rvalid = r_head_valid && !r_to_descriptor;
  assign array_read.rid = r_head.id;
  assign array_read.rdata = r_head.data;
  assign array_read.rresp = r_head.response;
  assign array_read.rlast = r_head.last;

  // write address, round robin per burst
  logic aw_full;
  logic aw_free;
  logic aw_last_output;
  logic aw_choose_output;
  logic aw_grant;
  request_t aw_request;
  logic aw_head_valid;
  request_t aw_head;
  logic aw_send;
  logic aw_output_free;
  logic order_full;

  // An output address enters the slice only when it goes straight to the head, so that it is at
  // the pins in the next cycle and an abort taken after the grant finds none of its job queued.
  // awready reaches the output writer through aw_send for this, the one pin path past the slices.
  assign aw_output_free = !aw_head_valid || aw_send;

  assign aw_free = enabled && !order_full && !aw_full;
  assign aw_choose_output = output_write.awvalid && (!completion_write.awvalid || !aw_last_output);
  assign aw_grant = aw_free && (aw_choose_output ? aw_output_free : completion_write.awvalid);
  assign completion_write.awready = aw_free && !aw_choose_output;
  assign output_write.awready = aw_free && aw_choose_output && aw_output_free;

  always_ff @(posedge clk) begin
    if (!rst_n) aw_last_output <= 1'b0;
    else if (aw_grant) aw_last_output <= aw_choose_output;
  end

  assign aw_request = aw_choose_output ?
      '{
          id: output_write.awid,
          address: output_write.awaddr,
          length: output_write.awlen,
          size: output_write.awsize,
          burst: output_write.awburst
      }
      :
      '{
          id: completion_write.awid,
          address: completion_write.awaddr,
          length: completion_write.awlen,
          size: completion_write.awsize,
          burst: completion_write.awburst
      };

  mk_fifo #(
      .DEPTH(SLICE_DEPTH),
      .WIDTH($bits(request_t))
  ) u_aw_slice (
      .clk(clk),
      .rst_n(rst_n),
      .push(aw_grant),
      .push_data(aw_request),
      .pop(aw_send),
      .pop_valid(aw_head_valid),
      .pop_data(aw_head),
      .full(aw_full)
  );

  assign ctl_write.awvalid = aw_head_valid && rst_n;
  assign ctl_write.awid = aw_head.id;
  assign ctl_write.awaddr = aw_head.address;
  assign ctl_write.awlen = aw_head.length;
  assign ctl_write.awsize = aw_head.size;
  assign ctl_write.awburst = aw_head.burst;
  assign aw_send = ctl_write.awvalid && ctl_write.awready;

  // write data follows the order of granted bursts, one whole burst at a time
  logic [ORDER_DEPTH-1:0] order;
  logic [ORDER_POINTER_WIDTH-1:0] order_write;
  logic [ORDER_POINTER_WIDTH-1:0] order_read;
  logic [ORDER_POINTER_WIDTH:0] order_count;
  logic w_owner_valid;
  logic w_from_output;
  logic w_full;
  logic w_open;
  write_beat_t w_beat;
  logic w_accept;
  logic w_done;
  logic w_head_valid;
  write_beat_t w_head;
  logic w_send;

  assign order_full = order_count == (ORDER_POINTER_WIDTH + 1)'(ORDER_DEPTH);
  assign w_owner_valid = order_count != '0;
  assign w_from_output = order[order_read];
  assign w_open = enabled && w_owner_valid && !w_full;

  assign completion_write.wready = w_open && !w_from_output;
  assign output_write.wready = w_open && w_from_output;
  assign w_accept = w_open && (w_from_output ? output_write.wvalid : completion_write.wvalid);
  assign w_beat = w_from_output ?
      '{data: output_write.wdata, strobe: output_write.wstrb, last: output_write.wlast} :
      '{data: completion_write.wdata, strobe: completion_write.wstrb, last: completion_write.wlast};
  assign w_done = w_accept && w_beat.last;

  always_ff @(posedge clk) begin
    if (aw_grant) order[order_write] <= aw_choose_output;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_write <= '0;
      order_read  <= '0;
      order_count <= '0;
    end else begin
      if (aw_grant) order_write <= order_write + 1'b1;
      if (w_done) order_read <= order_read + 1'b1;
      order_count <= order_count + (ORDER_POINTER_WIDTH + 1)'(aw_grant) -
          (ORDER_POINTER_WIDTH + 1)'(w_done);
    end
  end

  mk_fifo #(
      .DEPTH(SLICE_DEPTH),
      .WIDTH($bits(write_beat_t))
  ) u_w_slice (
      .clk(clk),
      .rst_n(rst_n),
      .push(w_accept),
      .push_data(w_beat),
      .pop(w_send),
      .pop_valid(w_head_valid),
      .pop_data(w_head),
      .full(w_full)
  );

  assign ctl_write.wvalid = w_head_valid && rst_n;
  assign ctl_write.wdata = w_head.data;
  assign ctl_write.wstrb = w_head.strobe;
  assign ctl_write.wlast = w_head.last;
  assign w_send = ctl_write.wvalid && ctl_write.wready;

  // write responses, routed by id from the slice head
  logic b_full;
  logic b_accept;
  logic b_head_valid;
  response_t b_head;
  logic b_to_completion;
  logic b_take;

  assign ctl_write.bready = enabled && rst_n && !b_full;
  assign b_accept = ctl_write.bvalid && ctl_write.bready;

  mk_fifo #(
      .DEPTH(SLICE_DEPTH),
      .WIDTH($bits(response_t))
  ) u_b_slice (
      .clk(clk),
      .rst_n(rst_n),
      .push(b_accept),
      .push_data({ctl_write.bid, ctl_write.bresp}),
      .pop(b_take),
      .pop_valid(b_head_valid),
      .pop_data(b_head),
      .full(b_full)
  );

  assign b_to_completion = b_head.id == CTL_ID_COMPLETION;
  assign b_take = b_head_valid &&
      (b_to_completion ? completion_write.bready : output_write.bready);

  assign completion_write.bvalid = b_head_valid && b_to_completion;
  assign completion_write.bid = b_head.id;
  assign completion_write.bresp = b_head.response;
  assign output_write.bvalid = b_head_valid && !b_to_completion;
  assign output_write.bid = b_head.id;
  assign output_write.bresp = b_head.response;

  // transactions granted and not yet answered to their client
  logic [COUNT_WIDTH-1:0] reads_open;
  logic [COUNT_WIDTH-1:0] writes_open;
  logic read_answered;
  logic write_answered;

  assign read_answered  = r_take && r_head.last;
  assign write_answered = b_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open  <= '0;
      writes_open <= '0;
    end else begin
      reads_open  <= reads_open + COUNT_WIDTH'(ar_grant) - COUNT_WIDTH'(read_answered);
      writes_open <= writes_open + COUNT_WIDTH'(aw_grant) - COUNT_WIDTH'(write_answered);
    end
  end

  assign outstanding = reads_open != '0 || writes_open != '0;

endmodule
