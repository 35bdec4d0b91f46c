module mk_row_cache_state #(
    parameter int unsigned WAYS = mk_pkg::CACHE_WAYS,
    parameter int unsigned SETS = mk_pkg::CACHE_SETS,
    parameter int unsigned PORTS = 2,
    localparam int unsigned WAY_WIDTH = $clog2(WAYS),
    localparam int unsigned SET_WIDTH = $clog2(SETS)
) (
    input logic clk,
    input logic rst_n,

    // compare stage of each lane
    input  logic [PORTS-1:0][SET_WIDTH-1:0] lookup_set,
    output logic [PORTS-1:0][     WAYS-1:0] lookup_line_valid,
    output logic [PORTS-1:0][     WAYS-1:0] lookup_line_pending,
    output logic [PORTS-1:0][     WAYS-2:0] lookup_plru,
    input  logic [PORTS-1:0]                touch,
    input  logic [PORTS-1:0][     WAYS-2:0] lookup_plru_next,
    input  logic [PORTS-1:0]                reserve,
    input  logic [PORTS-1:0][WAY_WIDTH-1:0] reserve_way,

    // fill queue heads
    input  logic [PORTS-1:0][SET_WIDTH-1:0] fill_set,
    input  logic [PORTS-1:0][WAY_WIDTH-1:0] fill_way,
    output logic [PORTS-1:0]                fill_cancelled,
    input  logic [PORTS-1:0]                fill_fire,
    input  logic [PORTS-1:0]                fill_error,

    // invalidate-all and the end of a way change
    input logic            invalidate,
    input logic            clear,
    input logic [WAYS-1:0] clear_ways,

    output logic [WAYS-1:0] pending_ways
);

  logic [SETS-1:0][WAYS-1:0] line_valid;
  logic [SETS-1:0][WAYS-1:0] line_pending;
  logic [SETS-1:0][WAYS-1:0] line_cancelled;
  logic [SETS-1:0][WAYS-2:0] plru;

  // reads
  for (genvar port = 0; port < PORTS; port++) begin : g_read
    assign lookup_line_valid[port] = line_valid[lookup_set[port]];
    assign lookup_line_pending[port] = line_pending[lookup_set[port]];
    assign lookup_plru[port] = plru[lookup_set[port]];
    assign fill_cancelled[port] = line_cancelled[fill_set[port]][fill_way[port]];
  end

  // line state, one reservation or fill per line and cycle
  for (genvar set = 0; set < SETS; set++) begin : g_set
    for (genvar way = 0; way < WAYS; way++) begin : g_way
      logic reserved;
      logic filled;
      logic filled_good;

      always_comb begin
        reserved = 1'b0;
        filled = 1'b0;
        filled_good = 1'b0;
        for (int port = 0; port < PORTS; port++) begin
          if (reserve[port] && lookup_set[port] == SET_WIDTH'(set) &&
              reserve_way[port] == WAY_WIDTH'(way)) begin
            reserved = 1'b1;
          end
          if (fill_fire[port] && fill_set[port] == SET_WIDTH'(set) &&
              fill_way[port] == WAY_WIDTH'(way)) begin
            filled = 1'b1;
            filled_good = !fill_error[port] && !line_cancelled[set][way];
          end
        end
      end

      // a reservation made in the cycle of an invalidate is cancelled with the older ones
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          line_valid[set][way] <= 1'b0;
          line_pending[set][way] <= 1'b0;
          line_cancelled[set][way] <= 1'b0;
        end else if (reserved) begin
          line_valid[set][way] <= 1'b0;
          line_pending[set][way] <= 1'b1;
          line_cancelled[set][way] <= invalidate;
        end else if (filled) begin
          line_valid[set][way] <= filled_good && !invalidate;
          line_pending[set][way] <= 1'b0;
          line_cancelled[set][way] <= 1'b0;
        end else begin
          line_valid[set][way] <= line_valid[set][way] && !invalidate &&
              !(clear && clear_ways[way]);
          line_cancelled[set][way] <= line_cancelled[set][way] ||
              (invalidate && line_pending[set][way]);
        end
      end
    end

    // replacement bits of a set, touched by at most one lane a cycle
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        plru[set] <= '0;
      end else begin
        for (int port = 0; port < PORTS; port++) begin
          if (touch[port] && lookup_set[port] == SET_WIDTH'(set)) begin
            plru[set] <= lookup_plru_next[port];
          end
        end
      end
    end
  end

  // ways with a pending line, a cycle late
  logic [WAYS-1:0] pending_now;

  always_comb begin
    pending_now = '0;
    for (int set = 0; set < SETS; set++) pending_now |= line_pending[set];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pending_ways <= '0;
    else pending_ways <= pending_now;
  end

endmodule
