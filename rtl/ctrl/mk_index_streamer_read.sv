module mk_index_streamer_read
  import mk_pkg::*;
#(
    parameter int unsigned STREAMS = 3,
    parameter axi_id_t STREAM_ID[STREAMS] = '{CTL_ID_OFFSET, CTL_ID_INDEX, CTL_ID_WEIGHT},
    parameter int unsigned OUTSTANDING_WIDTH = 6
) (
    input logic clk,
    input logic rst_n,
    input logic enabled,

    mk_axi_read_if.manager array_read,

    // burst requests of the fetch streams
    input  logic     [STREAMS-1:0] request_valid,
    output logic     [STREAMS-1:0] request_ready,
    input  address_t               request_address[STREAMS],
    input  logic     [        7:0] request_length [STREAMS],
    input  slot_t                  request_slot   [STREAMS],
    output logic     [STREAMS-1:0] reserve,
    output logic     [        4:0] reserve_beats,

    // beat positions from the fetch streams
    input address_t       beat_address[STREAMS],
    input slot_t          beat_slot   [STREAMS],
    input logic     [2:0] beat_first  [STREAMS],
    input logic     [3:0] beat_end    [STREAMS],

    input logic [JOB_SLOTS-1:0] stop,

    // registered read data
    output logic                          array_beat_valid,
    output logic     [CTL_DATA_WIDTH-1:0] array_beat_data,
    output logic                          array_beat_error,
    output logic                          array_beat_last,
    output logic                          beat_known,
    output logic     [       STREAMS-1:0] beat_valid,
    output slot_t                         arrived_slot,
    output logic     [               2:0] arrived_first,
    output logic     [               3:0] arrived_end,
    output address_t                      arrived_address,
    output logic                          arrived_stopped,
    output logic                          array_error,

    // reads in flight
    output logic [OUTSTANDING_WIDTH-1:0] in_flight  [JOB_SLOTS],
    output logic                         outstanding
);

  // read address channel, round robin over the streams
  logic ar_valid;
  axi_id_t ar_id;
  address_t ar_address;
  logic [7:0] ar_length;
  logic ar_free;
  logic [1:0] ar_priority;
  logic [1:0] chosen;
  logic chosen_valid;

  assign ar_free = !ar_valid || array_read.arready;

  always_comb begin
    chosen = ar_priority;
    chosen_valid = 1'b0;
    for (int step = STREAMS - 1; step >= 0; step--) begin
      logic [2:0] candidate;
      candidate = 3'(ar_priority) + 3'(step);
      if (candidate >= 3'(STREAMS)) candidate -= 3'(STREAMS);
      if (request_valid[candidate[1:0]]) begin
        chosen = candidate[1:0];
        chosen_valid = 1'b1;
      end
    end
  end

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_grant
    assign request_ready[stream] = ar_free && chosen_valid && chosen == 2'(stream);
    assign reserve[stream] = request_ready[stream] && request_valid[stream];
  end

  assign reserve_beats = 5'(request_length[chosen]) + 5'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      ar_priority <= '0;
    end else if (ar_free) begin
      ar_valid <= chosen_valid;
      if (chosen_valid) ar_priority <= chosen == 2'(STREAMS - 1) ? 2'd0 : chosen + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_free && chosen_valid) begin
      ar_id <= STREAM_ID[chosen];
      ar_address <= request_address[chosen];
      ar_length <= request_length[chosen];
    end
  end

  assign array_read.arvalid = ar_valid;
  assign array_read.arid = ar_id;
  assign array_read.araddr = ar_address;
  assign array_read.arlen = ar_length;
  assign array_read.arsize = 3'($clog2(CTL_BEAT_BYTES));
  assign array_read.arburst = AXI_BURST_INCR;

  // read data, registered on arrival
  axi_id_t array_beat_id;

  assign array_read.rready = enabled;

  always_ff @(posedge clk) begin
    if (!rst_n) array_beat_valid <= 1'b0;
    else array_beat_valid <= array_read.rvalid && array_read.rready;
  end

  always_ff @(posedge clk) begin
    if (array_read.rvalid) begin
      array_beat_id <= array_read.rid;
      array_beat_data <= array_read.rdata;
      array_beat_error <= array_read.rresp[1];
      array_beat_last <= array_read.rlast;
    end
  end

  // stream of the beat
  logic [STREAMS-1:0] beat_stream;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      beat_stream[stream] = array_beat_id == STREAM_ID[stream];
    end
  end

  assign beat_known = |beat_stream;
  assign beat_valid = array_beat_valid ? beat_stream : '0;

  always_comb begin
    arrived_slot = beat_slot[0];
    arrived_first = beat_first[0];
    arrived_end = beat_end[0];
    arrived_address = beat_address[0];
    for (int stream = 1; stream < STREAMS; stream++) begin
      if (beat_stream[stream]) begin
        arrived_slot = beat_slot[stream];
        arrived_first = beat_first[stream];
        arrived_end = beat_end[stream];
        arrived_address = beat_address[stream];
      end
    end
  end

  assign arrived_stopped = stop[arrived_slot];
  assign array_error = array_beat_valid && beat_known && array_beat_error && !arrived_stopped;

  // reads in flight per slot
  slot_t granted_slot;
  logic  burst_end;

  assign granted_slot = request_slot[chosen];
  assign burst_end = array_beat_valid && beat_known && array_beat_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < JOB_SLOTS; slot++) in_flight[slot] <= '0;
    end else begin
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        in_flight[slot] <= in_flight[slot] +
            OUTSTANDING_WIDTH'(|reserve && granted_slot == slot_t'(slot)) -
            OUTSTANDING_WIDTH'(burst_end && arrived_slot == slot_t'(slot));
      end
    end
  end

  always_comb begin
    outstanding = 1'b0;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      if (in_flight[slot] != '0) outstanding = 1'b1;
    end
  end

endmodule
