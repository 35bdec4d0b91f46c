module mk_row_cache_fill_queue #(
    parameter int unsigned DEPTH = 2,
    parameter int unsigned WIDTH = 64
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_valid,
    output logic             push_ready,
    input  logic [WIDTH-1:0] push_entry,
    output logic             head_valid,
    output logic [WIDTH-1:0] head,
    input  logic             pop,
    output logic             busy
);

  localparam int unsigned POINTER_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] entries[DEPTH];
  logic [POINTER_WIDTH-1:0] write_pointer;
  logic [POINTER_WIDTH-1:0] read_pointer;
  logic [COUNT_WIDTH-1:0] stored;
  logic push;

  // ready from the count alone, so the fill arbitration stays off the port's R path
  assign push_ready = rst_n && stored != COUNT_WIDTH'(DEPTH);
  assign push = push_valid && push_ready;
  assign head_valid = stored != '0;
  assign head = entries[read_pointer];
  assign busy = head_valid;

  function automatic logic [POINTER_WIDTH-1:0] advance(logic [POINTER_WIDTH-1:0] pointer);
    return pointer == POINTER_WIDTH'(DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      stored <= '0;
    end else begin
      if (push) write_pointer <= advance(write_pointer);
      if (pop) read_pointer <= advance(read_pointer);
      stored <= stored + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) entries[write_pointer] <= push_entry;
  end

endmodule
