module mk_regs_log
  import mk_pkg::*;
#(
    parameter int unsigned SOURCES = 5,
    parameter logic [SOURCES-1:0][3:0] SOURCE_CODES = {4'd4, 4'd3, 4'd2, 4'd1, 4'd0},
    localparam int unsigned COUNT_WIDTH = $clog2(ERROR_LOG_DEPTH + 1),
    localparam int unsigned POINTER_WIDTH = $clog2(ERROR_LOG_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // entries from the units, no backpressure
    input logic       [SOURCES-1:0] source_valid,
    input log_entry_t               source_entry[SOURCES],

    // register side
    input  logic                         pop,
    input  logic                         clear_overflow,
    output logic       [COUNT_WIDTH-1:0] count,
    output logic                         overflow,
    output logic       [           15:0] dropped,
    output log_entry_t                   head_entry,
    output logic                         added
);

  localparam int unsigned OFFSET_WIDTH = $clog2(SOURCES + 1);

  logic       [      SOURCES-1:0] arrived;
  log_entry_t                     arrived_entry[        SOURCES];
  log_entry_t                     storage      [ERROR_LOG_DEPTH];
  logic       [POINTER_WIDTH-1:0] head;
  logic       [POINTER_WIDTH-1:0] tail;
  logic       [  COUNT_WIDTH-1:0] space;
  logic       [ OFFSET_WIDTH-1:0] offset       [        SOURCES];
  logic       [      SOURCES-1:0] accept;
  logic       [ OFFSET_WIDTH-1:0] accepted;
  logic       [ OFFSET_WIDTH-1:0] refused;
  logic                           popping;

  // input stage, the source code is stamped here
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived <= '0;
    end else begin
      arrived <= source_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (source_valid[source]) begin
        arrived_entry[source] <= source_entry[source];
        arrived_entry[source].source <= SOURCE_CODES[source];
      end
    end
  end

  // places in arrival order, lower source first
  assign space = COUNT_WIDTH'(ERROR_LOG_DEPTH) - count;

  always_comb begin
    logic [OFFSET_WIDTH-1:0] running_offset;
    running_offset = '0;
    accepted = '0;
    refused = '0;
    for (int source = 0; source < SOURCES; source++) begin
      offset[source] = running_offset;
      accept[source] = arrived[source] && COUNT_WIDTH'(running_offset) < space;
      if (arrived[source]) running_offset = running_offset + 1'b1;
      if (accept[source]) accepted = accepted + 1'b1;
      else if (arrived[source]) refused = refused + 1'b1;
    end
  end

  assign popping = pop && count != '0;
  assign added   = accepted != '0;

  // storage
  always_ff @(posedge clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (accept[source]) begin
        storage[tail+POINTER_WIDTH'(offset[source])] <= arrived_entry[source];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      head  <= head + POINTER_WIDTH'(popping);
      tail  <= tail + POINTER_WIDTH'(accepted);
      count <= count + COUNT_WIDTH'(accepted) - COUNT_WIDTH'(popping);
    end
  end

  // an empty log shows a zero entry
  assign head_entry = count != '0 ? storage[head] : '0;

  // drops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow <= 1'b0;
      dropped  <= '0;
    end else if (clear_overflow) begin
      overflow <= refused != '0;
      dropped  <= 16'(refused);
    end else if (refused != '0) begin
      overflow <= 1'b1;
      dropped  <= 17'(dropped) + 17'(refused) > 17'hFFFF ? 16'hFFFF : dropped + 16'(refused);
    end
  end

endmodule
