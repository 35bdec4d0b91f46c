module mk_index_streamer_fetch
  import mk_pkg::*;
#(
    parameter int unsigned BURSTS = 16,
    parameter int unsigned CREDIT_WIDTH = 9,
    localparam int unsigned BURST_POINTER_WIDTH = $clog2(BURSTS)
) (
    input logic clk,
    input logic rst_n,

    // job at this stream's place in the job order
    input  logic            job_valid,
    input  slot_t           job_slot,
    input  logic            job_skip,
    input  logic            job_stop,
    input  address_t        job_base,
    input  logic            job_wide,
    input  logic            job_start_known,
    input  logic     [63:0] job_start,
    input  logic     [63:0] job_limit,
    input  logic            job_final,
    output logic            job_done,

    // free beats in the read-data buffer
    input logic [CREDIT_WIDTH-1:0] credits,

    // burst request
    output logic           request_valid,
    input  logic           request_ready,
    output address_t       request_address,
    output logic     [7:0] request_length,
    output slot_t          request_slot,

    // returning beats, in request order
    input  logic           beat_valid,
    input  logic           beat_last,
    output slot_t          beat_slot,
    output logic     [2:0] beat_first,
    output logic     [3:0] beat_end,
    output address_t       beat_address,
    output logic           beat_job_first,
    output logic           beat_job_last
);

  localparam int unsigned MAX_BURST_BEATS = 16;
  localparam int unsigned REMAINING_MAX = 255;

  typedef enum logic [1:0] {
    FETCH_LOAD,
    FETCH_MEASURE,
    FETCH_SIZE,
    FETCH_REQUEST
  } fetch_state_e;

  typedef struct packed {
    slot_t      slot;
    logic [2:0] first;
    logic [3:0] last_end;
    logic [3:0] last_beat;
    address_t   address;
    logic       job_first;
    logic       job_last;
  } burst_t;

  fetch_state_e state;
  logic [63:0] position;
  address_t address;
  logic first_burst;

  logic [7:0] remaining;
  logic remaining_exact;
  logic final_seen;

  logic [2:0] burst_first;
  logic [3:0] burst_end_word;
  logic [3:0] burst_last_beat;
  logic [9:0] burst_bytes;
  logic [7:0] burst_entries;
  logic burst_job_last;

  burst_t bursts[BURSTS];
  logic [BURST_POINTER_WIDTH-1:0] burst_write;
  logic [BURST_POINTER_WIDTH-1:0] burst_read;
  logic [BURST_POINTER_WIDTH:0] burst_count;
  logic [3:0] beat_index;

  // the limit and its final flag are sampled together, a cycle ahead of the
  // subtract, to keep the slot multiplexers out of the 64-bit carry path
  logic [63:0] limit_sample;
  logic final_sample;
  logic [63:0] difference;

  always_ff @(posedge clk) begin
    limit_sample <= job_limit;
    final_sample <= job_final;
  end

  assign difference = limit_sample - position;

  // burst sizing
  logic        idle;
  logic [ 1:0] shift;
  logic [ 4:0] offset;
  logic [ 7:0] boundary_beats;
  logic [ 4:0] window_beats;
  logic [10:0] available;
  logic [11:0] span;
  logic [ 9:0] window;
  logic [11:0] burst_end;
  logic [ 4:0] size_beats;
  logic [ 9:0] size_bytes;
  logic        size_ready;

  assign idle = burst_count == '0;
  assign shift = job_wide ? 2'd3 : 2'd2;
  assign offset = address[4:0];
  assign boundary_beats = 8'd128 - {1'b0, address[11:5]};
  assign window_beats = boundary_beats > 8'(MAX_BURST_BEATS) ? 5'(MAX_BURST_BEATS) :
      boundary_beats[4:0];
  assign available = {3'b000, remaining} << shift;
  assign span = {7'd0, offset} + {1'b0, available};
  assign window = {window_beats, 5'd0};

  // a burst that stops short of its window ends on a beat boundary unless
  // this is the end of the job or nothing else is in flight, so that each beat
  // is read once while the limit grows in small steps
  always_comb begin
    if (span >= {2'b00, window}) burst_end = {2'b00, window};
    else if (final_seen || idle) burst_end = span;
    else burst_end = {span[11:5], 5'd0};
  end

  assign size_beats = 5'((burst_end + 12'd31) >> 5);
  assign size_bytes = 10'(burst_end - {7'd0, offset});
  assign size_ready = burst_end > {7'd0, offset} && 32'(size_beats) <= 32'(credits) &&
      32'(burst_count) < BURSTS;

  // job sequencing
  always_comb begin
    job_done = 1'b0;
    case (state)
      FETCH_LOAD: job_done = job_valid && (job_skip || job_stop);
      FETCH_MEASURE: job_done = job_stop;
      FETCH_SIZE: job_done = job_stop || (remaining == '0 && final_seen);
      FETCH_REQUEST: job_done = job_stop;
      default: job_done = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FETCH_LOAD;
    end else begin
      case (state)
        FETCH_LOAD: begin
          if (job_valid && !job_skip && !job_stop && job_start_known) state <= FETCH_MEASURE;
        end
        FETCH_MEASURE: state <= job_stop ? FETCH_LOAD : FETCH_SIZE;
        FETCH_SIZE: begin
          if (job_done) state <= FETCH_LOAD;
          else if (remaining != '0 && size_ready) state <= FETCH_REQUEST;
          else state <= FETCH_MEASURE;
        end
        FETCH_REQUEST: begin
          if (job_stop) state <= FETCH_LOAD;
          else if (request_ready) state <= FETCH_MEASURE;
        end
        default: state <= FETCH_LOAD;
      endcase
    end
  end

  // position and burst registers
  always_ff @(posedge clk) begin
    case (state)
      FETCH_LOAD: begin
        position <= job_start;
        address <= job_base + ADDR_WIDTH'(job_start << shift);
        first_burst <= 1'b1;
      end
      FETCH_MEASURE: begin
        remaining <= |difference[63:8] ? 8'(REMAINING_MAX) : difference[7:0];
        remaining_exact <= ~|difference[63:8];
        final_seen <= final_sample;
      end
      FETCH_SIZE: begin
        burst_first <= offset[4:2];
        burst_end_word <= 4'((burst_end - {2'b00, size_beats - 5'd1, 5'd0}) >> 2);
        burst_last_beat <= 4'(size_beats - 5'd1);
        burst_bytes <= size_bytes;
        burst_entries <= 8'(size_bytes >> shift);
        burst_job_last <= final_seen && remaining_exact && 8'(size_bytes >> shift) == remaining;
      end
      FETCH_REQUEST: begin
        if (request_ready) begin
          position <= position + 64'(burst_entries);
          address <= address + ADDR_WIDTH'(burst_bytes);
          first_burst <= 1'b0;
        end
      end
      default: ;
    endcase
  end

  assign request_valid = state == FETCH_REQUEST && !job_stop;
  assign request_address = {address[ADDR_WIDTH-1:5], 5'd0};
  assign request_length = {4'd0, burst_last_beat};
  assign request_slot = job_slot;

  // bursts in flight
  logic push;
  logic pop;

  assign push = request_valid && request_ready;
  assign pop  = beat_valid && beat_last;

  always_ff @(posedge clk) begin
    if (push) begin
      bursts[burst_write] <= '{
          slot: job_slot,
          first: burst_first,
          last_end: burst_end_word,
          last_beat: burst_last_beat,
          address: request_address,
          job_first: first_burst,
          job_last: burst_job_last
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_write <= '0;
      burst_read  <= '0;
      burst_count <= '0;
      beat_index  <= '0;
    end else begin
      if (push) burst_write <= burst_write + 1'b1;
      if (pop) burst_read <= burst_read + 1'b1;
      burst_count <= burst_count + (BURST_POINTER_WIDTH + 1)'(push) -
          (BURST_POINTER_WIDTH + 1)'(pop);
      if (beat_valid) beat_index <= beat_last ? '0 : beat_index + 1'b1;
    end
  end

  // per-beat view of the oldest burst
  burst_t head;

  assign head = bursts[burst_read];
  assign beat_slot = head.slot;
  assign beat_first = beat_index == '0 ? head.first : 3'd0;
  assign beat_end = beat_index == head.last_beat ? head.last_end : 4'd8;
  assign beat_address = head.address;
  assign beat_job_first = head.job_first && beat_index == '0;
  assign beat_job_last = head.job_last && beat_index == head.last_beat;

endmodule
