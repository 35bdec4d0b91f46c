module mk_rob_tracker_chk #(
    parameter int unsigned IDS = 16,
    parameter int unsigned READS_PER_ID = 16,
    parameter int unsigned BEAT_SLOTS = 512,
    localparam int unsigned BEAT_INDEX_WIDTH = $clog2(BEAT_SLOTS),
    localparam int unsigned ID_WIDTH = IDS > 1 ? $clog2(IDS) : 1,
    localparam int unsigned DEPTH_WIDTH = READS_PER_ID > 1 ? $clog2(READS_PER_ID) : 1,
    localparam int unsigned COUNT_WIDTH = $clog2(READS_PER_ID + 1)
) (
    input logic clk,
    input logic rst_n,

    // axi read manager
    input mk_pkg::axi_id_t        arid,
    input mk_pkg::address_t       araddr,
    input logic             [7:0] arlen,
    input logic             [2:0] arsize,
    input logic             [1:0] arburst,
    input logic                   arvalid,
    input logic                   arready,
    input mk_pkg::axi_id_t        rid,
    input logic                   rlast,
    input logic                   rvalid,
    input logic                   rready,

    // id bookkeeping
    input logic                                 ar_load,
    input logic [ID_WIDTH-1:0]                  chosen_id,
    input logic [     IDS-1:0][COUNT_WIDTH-1:0] outstanding,
    input logic [     IDS-1:0][DEPTH_WIDTH-1:0] fifo_write,
    input logic [     IDS-1:0][DEPTH_WIDTH-1:0] fifo_read,
    input logic                                 r_pop,
    input logic [ID_WIDTH-1:0]                  beat_id,
    input logic                                 beat_last,

    // reservations and fills
    input logic                                               reserve_valid,
    input logic                  [      BEAT_INDEX_WIDTH-1:0] reserve_slot,
    input mk_pkg::cache_way_t                                 reserve_way,
    input mk_pkg::line_address_t                              reserve_line,
    input logic                                               write_done,
    input logic                  [      BEAT_INDEX_WIDTH-1:0] write_slot,
    input logic                                               write_reserved,
    input logic                                               write_error,
    input logic                                               fill_push,
    input logic                                               fill_push_error,
    input mk_pkg::line_address_t                              fill_push_line,
    input mk_pkg::cache_way_t                                 fill_push_way,
    input logic                                               fill_valid,
    input logic                                               fill_ready,
    input mk_pkg::line_address_t                              fill_line,
    input mk_pkg::cache_way_t                                 fill_way,
    input logic                                               fill_error,
    input logic                  [mk_pkg::ROW_DATA_WIDTH-1:0] fill_data
);

  import mk_pkg::*;

  localparam int unsigned SHADOW_WIDTH = COUNT_WIDTH + 1;

  // bursts pushed minus bursts finished, and bursts on the bus minus bursts ended by rlast
  logic [IDS-1:0][SHADOW_WIDTH-1:0] pushed;
  logic [IDS-1:0][SHADOW_WIDTH-1:0] issued;
  logic [1:0] lasts;
  logic [1:0] last_count;
  logic last_write;
  logic last_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed <= '0;
      issued <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        pushed[id] <= pushed[id] + SHADOW_WIDTH'(ar_load && chosen_id == ID_WIDTH'(id)) -
            SHADOW_WIDTH'(r_pop && beat_last && beat_id == ID_WIDTH'(id));
        issued[id] <= issued[id] + SHADOW_WIDTH'(arvalid && arready && arid == axi_id_t'(id)) -
            SHADOW_WIDTH'(rvalid && rready && rlast && rid == axi_id_t'(id));
      end
    end
  end

  // rlast of the beats between the r channel and their placement
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_count <= '0;
      last_write <= 1'b0;
      last_read  <= 1'b0;
    end else begin
      last_count <= last_count + 2'(rvalid && rready) - 2'(r_pop);
      if (rvalid && rready) last_write <= !last_write;
      if (r_pop) last_read <= !last_read;
    end
  end

  always_ff @(posedge clk) begin
    if (rvalid && rready) lasts[last_write] <= rlast;
  end

  // reservations by beat slot, each ended by exactly one fill
  logic slot_reserved[BEAT_SLOTS];
  mk_pkg::line_address_t slot_line[BEAT_SLOTS];
  mk_pkg::cache_way_t slot_way[BEAT_SLOTS];
  logic [BEAT_INDEX_WIDTH-1:0] fill_slot;
  logic fill_expected;
  logic fill_expected_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_expected <= 1'b0;
    end else begin
      fill_expected <= write_done && slot_reserved[write_slot];
    end
    if (write_done) begin
      fill_slot <= write_slot;
      fill_expected_error <= write_error;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < BEAT_SLOTS; s++) slot_reserved[s] <= 1'b0;
    end else begin
      if (write_done) slot_reserved[write_slot] <= 1'b0;
      if (reserve_valid) begin
        slot_reserved[reserve_slot] <= 1'b1;
        slot_line[reserve_slot] <= reserve_line;
        slot_way[reserve_slot] <= reserve_way;
      end
    end
  end

  // violations, one flag per property
  logic count_mismatch;
  logic count_over;
  logic pointer_mismatch;
  logic beat_without_burst;

  always_comb begin
    count_mismatch   = 1'b0;
    count_over       = 1'b0;
    pointer_mismatch = 1'b0;
    for (int id = 0; id < IDS; id++) begin
      if (SHADOW_WIDTH'(outstanding[id]) != pushed[id]) count_mismatch = 1'b1;
      if (outstanding[id] > COUNT_WIDTH'(READS_PER_ID)) count_over = 1'b1;
      if (DEPTH_WIDTH'(fifo_write[id] - fifo_read[id]) != DEPTH_WIDTH'(outstanding[id])) begin
        pointer_mismatch = 1'b1;
      end
    end
  end

  assign beat_without_burst = r_pop && outstanding[beat_id] == '0;

  logic reserved_twice;
  logic fill_unreserved;
  logic fill_missing;
  logic fill_mismatch;

  assign reserved_twice = reserve_valid && slot_reserved[reserve_slot];
  assign fill_unreserved = fill_push && !fill_expected || write_done && write_reserved &&
      !slot_reserved[write_slot];
  assign fill_missing = fill_expected && !fill_push ||
      write_done && slot_reserved[write_slot] && !write_reserved;
  assign fill_mismatch = fill_push &&
      (fill_push_line != slot_line[fill_slot] || fill_push_way != slot_way[fill_slot]);

`ifdef FORMAL

  always_comb begin
    if (rst_n) begin
      outstanding_matches_fifo : assert (!count_mismatch && !pointer_mismatch);
      outstanding_within_limit : assert (!count_over);
      beat_has_burst : assert (!beat_without_burst);
      reserved_once : assert (!reserved_twice);
      fill_only_when_reserved : assert (!fill_unreserved);
      fill_for_every_reservation : assert (!fill_missing);
      fill_to_reserved_way : assert (!fill_mismatch);
    end
  end

`else

  outstanding_matches_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) !count_mismatch && !pointer_mismatch);

  outstanding_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) !count_over);

  beat_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_without_burst);

  rlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_pop |-> last_count != '0 && lasts[last_read] == beat_last);

  reserved_once :
  assert property (@(posedge clk) disable iff (!rst_n) !reserved_twice);

  fill_only_when_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_unreserved);

  fill_for_every_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_missing);

  fill_to_reserved_way :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_mismatch);

  fill_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid && !fill_ready |=> fill_valid && $stable(
      fill_line
  ) && $stable(
      fill_way
  ) && $stable(
      fill_error
  ) && $stable(
      fill_data
  ));

  fill_carries_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_push |-> fill_push_error == fill_expected_error);

  r_beat_for_issued_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && rready |-> 32'(rid) < IDS && issued[ID_WIDTH'(rid)] != '0);

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      arid
  ) && $stable(
      araddr
  ) && $stable(
      arlen
  ));

  ar_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arsize == 3'd6 && arburst == AXI_BURST_INCR && araddr[5:0] == '0 &&
      32'(arid) < IDS && arlen < 8'd64);

  ar_within_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> 7'(araddr[11:6]) + 7'(arlen) < 7'd64);

`endif

endmodule

bind mk_rob_tracker mk_rob_tracker_chk #(
    .IDS(IDS),
    .READS_PER_ID(READS_PER_ID),
    .BEAT_SLOTS(BEAT_SLOTS)
) u_mk_rob_tracker_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arid(axi.arid),
    .araddr(axi.araddr),
    .arlen(axi.arlen),
    .arsize(axi.arsize),
    .arburst(axi.arburst),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .rid(axi.rid),
    .rlast(axi.rlast),
    .rvalid(axi.rvalid),
    .rready(axi.rready),
    .ar_load(ar_load),
    .chosen_id(chosen_id),
    .outstanding(outstanding),
    .fifo_write(fifo_write),
    .fifo_read(fifo_read),
    .r_pop(r_pop),
    .beat_id(beat_id),
    .beat_last(beat_last),
    .reserve_valid(reserve_valid),
    .reserve_slot(reserve_slot),
    .reserve_way(reserve_way),
    .reserve_line(reserve_line),
    .write_done(write_done),
    .write_slot(beat_slot),
    .write_reserved(reserved[beat_slot]),
    .write_error(write_error),
    .fill_push(fill_push),
    .fill_push_error(fill_pending_error),
    .fill_push_line(reserve_read_data[RESERVE_WIDTH-1:mk_pkg::CACHE_WAY_WIDTH]),
    .fill_push_way(reserve_read_data[mk_pkg::CACHE_WAY_WIDTH-1:0]),
    .fill_valid(fill_valid),
    .fill_ready(fill_ready),
    .fill_line(fill_line),
    .fill_way(fill_way),
    .fill_error(fill_error),
    .fill_data(fill_data)
);
