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
    input logic [3:0][JOB_SLOTS-1:0][COUNT_WIDTH-1:0] port_counts,

    // idle port
    input logic                   busy,
    input logic [LANE_GROUPS-1:0] gradient_read_enable,
    input logic [LANE_GROUPS-1:0] gradient_write_enable,
    input logic                   row_drain_valid,
    input logic                   writer_header_valid,
    input logic                   writer_second_pending,
    input logic                   writer_momentum,
    input logic                   table_runs,
    input logic                   writer_words_announced,
    input logic                   writer_addressed,
    input logic                   writer_outstanding,
    input logic                   writer_awvalid,
    input logic                   writer_wvalid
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

  // The power controller stops the port clock once busy has been low for its hold, so nothing in
  // the gradient buffer or the row writer may still need an edge then.
  gradient_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy |-> gradient_read_enable == '0 && gradient_write_enable == '0);

  row_writer_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy |-> !row_drain_valid && !writer_header_valid && !writer_second_pending
      && !writer_momentum && !table_runs && !writer_words_announced && !writer_addressed && !writer_outstanding && !writer_awvalid
      && !writer_wvalid);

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
    }),
    .busy(busy),
    .gradient_read_enable(u_reduce.gradient_read_enable),
    .gradient_write_enable(u_reduce.gradient_write_enable),
    .row_drain_valid(row_drain.row_valid || row_drain.word_valid),
    .writer_header_valid(u_row_writer.header_valid),
    .writer_second_pending(u_row_writer.second_pending),
    .writer_momentum(u_row_writer.momentum_pending || u_row_writer.momentum_valid ||
                     u_row_writer.momentum_turn),
    .table_runs(u_update_table.destination_held != '0),
    .writer_words_announced(u_row_writer.words_announced != '0),
    .writer_addressed(u_row_writer.addressed != '0),
    .writer_outstanding(u_row_writer.outstanding),
    .writer_awvalid(axi_write.awvalid),
    .writer_wvalid(axi_write.wvalid)
);
