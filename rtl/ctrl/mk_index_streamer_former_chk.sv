module mk_index_streamer_former_chk
  import mk_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        header_load,
    input slot_t                       job_slot,
    input logic        [JOB_SLOTS-1:0] stop,
    input logic        [          1:0] header_accept,
    input logic        [          1:0] header_valid,
    input bag_count_t                  header0_count,
    input bag_count_t                  header1_count,
    input logic                        empty_valid,
    input logic                        empty_ready,
    input bag_header_t                 empty_header,
    input logic        [          1:0] bag_count,
    input logic                        push,
    input logic                        finished,
    input logic                        count_pop,
    input logic                        count_valid,
    input bag_count_t                  remaining,
    input logic        [          1:0] load
);

  no_header_of_stopped_job :
  assert property (@(posedge clk) disable iff (!rst_n) header_load |-> !stop[job_slot]);

  one_open_bag_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(header_accept[0] && header_accept[1]));

  // ports get bags with rows, the output writer the empty ones
  port_bags_have_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!header_valid[0] || header0_count != '0) && (!header_valid[1] || header1_count != '0));

  empty_bags_to_writer :
  assert property (@(posedge clk) disable iff (!rst_n) empty_valid |-> empty_header.count == '0);

  empty_header_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      empty_valid && !empty_ready |=> empty_valid && $stable(
      empty_header
  ));

  open_bags_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      bag_count <= 2'd2 && (!push || finished || bag_count < 2'd2));

  finish_of_open_bag :
  assert property (@(posedge clk) disable iff (!rst_n)
      finished |-> bag_count != '0 && load != 2'b00);

  counts_available :
  assert property (@(posedge clk) disable iff (!rst_n) count_pop |-> count_valid);

  open_bags_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) bag_count != '0 |-> remaining != '0);

endmodule

bind mk_index_streamer_former mk_index_streamer_former_chk u_mk_index_streamer_former_chk (
    .clk(clk),
    .rst_n(rst_n),
    .header_load(header_load),
    .job_slot(job_slot),
    .stop(stop),
    .header_accept(header_accept),
    .header_valid(header_valid_q),
    .header0_count(header_q[0].count),
    .header1_count(header_q[1].count),
    .empty_valid(empty_valid_q),
    .empty_ready(empty_bags.header_ready),
    .empty_header(empty_q),
    .bag_count(bag_count_q),
    .push(push),
    .finished(finished),
    .count_pop(count_pop),
    .count_valid(count_valid),
    .remaining(current.remaining),
    .load(load)
);
