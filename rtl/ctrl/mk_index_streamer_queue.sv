module mk_index_streamer_queue
  import mk_pkg::*;
#(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned LANE_BITS = 32,
    parameter bit WIDE = 1'b0,
    parameter bit COMPARE = 1'b0,
    localparam int unsigned ENTRY_BITS = WIDE ? 2 * LANE_BITS : LANE_BITS,
    localparam int unsigned CREDIT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // space for beats not yet returned
    output logic [CREDIT_WIDTH-1:0] credits,
    input  logic                    reserve_valid,
    input  logic [             4:0] reserve_beats,
    input  logic                    release_valid,

    // beats, lanes [write_first, write_end) valid
    input logic                    write_valid,
    input logic  [8*LANE_BITS-1:0] write_data,
    input logic  [            2:0] write_first,
    input logic  [            3:0] write_end,
    input logic                    write_wide,
    input slot_t                   write_slot,

    // oldest entries
    output logic [1:0]                 head_count,
    output logic [1:0][ENTRY_BITS-1:0] head_entry,
    output logic [1:0]                 head_flag,
    input  logic [1:0]                 pop,

    input logic [JOB_SLOTS-1:0] discard,

    // the bound and the wide flag matter only to the index queue
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [JOB_SLOTS-1:0][ROW_COUNT_WIDTH-1:0] bound,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [JOB_SLOTS-1:0] drained
);

  localparam int unsigned BEAT_LANES = 8;
  localparam int unsigned ADDRESS_WIDTH = $clog2(DEPTH);
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned FIFO_POINTER_WIDTH = $clog2(FIFO_DEPTH);

  typedef struct packed {
    logic wide;
    slot_t slot;
    logic [2:0] first;
    logic [3:0] last_end;
    logic [8*LANE_BITS-1:0] data;
  } word_t;

  typedef struct packed {
    logic [ENTRY_BITS-1:0] value;
    logic flag;
    slot_t slot;
  } entry_t;

  localparam int unsigned WORD_BITS = $bits(word_t);

  // beat store
  logic [ADDRESS_WIDTH-1:0] ram_write_pointer;
  logic [ADDRESS_WIDTH-1:0] ram_read_pointer;
  logic [ADDRESS_WIDTH:0] ram_count;
  logic [CREDIT_WIDTH-1:0] free;
  logic read_issue;
  logic read_pending;
  word_t write_word;

  /* verilator lint_off UNUSEDSIGNAL */
  word_t beat;
  /* verilator lint_on UNUSEDSIGNAL */

  entry_t fifo[FIFO_DEPTH];
  logic [FIFO_POINTER_WIDTH-1:0] fifo_write;
  logic [FIFO_POINTER_WIDTH-1:0] fifo_read;
  logic [FIFO_POINTER_WIDTH:0] fifo_count;

  assign write_word = '{
          wide: write_wide,
          slot: write_slot,
          first: write_first,
          last_end: write_end,
          data: write_data
      };

  mk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_BITS),
      .MASK_WIDTH(1)
  ) u_ram (
      .clk(clk),
      .read_enable(read_issue),
      .read_address(ram_read_pointer),
      .read_data(beat),
      .write_enable(write_valid),
      .write_address(ram_write_pointer),
      .write_data(write_word),
      .write_mask(1'b1)
  );

  // a beat adds up to eight entries, so a read is started only when the fifo
  // can take this beat and the one already on its way
  assign read_issue = ram_count != '0 &&
      (read_pending ? fifo_count == '0 : 32'(fifo_count) <= FIFO_DEPTH - BEAT_LANES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_write_pointer <= '0;
      ram_read_pointer <= '0;
      ram_count <= '0;
      free <= CREDIT_WIDTH'(DEPTH);
      read_pending <= 1'b0;
    end else begin
      if (write_valid) ram_write_pointer <= ram_write_pointer + 1'b1;
      if (read_issue) ram_read_pointer <= ram_read_pointer + 1'b1;
      ram_count <= ram_count + (ADDRESS_WIDTH + 1)'(write_valid) - (ADDRESS_WIDTH + 1)'(read_issue);
      free <= free - (reserve_valid ? CREDIT_WIDTH'(reserve_beats) : '0) +
          CREDIT_WIDTH'(release_valid) + CREDIT_WIDTH'(read_issue);
      read_pending <= read_issue;
    end
  end

  assign credits = free;

  // lanes of the beat leaving the store
  logic [BEAT_LANES-1:0][ENTRY_BITS-1:0] lane_value;
  logic [BEAT_LANES-1:0] lane_flag;

  for (genvar lane = 0; lane < BEAT_LANES; lane++) begin : g_lane
    if (WIDE) begin : g_wide
      if (lane < BEAT_LANES / 2) begin : g_pair
        assign lane_value[lane] = beat.wide ? beat.data[2*LANE_BITS*lane+:2*LANE_BITS] :
            ENTRY_BITS'(beat.data[LANE_BITS*lane+:LANE_BITS]);
      end else begin : g_single
        assign lane_value[lane] = ENTRY_BITS'(beat.data[LANE_BITS*lane+:LANE_BITS]);
      end
    end else begin : g_narrow
      assign lane_value[lane] = beat.data[LANE_BITS*lane+:LANE_BITS];
    end

    if (COMPARE) begin : g_compare
      assign lane_flag[lane] = 64'(lane_value[lane]) >= 64'(bound[beat.slot]);
    end else begin : g_no_compare
      assign lane_flag[lane] = 1'b0;
    end
  end

  // entry fifo
  logic keep_beat;
  logic [3:0] write_count;
  entry_t head0;
  entry_t head1;
  logic head_discard;
  logic [1:0] discard_pop;
  logic [1:0] total_pop;

  assign keep_beat   = read_pending && !discard[beat.slot];
  assign write_count = keep_beat ? beat.last_end - {1'b0, beat.first} : 4'd0;

  for (genvar index = 0; index < FIFO_DEPTH; index++) begin : g_fifo
    logic [FIFO_POINTER_WIDTH-1:0] distance;
    logic [2:0] lane;

    assign distance = FIFO_POINTER_WIDTH'(index) - fifo_write;
    assign lane = beat.first + distance[2:0];

    always_ff @(posedge clk) begin
      if ({1'b0, distance} < 5'(write_count)) begin
        fifo[index] <= '{value: lane_value[lane], flag: lane_flag[lane], slot: beat.slot};
      end
    end
  end

  assign head0 = fifo[fifo_read];
  assign head1 = fifo[fifo_read+1'b1];
  assign head_discard = fifo_count != '0 && discard[head0.slot];

  always_comb begin
    discard_pop = 2'd0;
    if (head_discard) discard_pop = fifo_count >= 2 && discard[head1.slot] ? 2'd2 : 2'd1;
  end

  always_comb begin
    if (fifo_count == '0 || head_discard) head_count = 2'd0;
    else if (fifo_count == 1 || head1.slot != head0.slot) head_count = 2'd1;
    else head_count = 2'd2;
  end

  assign total_pop = discard_pop | pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_write <= '0;
      fifo_read  <= '0;
      fifo_count <= '0;
    end else begin
      fifo_write <= fifo_write + FIFO_POINTER_WIDTH'(write_count);
      fifo_read <= fifo_read + FIFO_POINTER_WIDTH'(total_pop);
      fifo_count <= fifo_count + (FIFO_POINTER_WIDTH + 1)'(write_count) -
          (FIFO_POINTER_WIDTH + 1)'(total_pop);
    end
  end

  assign head_entry[0] = head0.value;
  assign head_entry[1] = head1.value;
  assign head_flag[0]  = head0.flag;
  assign head_flag[1]  = head1.flag;

  // nothing of a slot is left once the oldest entry belongs to a later job
  logic empty;

  assign empty = ram_count == '0 && !read_pending && fifo_count == '0;

  for (genvar slot = 0; slot < JOB_SLOTS; slot++) begin : g_drained
    assign drained[slot] = empty || (fifo_count != '0 && head0.slot != slot_t'(slot));
  end

endmodule
