module mk_port_probe
  import mk_pkg::*;
#(
    parameter int unsigned PORT_INDEX  = 0,
    parameter int unsigned COUNT_WIDTH = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [JOB_SLOTS-1:0][COUNT_WIDTH-1:0] port_discarded,
    input logic [JOB_SLOTS-1:0][COUNT_WIDTH-1:0] row_addr_discarded,
    input logic [JOB_SLOTS-1:0][COUNT_WIDTH-1:0] reduce_discarded,
    input logic [JOB_SLOTS-1:0][COUNT_WIDTH-1:0] port_flagged
);

  import "DPI-C" function void mk_probe_peak(
    input int unit,
    input int source,
    input int value
  );

  // largest per-slot count of each source in one cycle, reported when it grows
  int peak[4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int source = 0; source < 4; source++) peak[source] <= 0;
    end else begin
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        int value[4];
        value[0] = int'(port_discarded[slot]);
        value[1] = int'(row_addr_discarded[slot]);
        value[2] = int'(reduce_discarded[slot]);
        value[3] = int'(port_flagged[slot]);
        for (int source = 0; source < 4; source++) begin
          if (value[source] > peak[source]) begin
            peak[source] <= value[source];
            mk_probe_peak(PORT_INDEX, source, value[source]);
          end
        end
      end
    end
  end

endmodule

bind mk_port mk_port_probe #(
    .PORT_INDEX (PORT_INDEX),
    .COUNT_WIDTH($bits(events.bags_discarded[0]))
) u_mk_port_probe (
    .clk(clk),
    .rst_n(rst_n),
    .port_discarded(events.bags_discarded),
    .row_addr_discarded(row_addr_events.bags_discarded),
    .reduce_discarded(reduce_events.bags_discarded),
    .port_flagged(events.rows_flagged)
);
