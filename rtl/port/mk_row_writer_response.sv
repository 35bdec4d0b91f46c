module mk_row_writer_response
  import mk_pkg::*;
#(
    parameter int unsigned PORT_INDEX  = 0,
    parameter int unsigned ROWS_PER_ID = 4
) (
    input logic clk,
    input logic rst_n,

    // id for the next row, and the row whose first burst address is issued on it
    output logic     id_free,
    output axi_id_t  free_id,
    input  logic     allocate,
    input  closing_t allocate_closing,
    input  slot_t    allocate_slot,
    input  address_t allocate_address,
    input  logic     allocate_split,
    input  logic     allocate_momentum,
    input  address_t allocate_momentum_address,

    // row dropped without a write, never in a cycle with a response
    input logic     drop,
    input closing_t drop_closing,

    // write responses
    input logic    response_valid,
    input axi_id_t response_id,
    input logic    response_error,

    mk_job_if.unit jobs,
    mk_update_status_if.writer status,
    mk_job_event_if.source events,
    mk_log_if.source log,
    output logic row_written,
    output logic outstanding
);

  localparam int unsigned IDS = ROW_WRITE_IDS;
  localparam int unsigned RING_WIDTH = $clog2(ROWS_PER_ID);
  localparam int unsigned ROWS = IDS * ROWS_PER_ID;
  localparam int unsigned ROW_WIDTH = $clog2(ROWS);

  if (ROWS_PER_ID != 2 ** RING_WIDTH) begin : g_size_check
    $error("ROWS_PER_ID must be a power of two");
  end

  typedef logic [RING_WIDTH:0] ring_pointer_t;
  typedef logic [ROW_WIDTH-1:0] row_t;
  typedef logic [1:0] burst_count_t;

  // Rows of one id answer in issue order, so each id keeps a ring of its rows. A row's bursts
  // and its momentum write go out on one id and answer in that order.
  ring_pointer_t write_pointer[IDS];
  ring_pointer_t read_pointer[IDS];
  burst_count_t answered[IDS];
  logic [IDS-1:0] id_room;
  logic [IDS-1:0] id_busy;

  // rows awaiting responses
  closing_t row_closing[ROWS];
  slot_t row_slot[ROWS];
  logic row_split[ROWS];
  logic row_momentum[ROWS];
  logic row_failed[ROWS];

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      id_room[id] = write_pointer[id] - read_pointer[id] != ring_pointer_t'(ROWS_PER_ID);
      id_busy[id] = write_pointer[id] != read_pointer[id];
    end
  end

  // id choice, round robin from the one after the last row's
  axi_id_t last_id;

  always_comb begin
    axi_id_t candidate;
    logic found;
    free_id = last_id;
    candidate = last_id;
    found = 1'b0;
    for (int step = 0; step < IDS; step++) begin
      candidate = candidate + 1'b1;
      if (!found && id_room[candidate]) begin
        free_id = candidate;
        found   = 1'b1;
      end
    end
    id_free = found;
  end

  row_t allocate_row;
  row_t response_row;
  burst_count_t row_bursts;
  logic row_end;
  logic momentum_end;
  logic response_last;
  logic row_error;
  logic write_error;

  assign allocate_row = {free_id, write_pointer[free_id][RING_WIDTH-1:0]};
  assign response_row = {response_id, read_pointer[response_id][RING_WIDTH-1:0]};
  assign row_bursts = row_split[response_row] ? 2'd2 : 2'd1;
  assign row_end = response_valid && answered[response_id] == row_bursts - 1'b1;
  assign momentum_end = response_valid && row_momentum[response_row] &&
      answered[response_id] == row_bursts;
  assign response_last = row_momentum[response_row] ? momentum_end : row_end;
  assign row_error = row_failed[response_row] || response_error;

  // each write with an error response on any of its bursts is logged once
  assign write_error = row_end && row_error || momentum_end && response_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_id <= '0;
      for (int id = 0; id < IDS; id++) begin
        write_pointer[id] <= '0;
        read_pointer[id] <= '0;
        answered[id] <= '0;
      end
    end else begin
      if (allocate) begin
        last_id <= free_id;
        write_pointer[free_id] <= write_pointer[free_id] + 1'b1;
      end
      if (response_valid) begin
        if (response_last) begin
          read_pointer[response_id] <= read_pointer[response_id] + 1'b1;
          answered[response_id] <= '0;
        end else begin
          answered[response_id] <= answered[response_id] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      row_closing[allocate_row] <= allocate_closing;
      row_slot[allocate_row] <= allocate_slot;
      row_split[allocate_row] <= allocate_split;
      row_momentum[allocate_row] <= allocate_momentum;
      row_failed[allocate_row] <= 1'b0;
    end
    if (response_valid && !row_end && !momentum_end && response_error) begin
      row_failed[response_row] <= 1'b1;
    end
  end

  // the addresses are read only for the log of a failed write
  address_t error_row_address;
  address_t error_momentum_address;
  logic error_momentum;

  mk_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(2 * ADDR_WIDTH),
      .MASK_WIDTH(1)
  ) u_addresses (
      .clk(clk),
      .read_enable(write_error),
      .read_address(response_row),
      .read_data({error_momentum_address, error_row_address}),
      .write_enable(allocate),
      .write_address(allocate_row),
      .write_data({allocate_momentum_address, allocate_address}),
      .write_mask(1'b1)
  );

  // written rows, answered or dropped
  logic  error_pending;
  slot_t error_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status.written_valid <= 1'b0;
      row_written <= 1'b0;
      error_pending <= 1'b0;
    end else begin
      status.written_valid <= response_last || drop;
      row_written <= response_last;
      error_pending <= write_error;
    end
  end

  always_ff @(posedge clk) begin
    if (response_valid) begin
      error_slot <= row_slot[response_row];
      error_momentum <= momentum_end;
    end
    if (response_last) begin
      status.written_closing <= row_closing[response_row];
    end else if (drop) begin
      status.written_closing <= drop_closing;
    end
  end

  // write error event and log entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.write_error <= '0;
      log.valid <= 1'b0;
    end else begin
      events.write_error <= '0;
      if (error_pending) events.write_error[error_slot] <= 1'b1;
      log.valid <= error_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (error_pending) begin
      log.entry <= '{
          code: LOG_WRITE,
          source: PORT_INDEX == 0 ? SOURCE_PORT0 : SOURCE_PORT1,
          seq: jobs.job[error_slot].seq,
          detail: 64'(error_momentum ? error_momentum_address : error_row_address)
      };
    end
  end

  assign events.bags_sent = '0;
  assign events.bags_discarded = '0;
  assign events.bags_written = '0;
  assign events.rows_flagged = '0;
  assign events.index_error = '0;
  assign events.read_error = '0;
  assign events.stream_done = '0;
  assign events.offset_error = '0;
  assign events.array_error = '0;
  assign events.port_done = '0;

  assign outstanding = id_busy != '0 || status.written_valid || error_pending || log.valid;

endmodule
