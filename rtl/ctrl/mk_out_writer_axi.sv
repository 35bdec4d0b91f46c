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
  localparam int unsigned BURST_COUNT_WIDTH = $clog2(BURST_QUEUE_DEPTH + 1);
  // a burst of three beats every three cycles against a 264-cycle response latency
  localparam int unsigned RESPONSE_QUEUE_DEPTH = 128;
  localparam int unsigned RESPONSE_POINTER_WIDTH = $clog2(RESPONSE_QUEUE_DEPTH);
  localparam int unsigned MAX_BURST_BEATS = 16;
  localparam int unsigned BEATS_WIDTH = 8;
  localparam int unsigned BEAT_ADDRESS_WIDTH = ADDR_WIDTH - 5;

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

  // the burst address is kept apart in a ram, read only for the log of an error response
  typedef struct packed {
    slot_t slot;
    logic  last;
    logic  marker;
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
  logic decide_ready;
  beats_t burst_beats;
  beats_t boundary_beats;
  logic decide;
  logic bag_end;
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

  // An address is offered from the bag state and its burst decided at the handshake, so the offer
  // falls as soon as its job shows aborted. The control manager takes it only into a slice that is
  // empty or sends its address, so none of an aborted job waits there. The next bag loads as the last
  // burst of a bag is decided.
  assign burst_room = !burst_full;
  assign response_room = !response_full;
  assign decide_ready = bag_loaded && burst_room && response_room;
  assign abort_now = dropping || jobs.aborted[current_slot];
  assign decide = decide_ready && (abort_now || output_write.awready);
  assign bag_end = decide && burst_beats == beats_left;
  assign bag_queue_pop = bag_queue_valid && (!bag_loaded || bag_end);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bag_loaded <= 1'b0;
      dropping   <= 1'b0;
    end else if (bag_queue_pop) begin
      bag_loaded <= 1'b1;
      dropping   <= 1'b0;
    end else if (decide) begin
      if (abort_now) dropping <= 1'b1;
      if (bag_end) bag_loaded <= 1'b0;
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
  assign aw_pending = decide_ready && !abort_now;
  assign output_write.awvalid = aw_pending;
  assign output_write.awaddr = current_address;
  assign output_write.awlen = burst_beats - 1'b1;
  assign output_write.awid = CTL_ID_OUTPUT;
  assign output_write.awsize = 3'd5;
  assign output_write.awburst = AXI_BURST_INCR;

  // both queues take a burst when it is decided, in address order
  assign burst_push = decide;
  assign burst_push_entry = '{beats: burst_beats, drop: abort_now};
  assign response_push = decide && !dropping;
  assign response_push_entry = '{slot: current_slot, last: bag_end, marker: abort_now};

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


  // write channel, where the data of an issued burst follows its address
  logic [BURST_COUNT_WIDTH-1:0] addressed;
  logic burst_addressed;

  assign burst_addressed = addressed != '0;
  assign burst_beat_last = beat_count == burst_head.beats - 1'b1;
  assign output_write.wvalid = burst_valid && !burst_head.drop && burst_addressed && beat_valid;
  assign output_write.wdata = beat_data;
  assign output_write.wstrb = beat_strobe;
  assign output_write.wlast = burst_beat_last;
  assign beat_pop = burst_valid && beat_valid &&
      (burst_head.drop || burst_addressed && output_write.wready);
  assign burst_pop = beat_pop && burst_beat_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addressed <= '0;
    end else begin
      addressed <= addressed + BURST_COUNT_WIDTH'(output_write.awvalid && output_write.awready) -
          BURST_COUNT_WIDTH'(burst_pop && !burst_head.drop);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= '0;
    end else if (beat_pop) begin
      beat_count <= burst_beat_last ? '0 : beat_count + 1'b1;
    end
  end

  // response channel, in issue order on one id
  logic [RESPONSE_POINTER_WIDTH-1:0] response_write;
  logic [RESPONSE_POINTER_WIDTH-1:0] response_read;
  logic [BEAT_ADDRESS_WIDTH-1:0] error_beat_address;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_write <= '0;
      response_read  <= '0;
    end else begin
      if (response_push) response_write <= response_write + 1'b1;
      if (response_pop) response_read <= response_read + 1'b1;
    end
  end

  mk_ram_1r1w #(
      .DEPTH(RESPONSE_QUEUE_DEPTH),
      .WIDTH(BEAT_ADDRESS_WIDTH),
      .MASK_WIDTH(1)
  ) response_addresses (
      .clk(clk),
      .read_enable(response_error),
      .read_address(response_read),
      .read_data(error_beat_address),
      .write_enable(response_push),
      .write_address(response_write),
      .write_data(current_address[ADDR_WIDTH-1:5]),
      .write_mask(1'b1)
  );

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
    events.port_done = '0;
    if (response_pop) begin
      if (response_head.marker) begin
        events.bags_discarded[response_head.slot] = 1;
      end else if (response_head.last) begin
        events.bags_written[response_head.slot] = 1;
      end
      events.write_error[response_head.slot] = response_error;
    end
  end

  // the log entry follows the address read by a cycle
  logic log_pending;
  seq_t log_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_pending <= 1'b0;
      log.valid   <= 1'b0;
    end else begin
      log_pending <= response_error;
      log.valid   <= log_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (response_error) log_seq <= jobs.job[response_head.slot].seq;
    if (log_pending) begin
      log.entry.code <= LOG_WRITE;
      log.entry.source <= SOURCE_WRITER;
      log.entry.seq <= log_seq;
      log.entry.detail <= 64'({error_beat_address, 5'b00000});
    end
  end

  assign outstanding = response_valid || aw_pending || log_pending;

endmodule
