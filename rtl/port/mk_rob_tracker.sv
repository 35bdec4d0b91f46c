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

    // runs of beats to read, each within one row
    input  logic                          push_valid,
    input  logic [       ENTRY_WIDTH-1:0] push_entry,
    input  logic [BEAT_ADDRESS_WIDTH-1:0] push_beat_address,
    input  logic [       BEATS_WIDTH-1:0] push_beats,
    input  logic [  BEAT_INDEX_WIDTH-1:0] push_slot,
    input  logic                          push_quantized,
    input  logic [                   7:0] push_tail_beat,
    input  logic [                   5:0] push_tail_shift,
    output logic                          push_ready,

    mk_axi_read_if.manager axi,

    // cache reservations of missed beats, by beat slot
    input logic                                         reserve_valid,
    input logic                  [BEAT_INDEX_WIDTH-1:0] reserve_slot,
    input mk_pkg::cache_way_t                           reserve_way,
    input mk_pkg::line_address_t                        reserve_line,

    // returned beats towards the beat buffer write port
    output logic                              write_valid,
    input  logic                              write_ready,
    output logic [           ENTRY_WIDTH-1:0] write_entry,
    output logic [      BEAT_INDEX_WIDTH-1:0] write_slot,
    output logic [mk_pkg::ROW_DATA_WIDTH-1:0] write_data,
    output logic                              write_error,
    output logic                              write_tail_first,
    output logic                              write_tail_second,
    output logic [                       5:0] write_tail_shift,

    // fills of reserved lines
    output logic                                               fill_valid,
    input  logic                                               fill_ready,
    output mk_pkg::line_address_t                              fill_line,
    output mk_pkg::cache_way_t                                 fill_way,
    output logic                                               fill_error,
    output logic                  [mk_pkg::ROW_DATA_WIDTH-1:0] fill_data,

    output logic busy
);

  import mk_pkg::*;

  localparam int unsigned ID_WIDTH = IDS > 1 ? $clog2(IDS) : 1;
  localparam int unsigned DEPTH_WIDTH = READS_PER_ID > 1 ? $clog2(READS_PER_ID) : 1;
  localparam int unsigned COUNT_WIDTH = $clog2(READS_PER_ID + 1);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_WIDTH = $clog2(QUEUE_DEPTH);
  localparam int unsigned PAGE_BEATS = 4096 / ROW_BEAT_BYTES;
  localparam int unsigned RESERVE_WIDTH = LINE_ADDR_WIDTH + CACHE_WAY_WIDTH;
  localparam int unsigned FILL_DEPTH = 4;
  localparam int unsigned FILL_WIDTH = $clog2(FILL_DEPTH);

  if (IDS != 2 ** ID_WIDTH || READS_PER_ID != 2 ** DEPTH_WIDTH) begin : g_size_check
    $error("IDS and READS_PER_ID must be powers of two");
  end

  // row queue
  // tail_beat is the tail's first beat counted from the run start, negative when the tail began
  // before the run
  typedef struct packed {
    logic [ENTRY_WIDTH-1:0] entry;
    logic [BEAT_ADDRESS_WIDTH-1:0] beat_address;
    logic [BEATS_WIDTH-1:0] beats;
    logic [BEAT_INDEX_WIDTH-1:0] slot;
    logic quantized;
    logic [7:0] tail_beat;
    logic [5:0] tail_shift;
  } row_t;

  // tail_beat is the tail's beat within the burst plus one, so 0 means the tail began on the last
  // beat of the burst before, and 8'h80 marks a run without a tail
  typedef struct packed {
    logic [ENTRY_WIDTH-1:0] entry;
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
  assign burst.slot = head.slot + BEAT_INDEX_WIDTH'(burst_start);
  assign burst.last = 6'(burst_length - 1'b1);
  assign burst.tail_beat = head.quantized ? head.tail_beat + 8'd1 - 8'(burst_start) : 8'h80;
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

  // r channel fifo
  // rready comes from the registered count alone, so it never depends on rvalid, rid or on the
  // write port choice of the same cycle
  logic [1:0] r_count;
  logic r_write;
  logic r_read;
  axi_id_t r_id[2];
  logic [ROW_DATA_WIDTH-1:0] r_data[2];
  logic r_error[2];
  logic r_push;
  logic r_pop;
  logic r_valid;

  assign axi.rready = rst_n && r_count != 2'd2;
  assign r_push = axi.rvalid && axi.rready;
  assign r_valid = r_count != '0;

  always_ff @(posedge clk) begin
    if (r_push) begin
      r_id[r_write] <= axi.rid;
      r_data[r_write] <= axi.rdata;
      r_error[r_write] <= axi.rresp == AXI_RESP_SLVERR || axi.rresp == AXI_RESP_DECERR;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_count <= '0;
      r_write <= 1'b0;
      r_read  <= 1'b0;
    end else begin
      r_count <= r_count + 2'(r_push) - 2'(r_pop);
      if (r_push) r_write <= !r_write;
      if (r_pop) r_read <= !r_read;
    end
  end

  // burst of the oldest r beat
  logic [ID_WIDTH-1:0] beat_id;
  burst_t beat_burst;
  logic [5:0] beat_count;
  logic [7:0] beat_number;
  logic beat_last;
  logic [BEAT_INDEX_WIDTH-1:0] beat_slot;

  assign beat_id = ID_WIDTH'(r_id[r_read]);
  assign beat_burst = burst_table[{beat_id, fifo_read[beat_id]}];
  assign beat_count = received[beat_id];
  assign beat_number = 8'(beat_count);
  assign beat_last = beat_count == beat_burst.last;
  assign beat_slot = beat_burst.slot + BEAT_INDEX_WIDTH'(beat_count);

  logic [BEAT_SLOTS-1:0] reserved;

  // write request and fill
  // Every r beat waits for room in the fill queue, not only a reserved one, so that the write
  // request does not wait on the reservation lookup. A fill is pushed one cycle after its beat is
  // written, when the reserved way and line have been read.
  logic fill_space;
  logic write_done;
  logic fill_pending;
  logic fill_pending_error;
  logic [ROW_DATA_WIDTH-1:0] fill_pending_data;

  assign write_valid = r_valid && fill_space;
  assign write_done = write_valid && write_ready;
  assign r_pop = write_done;

  assign write_entry = beat_burst.entry;
  assign write_slot = beat_slot;
  assign write_data = r_data[r_read];
  assign write_error = r_error[r_read];
  assign write_tail_first = beat_number + 8'd1 == beat_burst.tail_beat;
  assign write_tail_second = beat_number == beat_burst.tail_beat;
  assign write_tail_shift = beat_burst.tail_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) fill_pending <= 1'b0;
    else fill_pending <= write_done && reserved[beat_slot];
  end

  always_ff @(posedge clk) begin
    if (write_done && reserved[beat_slot]) begin
      fill_pending_error <= r_error[r_read];
      fill_pending_data  <= r_data[r_read];
    end
  end

  // reservations
  logic [RESERVE_WIDTH-1:0] reserve_read_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      if (reserve_valid) reserved[reserve_slot] <= 1'b1;
      if (r_pop) reserved[beat_slot] <= 1'b0;
    end
  end

  mk_ram_1r1w #(
      .DEPTH(BEAT_SLOTS),
      .WIDTH(RESERVE_WIDTH),
      .MASK_WIDTH(1)
  ) u_reservations (
      .clk(clk),
      .read_enable(write_done && reserved[beat_slot]),
      .read_address(beat_slot),
      .read_data(reserve_read_data),
      .write_enable(reserve_valid),
      .write_address(reserve_slot),
      .write_data({reserve_line, reserve_way}),
      .write_mask(1'b1)
  );

  // fill queue, a full queue holds the r channel
  typedef struct packed {
    line_address_t line;
    cache_way_t way;
    logic error;
    logic [ROW_DATA_WIDTH-1:0] data;
  } fill_t;

  // Room is judged from the registered count and the fill still being read, so a queue of four
  // keeps r beats flowing at one a cycle while the cache takes one fill a cycle.
  fill_t fill_queue[FILL_DEPTH];
  logic [FILL_WIDTH:0] fill_count;
  logic [FILL_WIDTH-1:0] fill_write;
  logic [FILL_WIDTH-1:0] fill_read;
  logic fill_push;
  logic fill_pop;

  assign fill_space = fill_count + (FILL_WIDTH + 1)'(fill_pending) < (FILL_WIDTH + 1)'(FILL_DEPTH);
  assign fill_push  = fill_pending;
  assign fill_pop   = fill_valid && fill_ready;

  always_ff @(posedge clk) begin
    if (fill_push) begin
      fill_queue[fill_write] <= '{
          line: reserve_read_data[RESERVE_WIDTH-1:CACHE_WAY_WIDTH],
          way: reserve_read_data[CACHE_WAY_WIDTH-1:0],
          error: fill_pending_error,
          data: fill_pending_data
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_count <= '0;
      fill_write <= '0;
      fill_read  <= '0;
    end else begin
      fill_count <= fill_count + (FILL_WIDTH + 1)'(fill_push) - (FILL_WIDTH + 1)'(fill_pop);
      if (fill_push) fill_write <= fill_write + 1'b1;
      if (fill_pop) fill_read <= fill_read + 1'b1;
    end
  end

  assign fill_valid = fill_count != '0;
  assign fill_line  = fill_queue[fill_read].line;
  assign fill_way   = fill_queue[fill_read].way;
  assign fill_error = fill_queue[fill_read].error;
  assign fill_data  = fill_queue[fill_read].data;

  // per-id counts
  logic [IDS-1:0] id_push;
  logic [IDS-1:0] id_pop;
  logic [IDS-1:0] id_beat;

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      id_push[id] = ar_load && chosen_id == ID_WIDTH'(id);
      id_beat[id] = r_pop && beat_id == ID_WIDTH'(id);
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

  assign busy = r_valid || fill_pending || fill_valid || ar_valid || queue_count != '0 ||
      outstanding != '0;

endmodule
