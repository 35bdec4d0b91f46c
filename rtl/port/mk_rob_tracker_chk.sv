module mk_rob_tracker_chk #(
    parameter int unsigned IDS = 16,
    parameter int unsigned READS_PER_ID = 16,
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
    input logic                                 r_valid,
    input logic [ID_WIDTH-1:0]                  beat_id,
    input logic                                 beat_last
);

  import mk_pkg::*;

  localparam int unsigned SHADOW_WIDTH = COUNT_WIDTH + 1;

  // bursts pushed minus bursts finished, and bursts on the bus minus bursts ended by rlast
  logic [IDS-1:0][SHADOW_WIDTH-1:0] pushed;
  logic [IDS-1:0][SHADOW_WIDTH-1:0] issued;
  logic last_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed <= '0;
      issued <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        pushed[id] <= pushed[id] + SHADOW_WIDTH'(ar_load && chosen_id == ID_WIDTH'(id)) -
            SHADOW_WIDTH'(r_valid && beat_last && beat_id == ID_WIDTH'(id));
        issued[id] <= issued[id] + SHADOW_WIDTH'(arvalid && arready && arid == axi_id_t'(id)) -
            SHADOW_WIDTH'(rvalid && rready && rlast && rid == axi_id_t'(id));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rvalid && rready) last_seen <= rlast;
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

  assign beat_without_burst = r_valid && outstanding[beat_id] == '0;

`ifdef FORMAL

  always_comb begin
    if (rst_n) begin
      outstanding_matches_fifo : assert (!count_mismatch && !pointer_mismatch);
      outstanding_within_limit : assert (!count_over);
      beat_has_burst : assert (!beat_without_burst);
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
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> last_seen == beat_last);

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
    .READS_PER_ID(READS_PER_ID)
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
    .r_valid(r_valid),
    .beat_id(beat_id),
    .beat_last(beat_last)
);
