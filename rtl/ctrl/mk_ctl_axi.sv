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

  typedef struct packed {
    axi_id_t id;
    address_t address;
    logic [7:0] length;
    logic [2:0] size;
    logic [1:0] burst;
  } request_t;

  // ready outputs stay low until the cycle after reset
  logic enabled;

  always_ff @(posedge clk) begin
    if (!rst_n) enabled <= 1'b0;
    else enabled <= 1'b1;
  end

  // read address, round robin between the job engine and the streamer
  logic ar_valid;
  request_t ar_request;
  logic ar_free;
  logic ar_last_array;
  logic ar_choose_array;
  logic ar_grant;

  assign ar_free = enabled && (!ar_valid || ctl_read.arready);
  assign ar_choose_array = array_read.arvalid && (!descriptor_read.arvalid || !ar_last_array);
  assign ar_grant = ar_free && (descriptor_read.arvalid || array_read.arvalid);
  assign descriptor_read.arready = ar_free && !ar_choose_array;
  assign array_read.arready = ar_free && ar_choose_array;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      ar_last_array <= 1'b0;
    end else if (ar_free) begin
      ar_valid <= ar_grant;
      if (ar_grant) ar_last_array <= ar_choose_array;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_grant) begin
      ar_request <= ar_choose_array ?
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
    end
  end

  // valid outputs are qualified with the reset so that they are low in its first cycle too
  assign ctl_read.arvalid = ar_valid && rst_n;
  assign ctl_read.arid = ar_request.id;
  assign ctl_read.araddr = ar_request.address;
  assign ctl_read.arlen = ar_request.length;
  assign ctl_read.arsize = ar_request.size;
  assign ctl_read.arburst = ar_request.burst;

  // read data by id
  logic r_to_descriptor;

  assign r_to_descriptor = ctl_read.rid == CTL_ID_DESCRIPTOR;
  assign ctl_read.rready = enabled && rst_n &&
      (r_to_descriptor ? descriptor_read.rready : array_read.rready);

  assign descriptor_read.rvalid = ctl_read.rvalid && r_to_descriptor;
  assign descriptor_read.rid = ctl_read.rid;
  assign descriptor_read.rdata = ctl_read.rdata;
  assign descriptor_read.rresp = ctl_read.rresp;
  assign descriptor_read.rlast = ctl_read.rlast;
  assign array_read.rvalid = ctl_read.rvalid && !r_to_descriptor;
  assign array_read.rid = ctl_read.rid;
  assign array_read.rdata = ctl_read.rdata;
  assign array_read.rresp = ctl_read.rresp;
  assign array_read.rlast = ctl_read.rlast;

  // write address, round robin per burst
  logic aw_valid;
  request_t aw_request;
  logic aw_free;
  logic aw_last_output;
  logic aw_choose_output;
  logic aw_grant;
  logic order_full;

  assign aw_free = enabled && !order_full && (!aw_valid || ctl_write.awready);
  assign aw_choose_output = output_write.awvalid && (!completion_write.awvalid || !aw_last_output);
  assign aw_grant = aw_free && (completion_write.awvalid || output_write.awvalid);
  assign completion_write.awready = aw_free && !aw_choose_output;
  assign output_write.awready = aw_free && aw_choose_output;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
      aw_last_output <= 1'b0;
    end else if (aw_free) begin
      aw_valid <= aw_grant;
      if (aw_grant) aw_last_output <= aw_choose_output;
    end else if (ctl_write.awready) begin
      aw_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_grant) begin
      aw_request <= aw_choose_output ?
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
    end
  end

  assign ctl_write.awvalid = aw_valid && rst_n;
  assign ctl_write.awid = aw_request.id;
  assign ctl_write.awaddr = aw_request.address;
  assign ctl_write.awlen = aw_request.length;
  assign ctl_write.awsize = aw_request.size;
  assign ctl_write.awburst = aw_request.burst;

  // write data follows the order of granted bursts, one whole burst at a time
  logic [ORDER_DEPTH-1:0] order;
  logic [ORDER_POINTER_WIDTH-1:0] order_write;
  logic [ORDER_POINTER_WIDTH-1:0] order_read;
  logic [ORDER_POINTER_WIDTH:0] order_count;
  logic w_owner_valid;
  logic w_from_output;
  logic w_done;

  assign order_full = order_count == (ORDER_POINTER_WIDTH + 1)'(ORDER_DEPTH);
  assign w_owner_valid = order_count != '0;
  assign w_from_output = order[order_read];

  assign ctl_write.wvalid = w_owner_valid && rst_n &&
      (w_from_output ? output_write.wvalid : completion_write.wvalid);
  assign ctl_write.wdata = w_from_output ? output_write.wdata : completion_write.wdata;
  assign ctl_write.wstrb = w_from_output ? output_write.wstrb : completion_write.wstrb;
  assign ctl_write.wlast = w_from_output ? output_write.wlast : completion_write.wlast;
  assign completion_write.wready = enabled && w_owner_valid && !w_from_output && ctl_write.wready;
  assign output_write.wready = enabled && w_owner_valid && w_from_output && ctl_write.wready;
  assign w_done = ctl_write.wvalid && ctl_write.wready && ctl_write.wlast;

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

  // write responses by id
  logic b_to_completion;

  assign b_to_completion = ctl_write.bid == CTL_ID_COMPLETION;
  assign ctl_write.bready = enabled && rst_n &&
      (b_to_completion ? completion_write.bready : output_write.bready);

  assign completion_write.bvalid = ctl_write.bvalid && b_to_completion;
  assign completion_write.bid = ctl_write.bid;
  assign completion_write.bresp = ctl_write.bresp;
  assign output_write.bvalid = ctl_write.bvalid && !b_to_completion;
  assign output_write.bid = ctl_write.bid;
  assign output_write.bresp = ctl_write.bresp;

  // transactions accepted and not yet answered
  logic [COUNT_WIDTH-1:0] reads_open;
  logic [COUNT_WIDTH-1:0] writes_open;
  logic read_answered;
  logic write_answered;

  assign read_answered  = ctl_read.rvalid && ctl_read.rready && ctl_read.rlast;
  assign write_answered = ctl_write.bvalid && ctl_write.bready;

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
