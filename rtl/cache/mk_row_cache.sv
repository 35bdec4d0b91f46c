module mk_row_cache
  import mk_pkg::*;
#(
    parameter int unsigned WAYS = CACHE_WAYS,
    parameter int unsigned SETS = CACHE_SETS,
    parameter int unsigned TAG_BANKS = CACHE_TAG_BANKS,
    parameter int unsigned LINE_BYTES = CACHE_LINE_BYTES,
    parameter int unsigned FILL_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic clock_gating,
    mk_cache_control_if.cache control,
    mk_cache_if.cache port0,
    mk_cache_if.cache port1,
    output logic busy
);

  localparam int unsigned PORTS = 2;
  localparam int unsigned WAY_WIDTH = $clog2(WAYS);
  localparam int unsigned SET_WIDTH = $clog2(SETS);
  localparam int unsigned BANK_WIDTH = $clog2(TAG_BANKS);
  localparam int unsigned BANK_ROWS = SETS / TAG_BANKS;
  localparam int unsigned ROW_WIDTH = SET_WIDTH - BANK_WIDTH;
  localparam int unsigned TAG_WIDTH = LINE_ADDR_WIDTH - SET_WIDTH;
  localparam int unsigned LINE_WIDTH = 8 * LINE_BYTES;

  if (WAYS < 2 || WAYS > CACHE_WAYS || 2 ** WAY_WIDTH != WAYS) begin : g_bad_ways
    $error("mk_row_cache: WAYS must be a power of two from 2 to CACHE_WAYS");
  end
  if (TAG_BANKS < 2 || 2 ** BANK_WIDTH != TAG_BANKS || SETS <= TAG_BANKS ||
      2 ** SET_WIDTH != SETS || SET_WIDTH >= LINE_ADDR_WIDTH) begin : g_bad_sets
    $error("mk_row_cache: SETS and TAG_BANKS must be powers of two with SETS > TAG_BANKS >= 2");
  end
  if (LINE_WIDTH != ROW_DATA_WIDTH) begin : g_bad_line
    $error("mk_row_cache: a line must be one row beat");
  end

  typedef logic [TAG_WIDTH-1:0] tag_t;
  typedef logic [BANK_WIDTH-1:0] bank_t;
  typedef logic [ROW_WIDTH-1:0] row_t;
  typedef logic [WAY_WIDTH-1:0] way_t;
  typedef logic [LINE_WIDTH-1:0] line_data_t;

  typedef struct packed {
    row_t  row;
    bank_t bank;
  } set_t;

  typedef struct packed {
    tag_t tag;
    set_t set;
  } line_t;

  typedef struct packed {
    set_t set;
    way_t way;
    logic error;
    line_data_t data;
  } fill_entry_t;

  // ports as lanes
  logic [PORTS-1:0] lookup_valid;
  line_t [PORTS-1:0] lookup_line;
  cache_context_t [PORTS-1:0] lookup_context;
  logic [PORTS-1:0] lookup_ready;
  logic [PORTS-1:0] fill_valid;
  logic [PORTS-1:0] fill_ready;
  fill_entry_t [PORTS-1:0] fill_entry;

  logic [PORTS-1:0] result_valid;
  logic [PORTS-1:0] result_hit;
  logic [PORTS-1:0] result_reserved;
  way_t [PORTS-1:0] result_way;
  cache_context_t [PORTS-1:0] result_context;
  line_data_t [PORTS-1:0] result_data;

  assign lookup_valid = {port1.lookup_valid, port0.lookup_valid};
  assign lookup_line = {port1.lookup_line, port0.lookup_line};
  assign lookup_context = {port1.lookup_context, port0.lookup_context};
  assign port0.lookup_ready = lookup_ready[0];
  assign port1.lookup_ready = lookup_ready[1];

  assign fill_valid = {port1.fill_valid, port0.fill_valid};
  assign fill_entry[0] = '{
          set: set_t'(port0.fill_line[SET_WIDTH-1:0]),
          way: way_t'(port0.fill_way),
          error: port0.fill_error,
          data: port0.fill_data
      };
  assign fill_entry[1] = '{
          set: set_t'(port1.fill_line[SET_WIDTH-1:0]),
          way: way_t'(port1.fill_way),
          error: port1.fill_error,
          data: port1.fill_data
      };
  assign port0.fill_ready = fill_ready[0];
  assign port1.fill_ready = fill_ready[1];

  assign port0.result_valid = result_valid[0];
  assign port0.result_hit = result_hit[0];
  assign port0.result_reserved = result_reserved[0];
  assign port0.result_way = cache_way_t'(result_way[0]);
  assign port0.result_context = result_context[0];
  assign port0.result_data = result_data[0];
  assign port1.result_valid = result_valid[1];
  assign port1.result_hit = result_hit[1];
  assign port1.result_reserved = result_reserved[1];
  assign port1.result_way = cache_way_t'(result_way[1]);
  assign port1.result_context = result_context[1];
  assign port1.result_data = result_data[1];

  // the tags carry the line above the set, so a fill needs only its set and way
  logic unused_inputs;
  assign unused_inputs = ^{control.enable, port0.fill_line[LINE_ADDR_WIDTH-1:SET_WIDTH],
                           port1.fill_line[LINE_ADDR_WIDTH-1:SET_WIDTH]};

  // pipeline registers, one lane a port
  logic [PORTS-1:0] read_valid;
  line_t [PORTS-1:0] read_line;
  cache_context_t [PORTS-1:0] read_context;

  logic [PORTS-1:0] compare_valid;
  line_t [PORTS-1:0] compare_line;
  cache_context_t [PORTS-1:0] compare_context;

  logic [PORTS-1:0] data_valid;
  logic [PORTS-1:0] data_hit;
  logic [PORTS-1:0] data_reserved;
  way_t [PORTS-1:0] data_way;
  set_t [PORTS-1:0] data_set;
  cache_context_t [PORTS-1:0] data_context;

  logic [PORTS-1:0] output_valid;
  logic [PORTS-1:0] output_hit;
  logic [PORTS-1:0] output_reserved;
  way_t [PORTS-1:0] output_way;
  cache_context_t [PORTS-1:0] output_context;

  // way mask control
  logic [WAYS-1:0] enabled;
  logic [WAYS-1:0] reservable;
  logic [WAYS-1:0] pending_ways;
  logic hold_lookups;
  logic clear;
  logic [WAYS-1:0] clear_ways;
  logic change_busy;
  logic pipeline_empty;

  assign pipeline_empty = read_valid == '0 && compare_valid == '0 && data_valid == '0;

  mk_row_cache_ways #(
      .WAYS(WAYS)
  ) u_ways (
      .clk(clk),
      .rst_n(rst_n),
      .way_enable(control.way_enable[WAYS-1:0]),
      .pending_ways(pending_ways),
      .pipeline_empty(pipeline_empty),
      .enabled(enabled),
      .reservable(reservable),
      .hold_lookups(hold_lookups),
      .clear(clear),
      .clear_ways(clear_ways),
      .busy(change_busy)
  );

  assign control.way_change_busy = change_busy;

  if (WAYS < CACHE_WAYS) begin : g_unused_ways
    logic unused_ways;
    assign unused_ways = ^{control.way_enable[CACHE_WAYS-1:WAYS],
                           port0.fill_way[CACHE_WAY_WIDTH-1:WAY_WIDTH],
                           port1.fill_way[CACHE_WAY_WIDTH-1:WAY_WIDTH]};
  end

  // arbitrate: a lookup waits behind one of its set in the tag read, and ports meeting on a
  // bank take turns
  logic [PORTS-1:0] set_stall;
  logic [PORTS-1:0] request;
  logic bank_conflict;
  logic port1_first;
  logic [PORTS-1:0] fill_hold;
  bank_t [PORTS-1:0] fill_hold_bank;

  // A fill blocked by a hit read holds lookups out of its bank until it is written. Otherwise
  // the other port could keep hitting that way and bank every cycle and starve the fill.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      set_stall[port] = 1'b0;
      for (int lane = 0; lane < PORTS; lane++) begin
        if (read_valid[lane] && read_line[lane].set == lookup_line[port].set) begin
          set_stall[port] = 1'b1;
        end
        if (fill_hold[lane] && fill_hold_bank[lane] == lookup_line[port].set.bank) begin
          set_stall[port] = 1'b1;
        end
      end
      request[port] = lookup_valid[port] && !set_stall[port] && !hold_lookups;
    end
  end

  assign bank_conflict = request[0] && request[1] &&
      lookup_line[0].set.bank == lookup_line[1].set.bank;
  assign lookup_ready[0] = rst_n && request[0] && !(bank_conflict && port1_first);
  assign lookup_ready[1] = rst_n && request[1] && !(bank_conflict && !port1_first);

  always_ff @(posedge clk) begin
    if (!rst_n) port1_first <= 1'b0;
    else if (bank_conflict) port1_first <= !port1_first;
  end

  // tag read
  logic [TAG_BANKS-1:0] tag_read;
  row_t [TAG_BANKS-1:0] tag_read_row;
  logic [TAG_BANKS-1:0][WAYS*TAG_WIDTH-1:0] tag_words;
  logic [TAG_BANKS-1:0] tag_write;
  row_t [TAG_BANKS-1:0] tag_write_row;
  tag_t [TAG_BANKS-1:0] tag_write_tag;
  logic [TAG_BANKS-1:0][WAYS-1:0] tag_write_mask;

  always_comb begin
    tag_read = '0;
    tag_read_row = '0;
    for (int lane = 0; lane < PORTS; lane++) begin
      if (read_valid[lane]) begin
        tag_read[read_line[lane].set.bank] = 1'b1;
        tag_read_row[read_line[lane].set.bank] = read_line[lane].set.row;
      end
    end
  end

  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_tag_bank
    mk_ram_1r1w #(
        .DEPTH(BANK_ROWS),
        .WIDTH(WAYS * TAG_WIDTH),
        .MASK_WIDTH(WAYS)
    ) u_tags (
        .clk(clk),
        .read_enable(tag_read[bank]),
        .read_address(tag_read_row[bank]),
        .read_data(tag_words[bank]),
        .write_enable(tag_write[bank]),
        .write_address(tag_write_row[bank]),
        .write_data({WAYS{tag_write_tag[bank]}}),
        .write_mask(tag_write_mask[bank])
    );
  end

  // compare, then reserve a victim on a miss that meets no pending line of its own
  set_t [PORTS-1:0] compare_set;
  logic [PORTS-1:0][WAYS-1:0] line_valid;
  logic [PORTS-1:0][WAYS-1:0] line_pending;
  logic [PORTS-1:0][WAYS-2:0] plru;
  logic [PORTS-1:0][WAYS-2:0] plru_next;
  logic [PORTS-1:0][WAYS-1:0] tag_match;
  logic [PORTS-1:0] hit;
  way_t [PORTS-1:0] hit_way;
  logic [PORTS-1:0] pending_match;
  logic [PORTS-1:0] victim_valid;
  way_t [PORTS-1:0] victim_way;
  logic [PORTS-1:0] reserve;
  logic [PORTS-1:0] touch;

  for (genvar lane = 0; lane < PORTS; lane++) begin : g_compare
    logic [WAYS*TAG_WIDTH-1:0] words;
    logic [WAYS-1:0] hits;

    assign compare_set[lane] = compare_line[lane].set;
    assign words = tag_words[compare_line[lane].set.bank];

    always_comb begin
      for (int way = 0; way < WAYS; way++) begin
        tag_match[lane][way] = words[way*TAG_WIDTH+:TAG_WIDTH] == compare_line[lane].tag;
      end
      hits = tag_match[lane] & line_valid[lane];
      hit_way[lane] = '0;
      for (int way = 0; way < WAYS; way++) begin
        if (hits[way]) hit_way[lane] = way_t'(way);
      end
    end

    assign hit[lane] = compare_valid[lane] && hits != '0;
    assign pending_match[lane] = (tag_match[lane] & line_pending[lane]) != '0;

    mk_row_cache_replace #(
        .WAYS(WAYS)
    ) u_replace (
        .eligible(reservable & ~line_pending[lane]),
        .empty(~line_valid[lane]),
        .plru(plru[lane]),
        .hit(hit[lane]),
        .hit_way(hit_way[lane]),
        .victim_valid(victim_valid[lane]),
        .victim_way(victim_way[lane]),
        .plru_next(plru_next[lane])
    );

    assign reserve[lane] = compare_valid[lane] && !hit[lane] && !pending_match[lane] &&
        victim_valid[lane];
    assign touch[lane] = hit[lane] || reserve[lane];
  end

  // reservations write the new tag into the victim's column
  always_comb begin
    tag_write = '0;
    tag_write_row = '0;
    tag_write_tag = '0;
    tag_write_mask = '0;
    for (int lane = 0; lane < PORTS; lane++) begin
      if (reserve[lane]) begin
        tag_write[compare_line[lane].set.bank] = 1'b1;
        tag_write_row[compare_line[lane].set.bank] = compare_set[lane].row;
        tag_write_tag[compare_line[lane].set.bank] = compare_line[lane].tag;
        tag_write_mask[compare_line[lane].set.bank] = WAYS'(1) << victim_way[lane];
      end
    end
  end

  // fill queues
  logic [PORTS-1:0] fill_head_valid;
  fill_entry_t [PORTS-1:0] fill_head;
  logic [PORTS-1:0] fill_cancelled;
  logic [PORTS-1:0] fill_write;
  logic [PORTS-1:0] fill_fire;
  logic [PORTS-1:0] fill_queue_busy;
  logic [PORTS-1:0] fill_blocked;
  logic fill_conflict;
  logic fill1_first;

  for (genvar port = 0; port < PORTS; port++) begin : g_fill_queue
    mk_row_cache_fill_queue #(
        .DEPTH(FILL_DEPTH),
        .WIDTH($bits(fill_entry_t))
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(fill_valid[port]),
        .push_ready(fill_ready[port]),
        .push_entry(fill_entry[port]),
        .head_valid(fill_head_valid[port]),
        .head(fill_head[port]),
        .pop(fill_fire[port]),
        .busy(fill_queue_busy[port])
    );
  end

  // A fill that leaves its line invalid writes no data, so it needs no bank. A data write waits
  // for a hit read of its way and bank, and one write a bank goes ahead.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      fill_write[port]   = fill_head_valid[port] && !fill_head[port].error && !fill_cancelled[port];
      fill_blocked[port] = 1'b0;
      for (int lane = 0; lane < PORTS; lane++) begin
        if (data_valid[lane] && data_hit[lane] && data_way[lane] == fill_head[port].way &&
            data_set[lane].bank == fill_head[port].set.bank) begin
          fill_blocked[port] = fill_write[port];
        end
      end
    end
    fill_conflict = fill_write[0] && fill_write[1] && !fill_blocked[0] && !fill_blocked[1] &&
        fill_head[0].set.bank == fill_head[1].set.bank;
    fill_fire[0] = fill_head_valid[0] && !fill_blocked[0] && !(fill_conflict && fill1_first);
    fill_fire[1] = fill_head_valid[1] && !fill_blocked[1] && !(fill_conflict && !fill1_first);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill1_first <= 1'b0;
      fill_hold   <= '0;
    end else begin
      if (fill_conflict) fill1_first <= !fill1_first;
      fill_hold <= fill_blocked;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) fill_hold_bank[port] <= fill_head[port].set.bank;
  end

  // valid, pending, cancelled and replacement bits
  set_t [PORTS-1:0] fill_set;
  way_t [PORTS-1:0] fill_way;
  logic [PORTS-1:0] fill_error;

  for (genvar port = 0; port < PORTS; port++) begin : g_fill_fields
    assign fill_set[port]   = fill_head[port].set;
    assign fill_way[port]   = fill_head[port].way;
    assign fill_error[port] = fill_head[port].error;
  end

  mk_row_cache_state #(
      .WAYS (WAYS),
      .SETS (SETS),
      .PORTS(PORTS)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_set(compare_set),
      .lookup_line_valid(line_valid),
      .lookup_line_pending(line_pending),
      .lookup_plru(plru),
      .touch(touch),
      .lookup_plru_next(plru_next),
      .reserve(reserve),
      .reserve_way(victim_way),
      .fill_set(fill_set),
      .fill_way(fill_way),
      .fill_cancelled(fill_cancelled),
      .fill_fire(fill_fire),
      .fill_error(fill_error),
      .invalidate(control.invalidate),
      .clear(clear),
      .clear_ways(clear_ways),
      .pending_ways(pending_ways)
  );

  // data read of hits and fill writes
  logic [PORTS-1:0] data_read;
  bank_t [PORTS-1:0] data_bank;
  row_t [PORTS-1:0] data_row;
  bank_t [PORTS-1:0] fill_bank;
  row_t [PORTS-1:0] fill_row;
  line_data_t [PORTS-1:0] fill_data;

  for (genvar port = 0; port < PORTS; port++) begin : g_data_fields
    assign data_read[port] = data_valid[port] && data_hit[port];
    assign data_bank[port] = data_set[port].bank;
    assign data_row[port]  = data_set[port].row;
    assign fill_bank[port] = fill_set[port].bank;
    assign fill_row[port]  = fill_set[port].row;
    assign fill_data[port] = fill_head[port].data;
  end

  mk_row_cache_data #(
      .WAYS (WAYS),
      .BANKS(TAG_BANKS),
      .ROWS (BANK_ROWS),
      .WIDTH(LINE_WIDTH),
      .PORTS(PORTS)
  ) u_data (
      .clk(clk),
      .way_clock_enable(enabled | {WAYS{!clock_gating}}),
      .read_valid(data_read),
      .read_way(data_way),
      .read_bank(data_bank),
      .read_row(data_row),
      .read_data(result_data),
      .write_valid(fill_fire & fill_write),
      .write_way(fill_way),
      .write_bank(fill_bank),
      .write_row(fill_row),
      .write_data(fill_data)
  );

  // stage valids
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
      compare_valid <= '0;
      data_valid <= '0;
      output_valid <= '0;
    end else begin
      read_valid <= lookup_ready;
      compare_valid <= read_valid;
      data_valid <= compare_valid;
      output_valid <= data_valid;
    end
  end

  // stage contents
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < PORTS; lane++) begin
      if (lookup_ready[lane]) begin
        read_line[lane] <= lookup_line[lane];
        read_context[lane] <= lookup_context[lane];
      end
      if (read_valid[lane]) begin
        compare_line[lane] <= read_line[lane];
        compare_context[lane] <= read_context[lane];
      end
      if (compare_valid[lane]) begin
        data_hit[lane] <= hit[lane];
        data_reserved[lane] <= reserve[lane];
        data_way[lane] <= hit[lane] ? hit_way[lane] : victim_way[lane];
        data_set[lane] <= compare_set[lane];
        data_context[lane] <= compare_context[lane];
      end
      if (data_valid[lane]) begin
        output_hit[lane] <= data_hit[lane];
        output_reserved[lane] <= data_reserved[lane];
        output_way[lane] <= data_way[lane];
        output_context[lane] <= data_context[lane];
      end
    end
  end

  assign result_valid = output_valid;
  assign result_hit = output_hit;
  assign result_reserved = output_reserved;
  assign result_way = output_way;
  assign result_context = output_context;

  assign busy = read_valid != '0 || compare_valid != '0 || data_valid != '0 ||
      output_valid != '0 || fill_queue_busy != '0 || pending_ways != '0 || change_busy;

endmodule
