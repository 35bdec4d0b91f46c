module mk_row_addr_header_queue
  import mk_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        push_valid,
    output logic        push_ready,
    input  bag_header_t push_header,
    output logic        head_valid,
    input  logic        pop,
    output bag_header_t head,
    output logic        busy
);

  localparam int unsigned POINTER_WIDTH = $clog2(BAG_QUEUE_DEPTH);
  localparam int unsigned COUNT_WIDTH = $clog2(BAG_QUEUE_DEPTH + 1);
  localparam int unsigned OUTPUT_ENTRIES = 2;

  logic [POINTER_WIDTH-1:0] write_pointer;
  logic [POINTER_WIDTH-1:0] read_pointer;
  logic [COUNT_WIDTH-1:0] stored;
  logic read_pending;
  logic [1:0] output_count;
  bag_header_t output_header[OUTPUT_ENTRIES];

  logic push;
  logic read_issue;
  bag_header_t read_data;

  // header ram
  assign push_ready = rst_n && stored != COUNT_WIDTH'(BAG_QUEUE_DEPTH);
  assign push = push_valid && push_ready;

  // keep the two-entry output stage topped up, counting the read already in flight
  assign read_issue = stored != '0 &&
      (2'(read_pending) + output_count - 2'(pop)) < 2'(OUTPUT_ENTRIES);

  mk_ram_1r1w #(
      .DEPTH(BAG_QUEUE_DEPTH),
      .WIDTH($bits(bag_header_t)),
      .MASK_WIDTH(1)
  ) u_ram (
      .clk(clk),
      .read_enable(read_issue),
      .read_address(read_pointer),
      .read_data(read_data),
      .write_enable(push),
      .write_address(write_pointer),
      .write_data(push_header),
      .write_mask(1'b1)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      stored <= '0;
      read_pending <= 1'b0;
    end else begin
      write_pointer <= write_pointer + POINTER_WIDTH'(push);
      read_pointer <= read_pointer + POINTER_WIDTH'(read_issue);
      stored <= stored + COUNT_WIDTH'(push) - COUNT_WIDTH'(read_issue);
      read_pending <= read_issue;
    end
  end

  // output stage
  logic [1:0] output_count_popped;

  assign output_count_popped = output_count - 2'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      output_count <= '0;
    end else begin
      output_count <= output_count_popped + 2'(read_pending);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) output_header[0] <= output_header[1];
    if (read_pending) output_header[output_count_popped[0]] <= read_data;
  end

  assign head_valid = output_count != '0;
  assign head = output_header[0];
  assign busy = stored != '0 || read_pending || output_count != '0;

endmodule
