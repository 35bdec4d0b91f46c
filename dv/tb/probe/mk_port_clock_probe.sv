module mk_port_clock_probe
  import mk_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [LANE_GROUPS-1:0] gradient_read_enable,
    input logic [LANE_GROUPS-1:0] gradient_write_enable,
    input logic                   writer_busy
);

  typedef enum int {
    PORT_EDGE = 0,
    PORT_GRADIENT_ENABLE = 1,
    PORT_WRITER_BUSY = 2
  } port_event_e;

  import "DPI-C" function void mk_probe_port_clock(
    input int port,
    input int port_event
  );

  // reported only when a test asks, so other tests pay nothing
  bit enabled;

  initial enabled = $test$plusargs("port_clock_probe");

  // every edge of the gated port clock out of reset
  always @(posedge clk) begin
    if (enabled && rst_n) begin
      mk_probe_port_clock(PORT_INDEX, PORT_EDGE);
      if (gradient_read_enable != '0 || gradient_write_enable != '0) begin
        mk_probe_port_clock(PORT_INDEX, PORT_GRADIENT_ENABLE);
      end
      if (writer_busy) mk_probe_port_clock(PORT_INDEX, PORT_WRITER_BUSY);
    end
  end

endmodule

bind mk_port mk_port_clock_probe #(
    .PORT_INDEX(PORT_INDEX)
) u_mk_port_clock_probe (
    .clk(clk),
    .rst_n(rst_n),
    .gradient_read_enable(u_reduce.gradient_read_enable),
    .gradient_write_enable(u_reduce.gradient_write_enable),
    .writer_busy(writer_busy)
);
