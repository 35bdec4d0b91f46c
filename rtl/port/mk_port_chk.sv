module mk_port_chk
  import mk_pkg::*;
#(
    parameter int unsigned COUNT_WIDTH = 3
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [3:0][JOB_SLOTS-1:0][COUNT_WIDTH-1:0] row_addr_counts,
    input logic [3:0][JOB_SLOTS-1:0][COUNT_WIDTH-1:0] rob_counts,
    input logic [3:0][JOB_SLOTS-1:0][COUNT_WIDTH-1:0] reduce_counts,
    input logic [3:0][JOB_SLOTS-1:0][COUNT_WIDTH-1:0] writer_counts,
    input logic [3:0][JOB_SLOTS-1:0][COUNT_WIDTH-1:0] port_counts
);

  localparam int unsigned SUM_WIDTH = COUNT_WIDTH + 2;
  localparam logic [SUM_WIDTH-1:0] COUNT_MAX = SUM_WIDTH'((1 << COUNT_WIDTH) - 1);

  // bags sent, discarded, written and rows flagged, summed without loss
  logic overflow;
  logic mismatch;

  always_comb begin
    overflow = 1'b0;
    mismatch = 1'b0;
    for (int field = 0; field < 4; field++) begin
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        logic [SUM_WIDTH-1:0] sum;
        sum = SUM_WIDTH'(row_addr_counts[field][slot]) + SUM_WIDTH'(rob_counts[field][slot]) +
            SUM_WIDTH'(reduce_counts[field][slot]) + SUM_WIDTH'(writer_counts[field][slot]);
        if (sum > COUNT_MAX) overflow = 1'b1;
        if (sum != SUM_WIDTH'(port_counts[field][slot])) mismatch = 1'b1;
      end
    end
  end

  event_count_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow);

  event_count_sum :
  assert property (@(posedge clk) disable iff (!rst_n) !mismatch);

endmodule

bind mk_port mk_port_chk #(
    .COUNT_WIDTH(events.COUNT_WIDTH)
) u_mk_port_chk (
    .clk(clk),
    .rst_n(rst_n),
    .row_addr_counts({
      row_addr_events.rows_flagged,
      row_addr_events.bags_written,
      row_addr_events.bags_discarded,
      row_addr_events.bags_sent
    }),
    .rob_counts({
      rob_events.rows_flagged,
      rob_events.bags_written,
      rob_events.bags_discarded,
      rob_events.bags_sent
    }),
    .reduce_counts({
      reduce_events.rows_flagged,
      reduce_events.bags_written,
      reduce_events.bags_discarded,
      reduce_events.bags_sent
    }),
    .writer_counts({
      writer_events.rows_flagged,
      writer_events.bags_written,
      writer_events.bags_discarded,
      writer_events.bags_sent
    }),
    .port_counts({
      events.rows_flagged, events.bags_written, events.bags_discarded, events.bags_sent
    })
);
