module mk_reduce_bags
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mk_open_if.accumulator open,
    mk_job_if.unit jobs,

    // steps leaving the write stage
    input logic      written_valid,
    input acc_word_t written_bag,
    input slot_t     written_slot,
    input logic      written_discard,
    input logic      written_bag_end,

    // drain sequencing
    output logic       header_valid,
    input  logic       header_ready,
    output drain_bag_t header,
    output logic       read_request,
    output acc_word_t  read_address,
    output acc_word_t  read_bag,
    output logic       read_last,
    input  logic       read_issue,
    input  logic       release_valid,
    input  acc_word_t  release_bag,

    output logic [JOB_SLOTS-1:0][1:0] bags_discarded,
    output logic                      busy
);

  localparam int unsigned CLOSE_DEPTH = ACC_WORDS;
  localparam int unsigned CLOSE_POINTER_WIDTH = $clog2(CLOSE_DEPTH);
  localparam int unsigned CLOSE_COUNT_WIDTH = $clog2(CLOSE_DEPTH + 1);
  localparam int unsigned USED_WIDTH = $clog2(ACC_WORDS + 1);
  localparam int unsigned WORDS_WIDTH = $clog2(MAX_BAG_WORDS + 1);

  typedef logic [WORDS_WIDTH-1:0] bag_words_t;
  typedef logic [USED_WIDTH-1:0] used_t;
  typedef logic [CLOSE_POINTER_WIDTH-1:0] close_pointer_t;

  typedef struct packed {
    slot_t slot;
    logic [BAG_NUMBER_WIDTH-1:0] number;
    bag_count_t count;
    address_t output_address;
  } bag_info_t;

  typedef enum logic [1:0] {
    DRAIN_IDLE,
    DRAIN_INFO,
    DRAIN_SEND
  } drain_state_e;

  // region ring
  acc_word_t head;
  acc_word_t tail;
  used_t used;
  used_t free_words;
  bag_words_t words_table[ACC_WORDS];
  logic [ACC_WORDS-1:0] done;
  logic [ACC_WORDS-1:0] discarded;
  logic claim;
  logic release_region;
  bag_words_t tail_words;

  assign free_words = used_t'(ACC_WORDS) - used;
  assign open.base = head;
  assign open.ready = rst_n && free_words >= used_t'(open.bag.words);
  assign claim = open.valid && open.ready;
  assign tail_words = words_table[tail];
  assign release_region = used != '0 && done[tail];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      used <= '0;
    end else begin
      if (claim) head <= head + acc_word_t'(open.bag.words);
      if (release_region) tail <= tail + acc_word_t'(tail_words);
      used <= used + (claim ? used_t'(open.bag.words) : '0) -
          (release_region ? used_t'(tail_words) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (claim) words_table[head] <= open.bag.words;
  end

  // bag information, read once when the bag drains
  bag_info_t claim_info;
  bag_info_t stored_info;
  acc_word_t close_head;
  logic pop;

  assign claim_info = '{
          slot: open.bag.slot,
          number: open.bag.number,
          count: open.bag.count,
          output_address: open.bag.output_address
      };

  mk_ram_1r1w #(
      .DEPTH(ACC_WORDS),
      .WIDTH($bits(bag_info_t)),
      .MASK_WIDTH(1)
  ) u_info (
      .clk(clk),
      .read_enable(pop),
      .read_address(close_head),
      .read_data(stored_info),
      .write_enable(claim),
      .write_address(head),
      .write_data(claim_info),
      .write_mask(1'b1)
  );

  // close
  logic close;
  logic close_discard;
  logic close_push;

  assign close = written_valid && written_bag_end;
  assign close_discard = discarded[written_bag] || written_discard || jobs.aborted[written_slot];
  assign close_push = close && !close_discard;

  // closed bags in close order
  acc_word_t close_queue[CLOSE_DEPTH];
  close_pointer_t close_write_pointer;
  close_pointer_t close_read_pointer;
  logic [CLOSE_COUNT_WIDTH-1:0] close_count;

  function automatic close_pointer_t close_next(close_pointer_t pointer);
    return pointer == close_pointer_t'(CLOSE_DEPTH - 1) ? '0 : pointer + close_pointer_t'(1);
  endfunction

  assign close_head = close_queue[close_read_pointer];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_write_pointer <= '0;
      close_read_pointer <= '0;
      close_count <= '0;
    end else begin
      if (close_push) close_write_pointer <= close_next(close_write_pointer);
      if (pop) close_read_pointer <= close_next(close_read_pointer);
      close_count <= close_count + (CLOSE_COUNT_WIDTH)'(close_push) - (CLOSE_COUNT_WIDTH)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (close_push) close_queue[close_write_pointer] <= written_bag;
  end

  // drain sequencer
  drain_state_e drain_state;
  acc_word_t current;
  bag_words_t current_words;
  logic drain_discard;
  logic drain_start;
  logic header_valid_q;
  drain_bag_t header_q;
  bag_words_t words_left;
  acc_word_t next_word;

  assign pop = drain_state == DRAIN_IDLE && close_count != '0;
  assign current_words = words_table[current];
  assign drain_discard = drain_state == DRAIN_INFO && jobs.aborted[stored_info.slot];
  assign drain_start = drain_state == DRAIN_INFO && !drain_discard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_state <= DRAIN_IDLE;
      header_valid_q <= 1'b0;
      words_left <= '0;
    end else begin
      case (drain_state)
        DRAIN_IDLE: begin
          if (pop) drain_state <= DRAIN_INFO;
        end
        DRAIN_INFO: begin
          if (drain_discard) begin
            drain_state <= DRAIN_IDLE;
          end else begin
            drain_state <= DRAIN_SEND;
            header_valid_q <= 1'b1;
            words_left <= current_words;
          end
        end
        DRAIN_SEND: begin
          if (header_valid_q && header_ready) header_valid_q <= 1'b0;
          if (read_issue) words_left <= words_left - bag_words_t'(1);
          if (!header_valid_q && words_left == '0) drain_state <= DRAIN_IDLE;
        end
        default: drain_state <= DRAIN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pop) current <= close_head;
    if (drain_start) begin
      header_q <= '{
          slot: stored_info.slot,
          number: stored_info.number,
          count: stored_info.count,
          output_address: stored_info.output_address,
          words: current_words,
          empty: 1'b0
      };
      next_word <= current;
    end else if (read_issue) begin
      next_word <= next_word + acc_word_t'(1);
    end
  end

  assign header_valid = header_valid_q;
  assign header = header_q;
  assign read_request = drain_state == DRAIN_SEND && words_left != '0;
  assign read_address = next_word;
  assign read_bag = current;
  assign read_last = words_left == bag_words_t'(1);

  // region state per base word
  logic [ACC_WORDS-1:0] done_set;
  logic [ACC_WORDS-1:0] done_clear;
  logic [ACC_WORDS-1:0] discard_set;
  logic [ACC_WORDS-1:0] discard_clear;

  always_comb begin
    done_set = '0;
    done_clear = '0;
    discard_set = '0;
    discard_clear = '0;
    if (close && close_discard) done_set[written_bag] = 1'b1;
    if (drain_discard) done_set[current] = 1'b1;
    if (release_valid) done_set[release_bag] = 1'b1;
    if (release_region) done_clear[tail] = 1'b1;
    if (written_valid && written_discard) discard_set[written_bag] = 1'b1;
    if (claim) discard_clear[head] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= '0;
      discarded <= '0;
    end else begin
      done <= (done & ~done_clear) | done_set;
      discarded <= (discarded & ~discard_clear) | discard_set;
    end
  end

  // discarded bags counted for their jobs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bags_discarded <= '0;
    end else begin
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        bags_discarded[slot] <= 2'(close && close_discard && written_slot == slot_t'(slot)) +
            2'(drain_discard && stored_info.slot == slot_t'(slot));
      end
    end
  end

  assign busy = used != '0 || close_count != '0 || drain_state != DRAIN_IDLE ||
      bags_discarded != '0;

endmodule
