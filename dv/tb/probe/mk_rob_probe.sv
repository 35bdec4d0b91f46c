module mk_rob_probe #(
    parameter int unsigned POINTER_WIDTH = 9
) (
    input logic clk,
    input logic rst_n,
    input logic row_valid,
    input logic row_ready,
    input logic entries_full,
    input logic beats_short,
    input logic queue_ready,
    input logic no_beats,
    input logic [POINTER_WIDTH-1:0] alloc_pointer,
    input logic [POINTER_WIDTH-1:0] release_pointer,
    input logic [POINTER_WIDTH-1:0] consume_pointer,
    input logic [POINTER_WIDTH-1:0] free_pointer,
    input logic head_complete,
    input logic credit,
    input logic beat_valid,
    input logic beat_ready,
    input logic arvalid,
    input logic arready,
    input logic rvalid,
    input logic rready
);

  // the harness stamps each event with its own cycle, because this clock stops while the port idles
  import "DPI-C" function void mk_probe_rob_event(
    input string path,
    input int kind
  );

  longint unsigned active;
  longint unsigned accepted;
  longint unsigned starved;
  longint unsigned full;
  longint unsigned short_beats;
  longint unsigned tracker_full;
  longint unsigned waiting_data;
  longint unsigned release_blocked;
  longint unsigned unpack_blocked;
  longint unsigned address_stalls;
  longint unsigned data_beats;
  longint unsigned allocated_sum;
  longint unsigned released_sum;
  longint unsigned consumed_sum;
  longint unsigned full_allocated_sum;
  longint unsigned full_released_sum;

  logic previous_row_valid;
  string path;

  logic busy;
  logic [POINTER_WIDTH-1:0] allocated;
  logic [POINTER_WIDTH-1:0] released;
  logic [POINTER_WIDTH-1:0] consumed;

  assign busy = alloc_pointer != free_pointer || row_valid;
  assign allocated = alloc_pointer - release_pointer;
  assign released = release_pointer - consume_pointer;
  assign consumed = consume_pointer - free_pointer;

  initial path = $sformatf("%m");

  // report each new row request and each beat released to unpack
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_row_valid <= 1'b0;
    end else begin
      previous_row_valid <= row_valid;
      if (row_valid && !previous_row_valid) mk_probe_rob_event(path, 0);
      if (beat_valid && beat_ready) mk_probe_rob_event(path, 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 0;
      accepted <= 0;
      starved <= 0;
      full <= 0;
      short_beats <= 0;
      tracker_full <= 0;
      waiting_data <= 0;
      release_blocked <= 0;
      unpack_blocked <= 0;
      address_stalls <= 0;
      data_beats <= 0;
      allocated_sum <= 0;
      released_sum <= 0;
      consumed_sum <= 0;
      full_allocated_sum <= 0;
      full_released_sum <= 0;
    end else if (busy) begin
      active <= active + 1;
      if (row_valid && row_ready) accepted <= accepted + 1;
      if (!row_valid) starved <= starved + 1;
      if (row_valid && entries_full) begin
        full <= full + 1;
        full_allocated_sum <= full_allocated_sum + longint'(allocated);
        full_released_sum <= full_released_sum + longint'(released);
      end
      if (row_valid && !entries_full && beats_short) short_beats <= short_beats + 1;
      if (row_valid && !entries_full && !beats_short && !queue_ready && !no_beats) begin
        tracker_full <= tracker_full + 1;
      end
      if (release_pointer != alloc_pointer && !head_complete) waiting_data <= waiting_data + 1;
      if (head_complete && !credit) release_blocked <= release_blocked + 1;
      if (beat_valid && !beat_ready) unpack_blocked <= unpack_blocked + 1;
      if (arvalid && !arready) address_stalls <= address_stalls + 1;
      if (rvalid && rready) data_beats <= data_beats + 1;
      allocated_sum <= allocated_sum + longint'(allocated);
      released_sum  <= released_sum + longint'(released);
      consumed_sum  <= consumed_sum + longint'(consumed);
    end
  end

  final begin
    if ($test$plusargs("probe") && active != 0) begin
      $display("probe %m: active %0d accepted %0d starved %0d full %0d beats %0d tracker %0d",
               active, accepted, starved, full, short_beats, tracker_full);
      $display(
          "probe %m: waiting %0d release blocked %0d unpack blocked %0d ar stalls %0d r beats %0d",
          waiting_data, release_blocked, unpack_blocked, address_stalls, data_beats);
      $display(
          "probe %m: mean allocated %0.1f released %0.1f consumed %0.1f, when full %0.1f and %0.1f",
          real'(allocated_sum) / real'(active), real'(released_sum) / real'(active),
          real'(consumed_sum) / real'(active),
          full == 0 ? 0.0 : real'(full_allocated_sum) / real'(full),
          full == 0 ? 0.0 : real'(full_released_sum) / real'(full));
    end
  end

endmodule

bind mk_rob mk_rob_probe #(
    .POINTER_WIDTH(ENTRY_WIDTH + 1)
) u_mk_rob_probe (
    .clk(clk),
    .rst_n(rst_n),
    .row_valid(row.valid),
    .row_ready(row.ready),
    .entries_full(entries_full),
    .beats_short((BEAT_INDEX_WIDTH + 1)'(need_beats) > beats_free),
    .queue_ready(queue_ready),
    .no_beats(no_beats),
    .alloc_pointer(alloc_pointer),
    .release_pointer(release_pointer),
    .consume_pointer(consume_pointer),
    .free_pointer(free_pointer),
    .head_complete(head_complete),
    .credit(credit),
    .beat_valid(beat.valid),
    .beat_ready(beat.ready),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .rvalid(axi.rvalid),
    .rready(axi.rready)
);
