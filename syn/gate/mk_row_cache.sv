module mk_row_cache
  import mk_pkg::*;
#(
    parameter int unsigned WAYS = CACHE_WAYS,
    parameter int unsigned SETS = CACHE_SETS,
    parameter int unsigned TAG_BANKS = CACHE_TAG_BANKS,
    parameter int unsigned LINE_BYTES = CACHE_LINE_BYTES,
    parameter int unsigned FILL_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic clock_gating,
    mk_cache_control_if.cache control,
    mk_cache_if.cache port0,
    mk_cache_if.cache port1,
    output logic busy
);

  logic control_enable;
  logic [CACHE_WAYS-1:0] control_way_enable;
  logic control_invalidate;
  logic control_way_change_busy;
  logic port0_lookup_valid;
  line_address_t port0_lookup_line;
  cache_context_t port0_lookup_context;
  logic port0_lookup_ready;
  logic port0_result_valid;
  logic port0_result_hit;
  logic port0_result_reserved;
  cache_way_t port0_result_way;
  cache_context_t port0_result_context;
  logic [ROW_DATA_WIDTH-1:0] port0_result_data;
  logic port0_fill_valid;
  line_address_t port0_fill_line;
  cache_way_t port0_fill_way;
  logic port0_fill_error;
  logic [ROW_DATA_WIDTH-1:0] port0_fill_data;
  logic port0_fill_ready;
  logic port1_lookup_valid;
  line_address_t port1_lookup_line;
  cache_context_t port1_lookup_context;
  logic port1_lookup_ready;
  logic port1_result_valid;
  logic port1_result_hit;
  logic port1_result_reserved;
  cache_way_t port1_result_way;
  cache_context_t port1_result_context;
  logic [ROW_DATA_WIDTH-1:0] port1_result_data;
  logic port1_fill_valid;
  line_address_t port1_fill_line;
  cache_way_t port1_fill_way;
  logic port1_fill_error;
  logic [ROW_DATA_WIDTH-1:0] port1_fill_data;
  logic port1_fill_ready;

  assign control_enable = control.enable;
  assign control_way_enable = control.way_enable;
  assign control_invalidate = control.invalidate;
  assign control.way_change_busy = control_way_change_busy;

  assign port0_lookup_valid = port0.lookup_valid;
  assign port0_lookup_line = port0.lookup_line;
  assign port0_lookup_context = port0.lookup_context;
  assign port0.lookup_ready = port0_lookup_ready;
  assign port0.result_valid = port0_result_valid;
  assign port0.result_hit = port0_result_hit;
  assign port0.result_reserved = port0_result_reserved;
  assign port0.result_way = port0_result_way;
  assign port0.result_context = port0_result_context;
  assign port0.result_data = port0_result_data;
  assign port0_fill_valid = port0.fill_valid;
  assign port0_fill_line = port0.fill_line;
  assign port0_fill_way = port0.fill_way;
  assign port0_fill_error = port0.fill_error;
  assign port0_fill_data = port0.fill_data;
  assign port0.fill_ready = port0_fill_ready;

  assign port1_lookup_valid = port1.lookup_valid;
  assign port1_lookup_line = port1.lookup_line;
  assign port1_lookup_context = port1.lookup_context;
  assign port1.lookup_ready = port1_lookup_ready;
  assign port1.result_valid = port1_result_valid;
  assign port1.result_hit = port1_result_hit;
  assign port1.result_reserved = port1_result_reserved;
  assign port1.result_way = port1_result_way;
  assign port1.result_context = port1_result_context;
  assign port1.result_data = port1_result_data;
  assign port1_fill_valid = port1.fill_valid;
  assign port1_fill_line = port1.fill_line;
  assign port1_fill_way = port1.fill_way;
  assign port1_fill_error = port1.fill_error;
  assign port1_fill_data = port1.fill_data;
  assign port1.fill_ready = port1_fill_ready;

  // the cache is laid out with two ways, see syn/config.mk
  if (WAYS != 2) begin : g_ways
    $error("the row cache netlist has two ways");
  end

  mk_row_cache_flat u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .clock_gating(clock_gating),
      .control_enable(control_enable),
      .control_way_enable(control_way_enable),
      .control_invalidate(control_invalidate),
      .control_way_change_busy(control_way_change_busy),
      .port0_lookup_valid(port0_lookup_valid),
      .port0_lookup_line(port0_lookup_line),
      .port0_lookup_context(port0_lookup_context),
      .port0_lookup_ready(port0_lookup_ready),
      .port0_result_valid(port0_result_valid),
      .port0_result_hit(port0_result_hit),
      .port0_result_reserved(port0_result_reserved),
      .port0_result_way(port0_result_way),
      .port0_result_context(port0_result_context),
      .port0_result_data(port0_result_data),
      .port0_fill_valid(port0_fill_valid),
      .port0_fill_line(port0_fill_line),
      .port0_fill_way(port0_fill_way),
      .port0_fill_error(port0_fill_error),
      .port0_fill_data(port0_fill_data),
      .port0_fill_ready(port0_fill_ready),
      .port1_lookup_valid(port1_lookup_valid),
      .port1_lookup_line(port1_lookup_line),
      .port1_lookup_context(port1_lookup_context),
      .port1_lookup_ready(port1_lookup_ready),
      .port1_result_valid(port1_result_valid),
      .port1_result_hit(port1_result_hit),
      .port1_result_reserved(port1_result_reserved),
      .port1_result_way(port1_result_way),
      .port1_result_context(port1_result_context),
      .port1_result_data(port1_result_data),
      .port1_fill_valid(port1_fill_valid),
      .port1_fill_line(port1_fill_line),
      .port1_fill_way(port1_fill_way),
      .port1_fill_error(port1_fill_error),
      .port1_fill_data(port1_fill_data),
      .port1_fill_ready(port1_fill_ready),
      .busy(busy)
  );

endmodule
