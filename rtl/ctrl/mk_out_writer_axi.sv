module mk_out_writer_axi
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // bags in order of their beats
    input  logic            bag_valid,
    output logic            bag_ready,
    input  slot_t           bag_slot,
    input  address_t        bag_address,
    input  logic     [12:0] bag_length,

    mk_job_if.unit jobs,

    // aligned beats
    input  logic                      beat_valid,
    input  logic [CTL_DATA_WIDTH-1:0] beat_data,
    input  logic [CTL_BEAT_BYTES-1:0] beat_strobe,
    output logic                      beat_pop,

    mk_axi_write_if.manager output_write,
    mk_job_event_if.source events,
    mk_log_if.source log,
    output logic outstanding
);

  localparam int unsigned WRITE_BAG_DEPTH = 4;
  localparam int unsigned BURST_QUEUE_DEPTH = 4;
  localparam int unsigned RESPONSE_QUEUE_DEPTH = 16;
  localparam int unsigned MAX_BURST_BEATS = 16;
  localparam int unsigned BEATS_WIDTH = 8;

  typedef logic [BEATS_WIDTH-1:0] beats_t;

  typedef struct packed {
    slot_t slot;
    address_t address;
    logic [12:0] length;
  } bag_entry_t;

  typedef struct packed {
    beats_t beats;
    logic   drop;
  } burst_entry_t;

  typedef struct packed {
    slot_t slot;
    logic last;
    logic marker;
    address_t address;
  } response_entry_t;

  // bag queue
  logic bag_queue_valid;
  bag_entry_t bag_head;
  logic bag_queue_pop;
  logic bag_queue_room;

  // address side
  logic bag_loaded;
  slot_t current_slot;
  address_t current_address;
  beats_t beats_left;
  logic dropping;
  logic aw_pending;
  logic aw_last;
  beats_t burst_beats;
  beats_t boundary_beats;
  logic decide;
  logic abort_now;
  logic burst_push;
  burst_entry_t burst_push_entry;
  logic response_push;
  response_entry_t response_push_entry;
  logic burst_room;
  logic response_room;
  logic burst_full;
  logic response_full;
  logic bag_queue_full;

  // write side
  logic burst_valid;
  burst_entry_t burst_head;
  logic burst_pop;
  beats_t beat_count;
  logic burst_beat_last;

  // response side
  logic response_valid;
  response_entry_t response_head;
  logic response_pop;
  logic response_error;

  mk_fifo #(
      .DEPTH(WRITE_BAG_DEPTH),
      .WIDTH($bits(bag_entry_t))
  ) bag_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(bag_valid),
      .push_data({bag_slot, bag_address, bag_length}),
      .pop(bag_queue_pop),
      .pop_valid(bag_queue_valid),
      .pop_data(bag_head),
      .full(bag_queue_full)
  );

  assign bag_queue_room = !bag_queue_full;
  assign bag_ready = bag_queue_room;

  // burst sizing: 16 beats at most, never across 4 kb
  assign boundary_beats = beats_t'((13'h1000 - {1'b0, current_address[11:0]}) >> 5);

  always_comb begin
    burst_beats = beats_left;
    if (burst_beats > beats_t'(MAX_BURST_BEATS)) begin
      burst_beats = beats_t'(MAX_BURST_BEATS);
    end
    if (burst_beats > boundary_beats) begin
      burst_beats = boundary_beats;
    end
  end

  assign burst_room = !burst_full;
  assign response_room = !response_full;
  assign decide = bag_loaded && !aw_pending && burst_room && response_room;
  assign abort_now = dropping || jobs.aborted[current_slot];
  assign bag_queue_pop = !bag_loaded && bag_queue_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bag_loaded <= 1'b0;
      aw_pending <= 1'b0;
      dropping   <= 1'b0;
    end else begin
      if (bag_queue_pop) begin
        bag_loaded <= 1'b1;
        dropping   <= 1'b0;
      end else if (decide) begin
        if (abort_now) begin
          dropping <= 1'b1;
        end else begin
          aw_pending <= 1'b1;
        end
        if (burst_beats == beats_left) begin
          bag_loaded <= 1'b0;
        end
      end
      if (output_write.awvalid && output_write.awready) begin
        aw_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bag_queue_pop) begin
      current_slot <= bag_head.slot;
      current_address <= {bag_head.address[ADDR_WIDTH-1:5], 5'b00000};
      beats_left <= beats_t'(({8'd0, bag_head.length} + {16'd0, bag_head.address[4:0]} + 21'd31) >> 5);
    end else if (decide) begin
      current_address <= current_address + address_t'({burst_beats, 5'b00000});
      beats_left <= beats_left - burst_beats;
    end
  end

  // address channel
  always_ff @(posedge clk) begin
    if (decide && !abort_now) begin
      output_write.awaddr <= current_address;
      output_write.awlen <= burst_beats - 1'b1;
      aw_last <= burst_beats == beats_left;
    end
  end

  assign output_write.awvalid = aw_pending;
  assign output_write.awid = CTL_ID_OUTPUT;
  assign output_write.awsize = 3'd5;
  assign output_write.awburst = AXI_BURST_INCR;

  slot_t aw_slot;

  always_ff @(posedge clk) begin
    if (decide && !abort_now) begin
      aw_slot <= current_slot;
    end
  end

  // queue pushes: a dropped burst goes straight to the write side, an issued one on acceptance
  always_comb begin
    burst_push = 1'b0;
    burst_push_entry = '0;
    response_push = 1'b0;
    response_push_entry = '0;
    if (output_write.awvalid && output_write.awready) begin
      burst_push = 1'b1;
      burst_push_entry.beats = output_write.awlen + 1'b1;
      burst_push_entry.drop = 1'b0;
      response_push = 1'b1;
      response_push_entry.slot = aw_slot;
      response_push_entry.last = aw_last;
      response_push_entry.address = output_write.awaddr;
    end else if (decide && abort_now) begin
      burst_push = 1'b1;
      burst_push_entry.beats = burst_beats;
      burst_push_entry.drop = 1'b1;
      response_push = !dropping;
      response_push_entry.slot = current_slot;
      response_push_entry.marker = 1'b1;
    end
  end

  mk_fifo #(
      .DEPTH(BURST_QUEUE_DEPTH),
      .WIDTH($bits(burst_entry_t))
  ) burst_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(burst_push),
      .push_data(burst_push_entry),
      .pop(burst_pop),
      .pop_valid(burst_valid),
      .pop_data(burst_head),
      .full(burst_full)
  );


  // write channel
  assign burst_beat_last = beat_count == burst_head.beats - 1'b1;
  assign output_write.wvalid = burst_valid && !burst_head.drop && beat_valid;
  assign output_write.wdata = beat_data;
  assign output_write.wstrb = beat_strobe;
  assign output_write.wlast = burst_beat_last;
  assign beat_pop = burst_valid && beat_valid && (burst_head.drop || output_write.wready);
  assign burst_pop = beat_pop && burst_beat_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= '0;
    end else if (beat_pop) begin
      beat_count <= burst_beat_last ? '0 : beat_count + 1'b1;
    end
  end

  // response channel, in issue order on one id
  mk_fifo #(
      .DEPTH(RESPONSE_QUEUE_DEPTH),
      .WIDTH($bits(response_entry_t))
  ) response_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(response_push),
      .push_data(response_push_entry),
      .pop(response_pop),
      .pop_valid(response_valid),
      .pop_data(response_head),
      .full(response_full)
  );

  assign output_write.bready = response_valid && !response_head.marker;
  assign response_pop = response_valid && (response_head.marker || output_write.bvalid);
  assign response_error = output_write.bvalid && output_write.bready && output_write.bresp[1];

  always_comb begin
    events.bags_sent = '0;
    events.bags_discarded = '0;
    events.bags_written = '0;
    events.rows_flagged = '0;
    events.index_error = '0;
    events.read_error = '0;
    events.write_error = '0;
    events.stream_done = '0;
    events.offset_error = '0;
    events.array_error = '0;
    if (response_pop) begin
      if (response_head.marker) begin
        events.bags_discarded[response_head.slot] = 1;
      end else if (response_head.last) begin
        events.bags_written[response_head.slot] = 1;
      end
      events.write_error[response_head.slot] = response_error;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log.valid <= 1'b0;
    end else begin
      log.valid <= response_error;
    end
  end

  always_ff @(posedge clk) begin
    if (response_error) begin
      log.entry.code <= LOG_WRITE;
      log.entry.source <= SOURCE_WRITER;
      log.entry.seq <= jobs.job[response_head.slot].seq;
      log.entry.detail <= 64'(response_head.address);
    end
  end

  assign outstanding = response_valid || aw_pending;

endmodule
