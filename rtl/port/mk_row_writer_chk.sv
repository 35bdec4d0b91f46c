module mk_row_writer_chk
  import mk_pkg::*;
#(
    parameter int unsigned ROWS = 64,
    localparam int unsigned ROW_WIDTH = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,

    // row drain
    input logic       row_valid,
    input logic       row_ready,
    input logic [4:0] row_words,
    input dim_t       row_dim,
    input logic       word_valid,
    input logic       word_ready,
    input logic       word_last,

    // address decisions
    input logic                           issue_first,
    input logic                           issue_second,
    input logic                           issue_momentum,
    input logic                           row_done,
    input logic                           drop,
    input logic                           header_dead,
    input address_t                       header_address,
    input row_bytes_t                     header_length,
    input logic                           header_momentum_valid,
    input address_t                       header_momentum_address,
    input logic                           id_free,
    input logic       [    ROW_WIDTH-1:0] allocate_row,
    input logic                           response_last,
    input logic       [    ROW_WIDTH-1:0] response_row,
    input logic       [ROW_WRITE_IDS-1:0] id_busy,

    // write channels
    input axi_id_t                       awid,
    input address_t                      awaddr,
    input logic     [               7:0] awlen,
    input logic     [               2:0] awsize,
    input logic     [               1:0] awburst,
    input logic                          awvalid,
    input logic                          awready,
    input logic     [ROW_DATA_WIDTH-1:0] wdata,
    input logic     [ROW_BEAT_BYTES-1:0] wstrb,
    input logic                          wlast,
    input logic                          wvalid,
    input logic                          wready,
    input axi_id_t                       bid,
    input logic                          bvalid,
    input logic                          bready,
    input logic                          written_valid
);

  localparam int unsigned BURSTS = 64;
  localparam int unsigned PAGE_BEATS = 4096 / ROW_BEAT_BYTES;
  localparam int unsigned BURST_WIDTH = $clog2(BURSTS);

  typedef logic [BURST_WIDTH:0] burst_pointer_t;

  // handshakes
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ));

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));

  bready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) bready);

  burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awsize == 3'd6 && awburst == AXI_BURST_INCR && awaddr[5:0] == '0);

  // last beat within the first beat's 4 kb page, summed wide enough not to wrap
  burst_within_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> 32'(awaddr[11:6]) + 32'(awlen) < 32'(PAGE_BEATS));

  burst_length_bound :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awlen < 8'(PAGE_BEATS));

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && bready |-> id_busy[bid]);

  // decisions
  no_write_for_dead_row :
  assert property (@(posedge clk) disable iff (!rst_n) issue_first |-> !header_dead && id_free);

  one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {issue_first, issue_second, issue_momentum, drop}
  ));

  // a row whose first burst is decided gets its momentum write, abort or not
  logic [1:0] momentum_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) momentum_owed <= '0;
    else
      momentum_owed <= momentum_owed + 2'(row_done && header_momentum_valid) - 2'(issue_momentum);
  end

  momentum_after_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_momentum |-> momentum_owed == 2'd1 && header_momentum_valid);

  momentum_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) momentum_owed <= 2'd1);

  momentum_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      momentum_owed != '0 |-> !drop && !issue_first);

  momentum_word_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_momentum |-> header_momentum_address[1:0] == '0);

  // bursts from their address decision to their last data beat, with the row around them
  address_t burst_address[BURSTS];
  logic [7:0] burst_length[BURSTS];
  address_t burst_row_start[BURSTS];
  address_t burst_row_end[BURSTS];
  burst_pointer_t decided;
  burst_pointer_t addressed;
  burst_pointer_t finished;
  logic [7:0] beat_count;
  logic decide;
  logic [BURST_WIDTH-1:0] address_index;
  logic [BURST_WIDTH-1:0] data_index;

  assign decide = issue_first || issue_second || issue_momentum;
  assign address_index = addressed[BURST_WIDTH-1:0];
  assign data_index = finished[BURST_WIDTH-1:0];

  // the decision is taken from the register written in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided <= '0;
      addressed <= '0;
      finished <= '0;
      beat_count <= '0;
    end else begin
      if (decide) begin
        burst_row_start[decided[BURST_WIDTH-1:0]] <=
            issue_momentum ? header_momentum_address : header_address;
        burst_row_end[decided[BURST_WIDTH-1:0]] <= issue_momentum ?
            header_momentum_address + address_t'(4) : header_address + address_t'(header_length);
        decided <= decided + 1'b1;
      end
      if (awvalid && awready) begin
        burst_address[address_index] <= awaddr;
        burst_length[address_index] <= awlen;
        addressed <= addressed + 1'b1;
      end
      if (wvalid && wready) begin
        beat_count <= wlast ? '0 : beat_count + 1'b1;
        if (wlast) finished <= finished + 1'b1;
      end
    end
  end

  logic beat_early;
  logic beat_last_wrong;
  logic strobe_wrong;
  logic aw_without_decision;

  assign aw_without_decision = awvalid && awready && addressed == decided;

  always_comb begin
    address_t beat_address;
    address_t byte_address;
    beat_address = '0;
    byte_address = '0;
    beat_early = wvalid && finished == addressed;
    beat_last_wrong = 1'b0;
    strobe_wrong = 1'b0;
    if (wvalid && !beat_early) begin
      beat_last_wrong = wlast != (beat_count == burst_length[data_index]);
      beat_address = burst_address[data_index] + address_t'({beat_count, 6'b000000});
      for (int byte_index = 0; byte_index < ROW_BEAT_BYTES; byte_index++) begin
        byte_address = beat_address + address_t'(byte_index);
        if (wstrb[byte_index] != (byte_address >= burst_row_start[data_index] &&
                                  byte_address < burst_row_end[data_index])) begin
          strobe_wrong = 1'b1;
        end
      end
    end
  end

  address_without_decision :
  assert property (@(posedge clk) disable iff (!rst_n) !aw_without_decision);

  data_after_address :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_early);

  wlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_last_wrong);

  strobes_cover_row :
  assert property (@(posedge clk) disable iff (!rst_n) !strobe_wrong);

  // rows with writes outstanding never overlap
  logic row_open[ROWS];
  address_t row_start[ROWS];
  address_t row_end[ROWS];
  logic overlap;

  always_comb begin
    address_t start;
    address_t stop;
    start = header_address;
    stop = header_address + address_t'(header_length);
    overlap = 1'b0;
    if (issue_first) begin
      for (int index = 0; index < ROWS; index++) begin
        if (row_open[index] && start < row_end[index] && row_start[index] < stop) overlap = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < ROWS; index++) row_open[index] <= 1'b0;
    end else begin
      if (response_last) row_open[response_row] <= 1'b0;
      if (issue_first) begin
        row_open[allocate_row]  <= 1'b1;
        row_start[allocate_row] <= header_address;
        row_end[allocate_row]   <= header_address + address_t'(header_length);
      end
    end
  end

  writes_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) !overlap);

  row_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue_first |-> !row_open[allocate_row]);

  // words against the counts of their rows, counted at word_last and compared in row order,
  // whichever of a row's header and words comes first
  logic [4:0] header_counts[8];
  logic [4:0] word_counts[8];
  logic [3:0] header_write;
  logic [3:0] word_write;
  logic [3:0] compare_read;
  logic [4:0] word_index;
  logic word_take;
  logic compare;
  logic word_count_wrong;

  assign word_take = word_valid && word_ready;
  assign compare = header_write != compare_read && word_write != compare_read;
  assign word_count_wrong = compare &&
      header_counts[compare_read[2:0]] != word_counts[compare_read[2:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_write <= '0;
      word_write   <= '0;
      compare_read <= '0;
      word_index   <= '0;
    end else begin
      if (row_valid && row_ready) begin
        header_counts[header_write[2:0]] <= row_words;
        header_write <= header_write + 1'b1;
      end
      if (word_take) begin
        word_index <= word_last ? '0 : word_index + 1'b1;
        if (word_last) begin
          word_counts[word_write[2:0]] <= word_index + 1'b1;
          word_write <= word_write + 1'b1;
        end
      end
      if (compare) compare_read <= compare_read + 1'b1;
    end
  end

  word_behind_header :
  assert property (@(posedge clk) disable iff (!rst_n) word_take |-> header_write != word_write);

  word_last_matches :
  assert property (@(posedge clk) disable iff (!rst_n) !word_count_wrong);

  words_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_index < 5'(MAX_BAG_WORDS) && 4'(header_write - compare_read) <= 4'd8 &&
      4'(word_write - compare_read) <= 4'd8);

  words_of_row :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> row_words == bag_words(
      row_dim
  ));

  // one written pulse per row
  logic [7:0] rows_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_open <= '0;
    end else begin
      rows_open <= rows_open + 8'(row_valid && row_ready) - 8'(written_valid);
    end
  end

  written_once :
  assert property (@(posedge clk) disable iff (!rst_n) written_valid |-> rows_open != '0);

endmodule

bind mk_row_writer mk_row_writer_chk u_mk_row_writer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .row_valid(drain.row_valid),
    .row_ready(drain.row_ready),
    .row_words(drain.row.words),
    .row_dim(jobs.job[drain.row.slot].table_desc.dim),
    .word_valid(drain.word_valid),
    .word_ready(drain.word_ready),
    .word_last(drain.word_last),
    .issue_first(issue_first),
    .issue_second(issue_second),
    .issue_momentum(issue_momentum),
    .row_done(row_done),
    .drop(drop),
    .header_dead(header_dead),
    .header_address(header.address),
    .header_length(header_length),
    .header_momentum_valid(header.momentum_valid),
    .header_momentum_address(header.momentum_address),
    .id_free(id_free),
    .allocate_row(u_response.allocate_row),
    .response_last(u_response.response_last),
    .response_row(u_response.response_row),
    .id_busy(u_response.id_busy),
    .awid(axi.awid),
    .awaddr(axi.awaddr),
    .awlen(axi.awlen),
    .awsize(axi.awsize),
    .awburst(axi.awburst),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .wdata(axi.wdata),
    .wstrb(axi.wstrb),
    .wlast(axi.wlast),
    .wvalid(axi.wvalid),
    .wready(axi.wready),
    .bid(axi.bid),
    .bvalid(axi.bvalid),
    .bready(axi.bready),
    .written_valid(status.written_valid)
);
