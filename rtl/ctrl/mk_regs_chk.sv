module mk_regs_chk
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic abort_valid,
    input logic abort_queue,
    input seq_t abort_seq,
    input logic abort_ready,
    input logic table_request_valid,
    input logic table_request_ready,
    input logic table_response_valid,
    input logic table_write_enable,
    input logic table_enable,
    input logic [2:0] table_word,
    input logic [31:16] table_read_high,
    input logic [$clog2(ERROR_LOG_DEPTH+1)-1:0] log_count,
    input logic ring_enable,
    input seq_t submit_tail,
    input seq_t submit_head,
    input seq_t complete_head,
    input seq_t complete_tail
);

  // apb
  reset_holds_pready :
  assert property (@(posedge clk) !rst_n |-> !pready);

  ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  // abort handshake
  abort_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid && !abort_ready |=> abort_valid
      && $stable(
      abort_queue
  ) && $stable(
      abort_seq
  ));

  abort_answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n) abort_ready |-> abort_valid);

  abort_single :
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid && abort_ready |=> !abort_valid);

  // table ram, snapshot reads first
  snapshot_first :
  assert property (@(posedge clk) disable iff (!rst_n) table_request_valid
      |-> table_enable && !table_write_enable);

  snapshot_response :
  assert property (@(posedge clk) disable iff (!rst_n) table_request_valid && table_request_ready
      |=> table_response_valid);

  snapshot_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n) table_response_valid |-> $past(
      table_request_valid && table_request_ready
  ));

  // reserved descriptor bits
  momentum_high_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) table_word == 3'(TABLE_WORD_MOMENTUM_HI)
      |-> table_read_high[31:ADDR_WIDTH-32] == '0);

  shape_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) table_word == 3'(TABLE_WORD_SHAPE)
      |-> table_read_high[31:16+DIM_WIDTH] == '0);

  // log
  log_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(log_count) <= ERROR_LOG_DEPTH);

  // ring counts move forward only, measured from the head and tail of the write's cycle
  logic was_running;
  logic was_enabled;
  seq_t last_submit_tail;
  seq_t last_submit_head;
  seq_t last_complete_head;
  seq_t last_complete_tail;

  always_ff @(posedge clk) begin
    was_running <= rst_n;
    was_enabled <= ring_enable;
    last_submit_tail <= submit_tail;
    last_submit_head <= submit_head;
    last_complete_head <= complete_head;
    last_complete_tail <= complete_tail;
  end

  submit_tail_forward :
  assert property (@(posedge clk) disable iff (!rst_n) was_running && was_enabled
      && submit_tail != last_submit_tail
      |-> seq_t'(submit_tail - last_submit_head) >= seq_t'(last_submit_tail - last_submit_head));

  complete_head_forward :
  assert property (@(posedge clk) disable iff (!rst_n) was_running && was_enabled
      && complete_head != last_complete_head
      |-> seq_t'(last_complete_tail - complete_head)
      <= seq_t'(last_complete_tail - last_complete_head));

endmodule

bind mk_regs mk_regs_chk regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .abort_valid(abort_request.valid),
    .abort_queue(abort_request.queue),
    .abort_seq(abort_request.seq),
    .abort_ready(abort_request.ready),
    .table_request_valid(table_port.request_valid),
    .table_request_ready(table_port.request_ready),
    .table_response_valid(table_port.response_valid),
    .table_write_enable(table_block.table_write_enable),
    .table_enable(table_block.table_enable),
    .table_word(table_block.access_word),
    .table_read_high(table_block.read_word[31:16]),
    .log_count(log_count),
    .ring_enable(ring.enable),
    .submit_tail(ring.submit_tail),
    .submit_head(ring.submit_head),
    .complete_head(ring.complete_head),
    .complete_tail(ring.complete_tail)
);
