module mk_row_cache_chk #(
    parameter int unsigned WAYS = mk_pkg::CACHE_WAYS,
    parameter int unsigned SETS = mk_pkg::CACHE_SETS,
    parameter int unsigned TAG_BANKS = mk_pkg::CACHE_TAG_BANKS,
    parameter int unsigned FILL_DEPTH = 2,
    localparam int unsigned PORTS = 2,
    localparam int unsigned WAY_WIDTH = $clog2(WAYS),
    localparam int unsigned SET_WIDTH = $clog2(SETS),
    localparam int unsigned BANK_WIDTH = $clog2(TAG_BANKS),
    localparam int unsigned LINE_WIDTH = mk_pkg::LINE_ADDR_WIDTH,
    localparam int unsigned TAG_WIDTH = LINE_WIDTH - SET_WIDTH,
    localparam int unsigned CONTEXT_WIDTH = mk_pkg::CACHE_CONTEXT_WIDTH
) (
    input logic clk,
    input logic rst_n,
    input logic busy,

    // lookups and results
    input logic [PORTS-1:0]                    lookup_valid,
    input logic [PORTS-1:0]                    lookup_ready,
    input logic [PORTS-1:0][   LINE_WIDTH-1:0] lookup_line,
    input logic [PORTS-1:0][CONTEXT_WIDTH-1:0] lookup_context,
    input logic [PORTS-1:0]                    result_valid,
    input logic [PORTS-1:0]                    result_reserved,
    input logic [PORTS-1:0][CONTEXT_WIDTH-1:0] result_context,

    // pipeline
    input logic [PORTS-1:0]                 read_valid,
    input logic [PORTS-1:0][LINE_WIDTH-1:0] read_line,
    input logic [PORTS-1:0]                 compare_valid,
    input logic [PORTS-1:0][LINE_WIDTH-1:0] compare_line,
    input logic [PORTS-1:0]                 hit,
    input logic [PORTS-1:0][ WAY_WIDTH-1:0] hit_way,
    input logic [PORTS-1:0]                 reserve,
    input logic [PORTS-1:0][ WAY_WIDTH-1:0] victim_way,
    input logic [PORTS-1:0]                 data_read,
    input logic [PORTS-1:0][ WAY_WIDTH-1:0] data_way,
    input logic [PORTS-1:0][BANK_WIDTH-1:0] data_bank,

    // fills
    input logic [PORTS-1:0]                 fill_valid,
    input logic [PORTS-1:0]                 fill_ready,
    input logic [PORTS-1:0][LINE_WIDTH-1:0] fill_line,
    input logic [PORTS-1:0][ WAY_WIDTH-1:0] fill_line_way,
    input logic [PORTS-1:0]                 fill_head_valid,
    input logic [PORTS-1:0]                 fill_fire,
    input logic [PORTS-1:0]                 fill_write,
    input logic [PORTS-1:0][ SET_WIDTH-1:0] fill_set,
    input logic [PORTS-1:0][ WAY_WIDTH-1:0] fill_way,
    input logic [PORTS-1:0]                 fill_error,
    input logic [PORTS-1:0][BANK_WIDTH-1:0] fill_bank,

    // control
    input logic            invalidate,
    input logic [WAYS-1:0] enabled,
    input logic [WAYS-1:0] reservable,
    input logic            hold_lookups,
    input logic            clear,
    input logic [WAYS-1:0] clear_ways,
    input logic            pipeline_empty
);

  localparam int unsigned FILL_COUNT_WIDTH = $clog2(FILL_DEPTH + 2);
  localparam int unsigned LINE_COUNT_WIDTH = $clog2(SETS * WAYS + 1);

  // shadow of every line, kept from the reservations, fills and clears
  logic [SETS-1:0][WAYS-1:0] shadow_valid;
  logic [SETS-1:0][WAYS-1:0] shadow_pending;
  logic [SETS-1:0][WAYS-1:0] shadow_cancelled;
  logic [TAG_WIDTH-1:0] shadow_tag[SETS][WAYS];
  logic [LINE_COUNT_WIDTH-1:0] pending_lines;
  logic [PORTS-1:0][FILL_COUNT_WIDTH-1:0] queued_fills;

  logic [LINE_COUNT_WIDTH-1:0] reservations;
  logic [LINE_COUNT_WIDTH-1:0] fills;

  always_comb begin
    reservations = '0;
    fills = '0;
    for (int port = 0; port < PORTS; port++) begin
      reservations += LINE_COUNT_WIDTH'(reserve[port]);
      fills += LINE_COUNT_WIDTH'(fill_fire[port]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      shadow_pending <= '0;
      shadow_cancelled <= '0;
      pending_lines <= '0;
      queued_fills <= '0;
    end else begin
      if (invalidate) begin
        shadow_cancelled <= shadow_cancelled | shadow_pending;
        shadow_valid <= '0;
      end
      if (clear) begin
        for (int set = 0; set < SETS; set++) shadow_valid[set] <= shadow_valid[set] & ~clear_ways;
      end
      for (int port = 0; port < PORTS; port++) begin
        if (reserve[port]) begin
          shadow_valid[compare_line[port][SET_WIDTH-1:0]][victim_way[port]] <= 1'b0;
          shadow_pending[compare_line[port][SET_WIDTH-1:0]][victim_way[port]] <= 1'b1;
          shadow_cancelled[compare_line[port][SET_WIDTH-1:0]][victim_way[port]] <= invalidate;
          shadow_tag[compare_line[port][SET_WIDTH-1:0]][victim_way[port]] <=
              compare_line[port][LINE_WIDTH-1:SET_WIDTH];
        end
        if (fill_fire[port]) begin
          shadow_valid[fill_set[port]][fill_way[port]] <= !fill_error[port] && !invalidate &&
              !shadow_cancelled[fill_set[port]][fill_way[port]];
          shadow_pending[fill_set[port]][fill_way[port]] <= 1'b0;
          shadow_cancelled[fill_set[port]][fill_way[port]] <= 1'b0;
        end
        queued_fills[port] <= queued_fills[port] +
            FILL_COUNT_WIDTH'(fill_valid[port] && fill_ready[port]) -
            FILL_COUNT_WIDTH'(fill_fire[port]);
      end
      pending_lines <= pending_lines + reservations - fills;
    end
  end

  // violations, one flag per property
  logic [PORTS-1:0] hit_not_valid;
  logic [PORTS-1:0] hit_missed;
  logic [PORTS-1:0] reserve_taken;
  logic [PORTS-1:0] reserve_duplicate;
  logic [PORTS-1:0] reserve_way_off;
  logic [PORTS-1:0] fill_not_pending;
  logic [PORTS-1:0] fill_write_wrong;
  logic [PORTS-1:0] fill_lost;
  logic [PORTS-1:0] fill_unreserved;
  logic [PORTS-1:0] set_conflict;
  logic data_bank_shared;
  logic data_way_off;
  logic clear_pending;

  always_comb begin
    hit_not_valid = '0;
    hit_missed = '0;
    reserve_taken = '0;
    reserve_duplicate = '0;
    reserve_way_off = '0;
    fill_not_pending = '0;
    fill_write_wrong = '0;
    fill_lost = '0;
    fill_unreserved = '0;
    set_conflict = '0;
    for (int port = 0; port < PORTS; port++) begin
      logic [SET_WIDTH-1:0] set;
      logic [TAG_WIDTH-1:0] tag;
      logic [SET_WIDTH-1:0] line_set;
      logic [TAG_WIDTH-1:0] line_tag;
      set = compare_line[port][SET_WIDTH-1:0];
      tag = compare_line[port][LINE_WIDTH-1:SET_WIDTH];
      if (compare_valid[port]) begin
        for (int way = 0; way < WAYS; way++) begin
          if (shadow_tag[set][way] == tag && shadow_valid[set][way] && !hit[port]) begin
            hit_missed[port] = 1'b1;
          end
          if (shadow_tag[set][way] == tag && (shadow_valid[set][way] || shadow_pending[set][way]) &&
              reserve[port]) begin
            reserve_duplicate[port] = 1'b1;
          end
        end
        if (hit[port] && !(shadow_valid[set][hit_way[port]] &&
                           !shadow_pending[set][hit_way[port]] &&
                           shadow_tag[set][hit_way[port]] == tag &&
                           enabled[hit_way[port]])) begin
          hit_not_valid[port] = 1'b1;
        end
        if (reserve[port] && shadow_pending[set][victim_way[port]]) reserve_taken[port] = 1'b1;
        if (reserve[port] && !reservable[victim_way[port]]) reserve_way_off[port] = 1'b1;
      end
      if (fill_fire[port] && !shadow_pending[fill_set[port]][fill_way[port]]) begin
        fill_not_pending[port] = 1'b1;
      end
      if (fill_fire[port] && fill_write[port] &&
          (fill_error[port] || shadow_cancelled[fill_set[port]][fill_way[port]])) begin
        fill_write_wrong[port] = 1'b1;
      end
      line_set = fill_line[port][SET_WIDTH-1:0];
      line_tag = fill_line[port][LINE_WIDTH-1:SET_WIDTH];
      if (fill_valid[port] && fill_ready[port] &&
          (!shadow_pending[line_set][fill_line_way[port]] ||
           shadow_tag[line_set][fill_line_way[port]] != line_tag)) begin
        fill_unreserved[port] = 1'b1;
      end
      if (queued_fills[port] > FILL_COUNT_WIDTH'(FILL_DEPTH) ||
          fill_head_valid[port] != (queued_fills[port] != '0)) begin
        fill_lost[port] = 1'b1;
      end
      for (int lane = 0; lane < PORTS; lane++) begin
        if (lookup_ready[port] && read_valid[lane] &&
            read_line[lane][SET_WIDTH-1:0] == lookup_line[port][SET_WIDTH-1:0]) begin
          set_conflict[port] = 1'b1;
        end
      end
    end
  end

  // accesses to each data macro in this cycle
  always_comb begin
    int unsigned count[WAYS][TAG_BANKS];
    data_bank_shared = 1'b0;
    data_way_off = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      for (int bank = 0; bank < TAG_BANKS; bank++) count[way][bank] = 0;
    end
    for (int port = 0; port < PORTS; port++) begin
      if (data_read[port]) begin
        count[data_way[port]][data_bank[port]]++;
        if (!enabled[data_way[port]]) data_way_off = 1'b1;
      end
      if (fill_fire[port] && fill_write[port]) begin
        count[fill_way[port]][fill_bank[port]]++;
        if (!enabled[fill_way[port]]) data_way_off = 1'b1;
      end
    end
    for (int way = 0; way < WAYS; way++) begin
      for (int bank = 0; bank < TAG_BANKS; bank++) begin
        if (count[way][bank] > 1) data_bank_shared = 1'b1;
      end
    end
  end

  always_comb begin
    clear_pending = 1'b0;
    if (clear) begin
      for (int set = 0; set < SETS; set++) begin
        if ((shadow_pending[set] & clear_ways) != '0) clear_pending = 1'b1;
      end
    end
  end

  // data macros and lines
  one_access_per_data_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !data_bank_shared);

  no_access_to_disabled_way :
  assert property (@(posedge clk) disable iff (!rst_n) !data_way_off);

  hit_on_valid_line :
  assert property (@(posedge clk) disable iff (!rst_n) hit_not_valid == '0);

  valid_line_hits :
  assert property (@(posedge clk) disable iff (!rst_n) hit_missed == '0);

  reserve_free_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_taken == '0 && reserve_way_off == '0);

  one_line_per_tag :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_duplicate == '0);

  // fills
  fill_into_pending_line :
  assert property (@(posedge clk) disable iff (!rst_n) fill_not_pending == '0);

  fill_write_only_good :
  assert property (@(posedge clk) disable iff (!rst_n) fill_write_wrong == '0);

  fill_for_reserved_line :
  assert property (@(posedge clk) disable iff (!rst_n) fill_unreserved == '0);

  fill_kept :
  assert property (@(posedge clk) disable iff (!rst_n) fill_lost == '0);

  fill_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid[0] && !fill_ready[0] |=> fill_valid[0]);

  fill_held_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid[1] && !fill_ready[1] |=> fill_valid[1]);

  reserved_line_resolved :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> pending_lines == '0);

  way_cleared_without_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_pending);

  // lookups and results, in order and at a fixed distance
  no_set_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) set_conflict == '0);

  read_banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid == '1 |-> read_line[0][BANK_WIDTH-1:0] != read_line[1][BANK_WIDTH-1:0]);

  lookup_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid[0] && !lookup_ready[0] |=> lookup_valid[0] && $stable(
      lookup_line[0]
  ));

  lookup_held_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid[1] && !lookup_ready[1] |=> lookup_valid[1] && $stable(
      lookup_line[1]
  ));

  result_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid[0] && lookup_ready[0] |-> ##4 result_valid[0] &&
      result_context[0] == $past(
      lookup_context[0], 4
  ));

  result_in_order_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid[1] && lookup_ready[1] |-> ##4 result_valid[1] &&
      result_context[1] == $past(
      lookup_context[1], 4
  ));

  result_reserved_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      compare_valid[0] |-> ##2 result_valid[0] && result_reserved[0] == $past(
      reserve[0], 2
  ));

  result_reserved_reported_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      compare_valid[1] |-> ##2 result_valid[1] && result_reserved[1] == $past(
      reserve[1], 2
  ));

  result_only_for_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid[0] |-> $past(
      lookup_valid[0] && lookup_ready[0], 4
  ));

  result_only_for_lookup_1 :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid[1] |-> $past(
      lookup_valid[1] && lookup_ready[1], 4
  ));

  // way change and reset
  way_cleared_on_empty_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> pipeline_empty && hold_lookups);

  no_lookup_while_draining :
  assert property (@(posedge clk) disable iff (!rst_n) hold_lookups |-> lookup_ready == '0);

  // the readies are gated by rst_n itself, so this holds from the first edge
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> lookup_ready == '0 && fill_ready == '0);

endmodule

bind mk_row_cache mk_row_cache_chk #(
    .WAYS(WAYS),
    .SETS(SETS),
    .TAG_BANKS(TAG_BANKS),
    .FILL_DEPTH(FILL_DEPTH)
) u_mk_row_cache_chk (
    .clk(clk),
    .rst_n(rst_n),
    .busy(busy),
    .lookup_valid(lookup_valid),
    .lookup_ready(lookup_ready),
    .lookup_line(lookup_line),
    .lookup_context(lookup_context),
    .result_valid(result_valid),
    .result_reserved(result_reserved),
    .result_context(result_context),
    .read_valid(read_valid),
    .read_line(read_line),
    .compare_valid(compare_valid),
    .compare_line(compare_line),
    .hit(hit),
    .hit_way(hit_way),
    .reserve(reserve),
    .victim_way(victim_way),
    .data_read(data_read),
    .data_way(data_way),
    .data_bank(data_bank),
    .fill_valid(fill_valid),
    .fill_ready(fill_ready),
    .fill_line({port1.fill_line, port0.fill_line}),
    .fill_line_way({way_t'(port1.fill_way), way_t'(port0.fill_way)}),
    .fill_head_valid(fill_head_valid),
    .fill_fire(fill_fire),
    .fill_write(fill_write),
    .fill_set(fill_set),
    .fill_way(fill_way),
    .fill_error(fill_error),
    .fill_bank(fill_bank),
    .invalidate(control.invalidate),
    .enabled(enabled),
    .reservable(reservable),
    .hold_lookups(hold_lookups),
    .clear(clear),
    .clear_ways(clear_ways),
    .pipeline_empty(pipeline_empty)
);
