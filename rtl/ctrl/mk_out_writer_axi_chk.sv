module mk_out_writer_axi_chk
  import mk_pkg::*;
#(
    parameter int unsigned ADDRESSED_WIDTH = 3,
    parameter int unsigned EVENT_WIDTH = 3
) (
    input logic clk,
    input logic rst_n,

    // bags taken
    input logic  bag_valid,
    input logic  bag_ready,
    input slot_t bag_slot,

    // write channels
    input logic [11:0] awaddr,
    input logic [ 7:0] awlen,
    input logic        awvalid,
    input logic        awready,
    input logic        wlast,
    input logic        wvalid,
    input logic        wready,

    // bags counted
    input logic [JOB_SLOTS-1:0][EVENT_WIDTH-1:0] bags_written,
    input logic [JOB_SLOTS-1:0][EVENT_WIDTH-1:0] bags_discarded,

    // state
    input logic [ADDRESSED_WIDTH-1:0] addressed,
    input logic                       holds_work
);

  localparam int unsigned PAGE_BEATS = 4096 / CTL_BEAT_BYTES;
  localparam int unsigned MAX_BURST_BEATS = 16;
  localparam int unsigned LENGTH_DEPTH = 8;
  localparam int unsigned LENGTH_POINTER_WIDTH = $clog2(LENGTH_DEPTH);
  localparam int unsigned BAG_DEPTH = 256;
  localparam int unsigned BAG_POINTER_WIDTH = $clog2(BAG_DEPTH);

  logic address_taken;
  logic beat_taken;

  assign address_taken = awvalid && awready;
  assign beat_taken = wvalid && wready;

  // burst shape
  burst_within_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awaddr[4:0] == '0 && 32'(awaddr[11:5]) + 32'(awlen) < PAGE_BEATS);

  burst_length_bound :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> 32'(awlen) < MAX_BURST_BEATS);

  // lengths of the addressed bursts, in address order, and the beat within the oldest
  logic [7:0] lengths[LENGTH_DEPTH];
  logic [LENGTH_POINTER_WIDTH-1:0] length_tail;
  logic [LENGTH_POINTER_WIDTH-1:0] length_head;
  logic [LENGTH_POINTER_WIDTH:0] lengths_queued;
  logic [7:0] beat_number;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      length_tail <= '0;
      length_head <= '0;
      lengths_queued <= '0;
      beat_number <= '0;
    end else begin
      if (address_taken) begin
        lengths[length_tail] <= awlen;
        length_tail <= length_tail + 1'b1;
      end
      if (beat_taken && wlast) length_head <= length_head + 1'b1;
      if (beat_taken) beat_number <= wlast ? '0 : beat_number + 1'b1;
      lengths_queued <= lengths_queued + (LENGTH_POINTER_WIDTH + 1)'(address_taken)
          - (LENGTH_POINTER_WIDTH + 1)'(beat_taken && wlast);
    end
  end

  data_after_address :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> lengths_queued != '0);

  last_at_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid |-> wlast == (beat_number == lengths[length_head]));

  addressed_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(addressed) == 32'(lengths_queued) && 32'(lengths_queued) < LENGTH_DEPTH);

  // Bags are counted in the order they were taken, because every burst and abort marker of
  // a bag answers in issue order on one id. The writer holds at most 133 bags (4 queued, 1
  // loaded and 128 awaiting responses), well within the shadow.
  slot_t bag_slots[BAG_DEPTH];
  logic [BAG_POINTER_WIDTH-1:0] bag_tail;
  logic [BAG_POINTER_WIDTH-1:0] bag_head;
  logic [BAG_POINTER_WIDTH:0] bags_open;
  logic bag_taken;
  int unsigned bags_counted;
  slot_t counted_slot;

  assign bag_taken = bag_valid && bag_ready;

  always_comb begin
    bags_counted = 0;
    counted_slot = '0;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      bags_counted += 32'(bags_written[slot]) + 32'(bags_discarded[slot]);
      if (bags_written[slot] != '0 || bags_discarded[slot] != '0) counted_slot = slot_t'(slot);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bag_tail  <= '0;
      bag_head  <= '0;
      bags_open <= '0;
    end else begin
      if (bag_taken) begin
        bag_slots[bag_tail] <= bag_slot;
        bag_tail <= bag_tail + 1'b1;
      end
      if (bags_counted != 0) bag_head <= bag_head + 1'b1;
      bags_open <= bags_open + (BAG_POINTER_WIDTH + 1)'(bag_taken)
          - (BAG_POINTER_WIDTH + 1)'(bags_counted != 0);
    end
  end

  bag_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      bags_counted != 0 |-> bags_counted == 1 && bags_open != '0
      && counted_slot == bag_slots[bag_head]);

  bags_all_counted :
  assert property (@(posedge clk) disable iff (!rst_n) !holds_work |-> bags_open == '0);

endmodule

bind mk_out_writer_axi mk_out_writer_axi_chk #(
    .ADDRESSED_WIDTH(BURST_COUNT_WIDTH)
) u_mk_out_writer_axi_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bag_valid(bag_valid),
    .bag_ready(bag_ready),
    .bag_slot(bag_slot),
    .awaddr(output_write.awaddr[11:0]),
    .awlen(output_write.awlen),
    .awvalid(output_write.awvalid),
    .awready(output_write.awready),
    .wlast(output_write.wlast),
    .wvalid(output_write.wvalid),
    .wready(output_write.wready),
    .bags_written(events.bags_written),
    .bags_discarded(events.bags_discarded),
    .addressed(addressed),
    .holds_work(bag_queue_valid || bag_loaded || burst_valid || outstanding)
);
