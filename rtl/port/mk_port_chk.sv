module mk_port_chk
  import mk_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic [3:0][JOB_SLOTS-1:0][1:0] row_addr_counts,
    input logic [3:0][JOB_SLOTS-1:0][1:0] rob_counts,
    input logic [3:0][JOB_SLOTS-1:0][1:0] reduce_counts
);

  // bags sent, discarded, written and rows flagged must fit two bits once summed
  logic overflow;

  always_comb begin
    overflow = 1'b0;
    for (int field = 0; field < 4; field++) begin
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        if (4'(row_addr_counts[field][slot]) + 4'(rob_counts[field][slot]) +
            4'(reduce_counts[field][slot]) > 4'd3) begin
          overflow = 1'b1;
        end
      end
    end
  end

  event_count_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow);

endmodule

bind mk_port mk_port_chk u_mk_port_chk (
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
    })
);
