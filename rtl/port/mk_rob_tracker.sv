module mk_rob_tracker #(
    parameter int unsigned ENTRIES = mk_pkg::ROB_ENTRIES,
    parameter int unsigned BEAT_SLOTS = mk_pkg::BEAT_SLOTS,
    parameter int unsigned IDS = mk_pkg::READ_IDS,
    parameter int unsigned READS_PER_ID = mk_pkg::READS_PER_ID,
    localparam int unsigned ENTRY_WIDTH = $clog2(ENTRIES),
    localparam int unsigned BEAT_INDEX_WIDTH = $clog2(BEAT_SLOTS),
    localparam int unsigned BEAT_ADDRESS_WIDTH = mk_pkg::ADDR_WIDTH - 6,
    localparam int unsigned BEATS_WIDTH = mk_pkg::ROW_BEATS_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // rows to read, in allocation order
    input  logic                          push_valid,
    input  logic [       ENTRY_WIDTH-1:0] push_entry,
    input  logic [BEAT_ADDRESS_WIDTH-1:0] push_beat_address,
    input  logic [       BEATS_WIDTH-1:0] push_beats,
    input  logic [  BEAT_INDEX_WIDTH-1:0] push_slot,
    input  logic                          push_quantized,
    input  logic [       BEATS_WIDTH-1:0] push_tail_beat,
    input  logic [                   5:0] push_tail_shift,
    output logic                          push_ready,

    mk_axi_read_if.manager axi,

    // returned beats towards the beat buffer write port
    output logic                              write_valid,
    output logic [           ENTRY_WIDTH-1:0] write_entry,
    output logic [      BEAT_INDEX_WIDTH-1:0] write_slot,
    output logic [mk_pkg::ROW_DATA_WIDTH-1:0] write_data,
    output logic                              write_error,
    output logic                              write_tail_first,
    output logic                              write_tail_second,
    output logic [                       5:0] write_tail_shift,
    output logic                              burst_done,
    output logic                              burst_part,

    output logic busy
);

  import mk_pkg::*;

  localparam int unsigned ID_WIDTH = IDS > 1 ? $clog2(IDS) : 1;
  localparam int unsigned DEPTH_WIDTH = READS_PER_ID > 1 ? $clog2(READS_PER_ID) : 1;
  localparam int unsigned COUNT_WIDTH = $clog2(READS_PER_ID + 1);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_WIDTH = $clog2(QUEUE_DEPTH);
  localparam int unsigned PAGE_BEATS = 4096 / ROW_BEAT_BYTES;

  if (IDS != 2 ** ID_WIDTH || READS_PER_ID != 2 ** DEPTH_WIDTH) begin : g_size_check
    $error("IDS and READS_PER_ID must be powers of two");
  end

  // row queue
  typedef struct packed {
    logic [ENTRY_WIDTH-1:0] entry;
    logic [BEAT_ADDRESS_WIDTH-1:0] beat_address;
    logic [BEATS_WIDTH-1:0] beats;
    logic [BEAT_INDEX_WIDTH-1:0] slot;
    logic quantized;
    logic [BEATS_WIDTH-1:0] tail_beat;
    logic [5:0] tail_shift;
  } row_t;

  // tail_beat is the tail's beat within the burst plus one, so 0 means the tail began on the last
  // beat of the burst before, and 8'h80 marks a row without a tail
  typedef struct packed {
    logic [ENTRY_WIDTH-1:0] entry;
    logic part;
    logic [BEAT_INDEX_WIDTH-1:0] slot;
    logic [5:0] last;
    logic [7:0] tail_beat;
    logic [5:0] tail_shift;
  } burst_t;

  row_t queue[QUEUE_DEPTH];
  logic [QUEUE_WIDTH-1:0] queue_write;
  logic [QUEUE_WIDTH-1:0] queue_read;
  logic [QUEUE_WIDTH:0] queue_count;
  logic queue_pop;

  assign push_ready = queue_count != (QUEUE_WIDTH + 1)'(QUEUE_DEPTH);

  always_ff @(posedge clk) begin
    if (push_valid && push_ready) begin
      queue[queue_write] <= '{
          entry: push_entry,
          beat_address: push_beat_address,
          beats: push_beats,
          slot: push_slot,
          quantized: push_quantized,
          tail_beat: push_tail_beat,
          tail_shift: push_tail_shift
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_write <= '0;
      queue_read  <= '0;
      queue_count <= '0;
    end else begin
      if (push_valid && push_ready) queue_write <= queue_write + 1'b1;
      if (queue_pop) queue_read <= queue_read + 1'b1;
      queue_count <= queue_count + (QUEUE_WIDTH + 1)'(push_valid && push_ready) -
          (QUEUE_WIDTH + 1)'(queue_pop);
    end
  end

  // burst former
  row_t head;
  logic part;
  logic [BEATS_WIDTH-1:0] page_room;
  logic split;
  logic [BEATS_WIDTH-1:0] first_length;
  logic [BEATS_WIDTH-1:0] burst_start;
  logic [BEATS_WIDTH-1:0] burst_length;
  burst_t burst;
  logic [BEAT_ADDRESS_WIDTH-1:0] burst_beat_address;

  assign head = queue[queue_read];
  assign page_room = BEATS_WIDTH'(PAGE_BEATS) - BEATS_WIDTH'(head.beat_address[5:0]);
  assign split = head.beats > page_room;
  assign first_length = split ? page_room : head.beats;
  assign burst_start = part ? first_length : '0;
  assign burst_length = part ? head.beats - first_length : first_length;
  assign burst_beat_address = head.beat_address + BEAT_ADDRESS_WIDTH'(burst_start);

  assign burst.entry = head.entry;
  assign burst.part = part;
  assign burst.slot = head.slot + BEAT_INDEX_WIDTH'(burst_start);
  assign burst.last = 6'(burst_length - 1'b1);
  assign burst.tail_beat = head.quantized ? 8'(head.tail_beat) + 8'd1 - 8'(burst_start) : 8'h80;
  assign burst.tail_shift = head.tail_shift;

  // id choice, round robin over ids with room
  logic [IDS-1:0][COUNT_WIDTH-1:0] outstanding;
  logic [IDS-1:0] eligible;
  logic [ID_WIDTH-1:0] next_id;
  logic [ID_WIDTH-1:0] chosen_id;
  logic id_found;
  logic ar_load;

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      eligible[id] = outstanding[id] != COUNT_WIDTH'(READS_PER_ID);
    end
  end

  always_comb begin
    chosen_id = '0;
    id_found  = 1'b0;
    for (int step = IDS - 1; step >= 0; step--) begin
      if (eligible[ID_WIDTH'(next_id+ID_WIDTH'(step))]) begin
        chosen_id = ID_WIDTH'(next_id + ID_WIDTH'(step));
        id_found  = 1'b1;
      end
    end
  end

  logic ar_valid;

  assign ar_load   = (!ar_valid || axi.arready) && queue_count != '0 && id_found;
  assign queue_pop = ar_load && (part || !split);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part <= 1'b0;
      next_id <= '0;
      ar_valid <= 1'b0;
    end else begin
      if (ar_load) begin
        part <= !part && split;
        next_id <= chosen_id + 1'b1;
      end
      if (ar_load) ar_valid <= 1'b1;
      else if (axi.arready) ar_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      axi.arid   <= axi_id_t'(chosen_id);
      axi.araddr <= {burst_beat_address, 6'b0};
      axi.arlen  <= 8'(burst_length - 1'b1);
    end
  end

  // the synchronous reset also masks the handshake outputs in its first cycle
  assign axi.arvalid = ar_valid && rst_n;
  assign axi.arsize  = 3'd6;
  assign axi.arburst = AXI_BURST_INCR;

  // per-id burst fifos
  burst_t burst_table[IDS*READS_PER_ID];
  logic [IDS-1:0][DEPTH_WIDTH-1:0] fifo_write;
  logic [IDS-1:0][DEPTH_WIDTH-1:0] fifo_read;
  logic [IDS-1:0][5:0] received;

  always_ff @(posedge clk) begin
    if (ar_load) burst_table[{chosen_id, fifo_write[chosen_id]}] <= burst;
  end

  // r channel register
  logic r_valid;
  axi_id_t r_id;
  logic [ROW_DATA_WIDTH-1:0] r_data;
  logic r_error;

  always_ff @(posedge clk) begin
    if (!rst_n) r_valid <= 1'b0;
    else r_valid <= axi.rvalid && axi.rready;
  end

  always_ff @(posedge clk) begin
    if (axi.rvalid && axi.rready) begin
      r_id <= axi.rid;
      r_data <= axi.rdata;
      r_error <= axi.rresp == AXI_RESP_SLVERR || axi.rresp == AXI_RESP_DECERR;
    end
  end

  assign axi.rready = rst_n;

  // beat placement
  logic [ID_WIDTH-1:0] beat_id;
  burst_t beat_burst;
  logic [5:0] beat_count;
  logic [7:0] beat_number;
  logic beat_last;

  assign beat_id = ID_WIDTH'(r_id);
  assign beat_burst = burst_table[{beat_id, fifo_read[beat_id]}];
  assign beat_count = received[beat_id];
  assign beat_number = 8'(beat_count);
  assign beat_last = beat_count == beat_burst.last;

  assign write_valid = r_valid;
  assign write_entry = beat_burst.entry;
  assign write_slot = beat_burst.slot + BEAT_INDEX_WIDTH'(beat_count);
  assign write_data = r_data;
  assign write_error = r_error;
  assign write_tail_first = beat_number + 8'd1 == beat_burst.tail_beat;
  assign write_tail_second = beat_number == beat_burst.tail_beat;
  assign write_tail_shift = beat_burst.tail_shift;
  assign burst_done = r_valid && beat_last;
  assign burst_part = beat_burst.part;

  // per-id counts
  logic [IDS-1:0] id_push;
  logic [IDS-1:0] id_pop;
  logic [IDS-1:0] id_beat;

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      id_push[id] = ar_load && chosen_id == ID_WIDTH'(id);
      id_beat[id] = r_valid && beat_id == ID_WIDTH'(id);
      id_pop[id]  = id_beat[id] && beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      fifo_write <= '0;
      fifo_read <= '0;
      received <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        outstanding[id] <= outstanding[id] + COUNT_WIDTH'(id_push[id]) - COUNT_WIDTH'(id_pop[id]);
        if (id_push[id]) fifo_write[id] <= fifo_write[id] + 1'b1;
        if (id_pop[id]) fifo_read[id] <= fifo_read[id] + 1'b1;
        if (id_beat[id]) received[id] <= beat_last ? '0 : beat_count + 1'b1;
      end
    end
  end

  assign busy = r_valid || ar_valid || queue_count != '0 || outstanding != '0;

endmodule
