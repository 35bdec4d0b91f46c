module mk_row_cache_flat
  import mk_pkg::*;
#(
    parameter int unsigned WAYS = CACHE_WAYS
) (
    input logic clk,
    input logic rst_n,
    input logic clock_gating,
    input logic control_enable,
    input logic [CACHE_WAYS-1:0] control_way_enable,
    input logic control_invalidate,
    output logic control_way_change_busy,
    input logic port0_lookup_valid,
    input line_address_t port0_lookup_line,
    input cache_context_t port0_lookup_context,
    output logic port0_lookup_ready,
    output logic port0_result_valid,
    output logic port0_result_hit,
    output logic port0_result_reserved,
    output cache_way_t port0_result_way,
    output cache_context_t port0_result_context,
    output logic [ROW_DATA_WIDTH-1:0] port0_result_data,
    input logic port0_fill_valid,
    input line_address_t port0_fill_line,
    input cache_way_t port0_fill_way,
    input logic port0_fill_error,
    input logic [ROW_DATA_WIDTH-1:0] port0_fill_data,
    output logic port0_fill_ready,
    input logic port1_lookup_valid,
    input line_address_t port1_lookup_line,
    input cache_context_t port1_lookup_context,
    output logic port1_lookup_ready,
    output logic port1_result_valid,
    output logic port1_result_hit,
    output logic port1_result_reserved,
    output cache_way_t port1_result_way,
    output cache_context_t port1_result_context,
    output logic [ROW_DATA_WIDTH-1:0] port1_result_data,
    input logic port1_fill_valid,
    input line_address_t port1_fill_line,
    input cache_way_t port1_fill_way,
    input logic port1_fill_error,
    input logic [ROW_DATA_WIDTH-1:0] port1_fill_data,
    output logic port1_fill_ready,
    output logic busy
);

  mk_cache_control_if control ();
  mk_cache_if port0 ();
  mk_cache_if port1 ();

  assign control.enable = control_enable;
  assign control.way_enable = control_way_enable;
  assign control.invalidate = control_invalidate;
  assign control_way_change_busy = control.way_change_busy;

  assign port0.lookup_valid = port0_lookup_valid;
  assign port0.lookup_line = port0_lookup_line;
  assign port0.lookup_context = port0_lookup_context;
  assign port0_lookup_ready = port0.lookup_ready;
  assign port0_result_valid = port0.result_valid;
  assign port0_result_hit = port0.result_hit;
  assign port0_result_reserved = port0.result_reserved;
  assign port0_result_way = port0.result_way;
  assign port0_result_context = port0.result_context;
  assign port0_result_data = port0.result_data;
  assign port0.fill_valid = port0_fill_valid;
  assign port0.fill_line = port0_fill_line;
  assign port0.fill_way = port0_fill_way;
  assign port0.fill_error = port0_fill_error;
  assign port0.fill_data = port0_fill_data;
  assign port0_fill_ready = port0.fill_ready;

  assign port1.lookup_valid = port1_lookup_valid;
  assign port1.lookup_line = port1_lookup_line;
  assign port1.lookup_context = port1_lookup_context;
  assign port1_lookup_ready = port1.lookup_ready;
  assign port1_result_valid = port1.result_valid;
  assign port1_result_hit = port1.result_hit;
  assign port1_result_reserved = port1.result_reserved;
  assign port1_result_way = port1.result_way;
  assign port1_result_context = port1.result_context;
  assign port1_result_data = port1.result_data;
  assign port1.fill_valid = port1_fill_valid;
  assign port1.fill_line = port1_fill_line;
  assign port1.fill_way = port1_fill_way;
  assign port1.fill_error = port1_fill_error;
  assign port1.fill_data = port1_fill_data;
  assign port1_fill_ready = port1.fill_ready;

  mk_row_cache #(
      .WAYS(WAYS)
  ) u_row_cache (
      .clk(clk),
      .rst_n(rst_n),
      .clock_gating(clock_gating),
      .control(control.cache),
      .port0(port0.cache),
      .port1(port1.cache),
      .busy(busy)
  );

endmodule
