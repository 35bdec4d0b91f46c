module tb_out_writer;
  import mk_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int BAGS_PER_SLOT = 24;
  localparam longint SLOT_REGION = 64'h10_0000;
  localparam longint ERROR_ADDRESS = 64'h20_0000 + 64'h4000;
  localparam longint RATE_REGION = 64'h80_0000;
  localparam int RATE_BAGS = 400;
  localparam int POOL_BAGS = 12;
  localparam int POOL_DIM = 100;
  localparam int DIVIDE_LATENCY = mk_fp_pkg::DIVIDE_LATENCY;

  logic clk;
  logic rst_n;
  int   seed;
  int   cycle;
  int   phase_start;

  mk_drain_if drain0 ();
  mk_drain_if drain1 ();
  mk_bag_if empty_bags ();
  mk_job_if jobs ();
  mk_job_event_if events ();
  mk_log_if log ();
  mk_axi_write_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) axi ();
  logic outstanding;
  logic busy;

  mk_out_writer dut (
      .clk(clk),
      .rst_n(rst_n),
      .drain0(drain0),
      .drain1(drain1),
      .empty_bags(empty_bags),
      .jobs(jobs),
      .output_write(axi),
      .events(events),
      .log(log),
      .outstanding(outstanding),
      .busy(busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // bag under test
  typedef struct {
    int slot;
    int number;
    int count;
    longint address;
    bit empty;
    logic [31:0] values[];
  } bag_t;

  // bags of port 0, port 1 and the empty bags from the streamer
  bag_t bags[3][$];
  byte expected[longint];
  bit written[longint];
  int written_bags[JOB_SLOTS];
  int discarded_bags[JOB_SLOTS];
  int write_errors[JOB_SLOTS];
  int aborted_slot_aw_after;
  int abort_cycle;

  // exact base_value integers in the output formats
  function automatic logic [15:0] int_to_half(int value, bit bf16);
    int magnitude;
    int exponent;
    logic [15:0] bits;
    if (value == 0) return 16'h0000;
    magnitude = value < 0 ? -value : value;
    exponent  = 0;
    while ((magnitude >> exponent) > 1) exponent++;
    if (bf16) begin
      bits = {value < 0, 8'(exponent + 127), 7'((magnitude << 7 >> exponent) & 32'h7f)};
    end else begin
      bits = {value < 0, 5'(exponent + 15), 10'((magnitude << 10 >> exponent) & 32'h3ff)};
    end
    return bits;
  endfunction

  function automatic logic [31:0] int_to_single(int value);
    int magnitude;
    int exponent;
    if (value == 0) return 32'h0;
    magnitude = value < 0 ? -value : value;
    exponent  = 0;
    while ((magnitude >> exponent) > 1) exponent++;
    return {
      value < 0, 8'(exponent + 127), 23'((longint'(magnitude) << 23 >> exponent) & 32'h7fffff)
    };
  endfunction

  task automatic make_bags();
    int dim;
    int stride;
    int start;
    int element_bytes;
    int base_value;
    logic [31:0] expected_bits;
    logic [15:0] half;
    bag_t bag;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      dim = 8 + 4 * $urandom_range(0, 60) + (slot == 1 ? 1 : 0);
      jobs.job[slot] = '0;
      jobs.job[slot].seq = 32'(100 + slot);
      jobs.job[slot].table_desc.dim = dim_t'(slot == 2 ? 1024 : dim);
      jobs.job[slot].output_format = output_format_e'(slot % 3);
      jobs.job[slot].pool = slot == 1 ? POOL_MEAN : POOL_SUM;
    end
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      stride = 4 * $urandom_range(0, 40);
      start  = 4 * $urandom_range(0, 7);
      for (int number = 0; number < BAGS_PER_SLOT; number++) begin
        dim = int'(jobs.job[slot].table_desc.dim);
        element_bytes = jobs.job[slot].output_format == OUTPUT_FP32 ? 4 : 2;
        bag.slot = slot;
        bag.number = number;
        bag.empty = $urandom_range(0, 9) == 0;
        bag.count = bag.empty ? 0 : $urandom_range(1, 8);
        bag.address = SLOT_REGION * (slot + 1) + start
            + longint'(number) * (((dim * element_bytes + 3) / 4) * 4 + stride);
        if (slot == 2 && number == 5) bag.address = ERROR_ADDRESS;
        bag.values = new[((dim + 63) / 64) * 64];
        for (int element = 0; element < bag.values.size(); element++) begin
          base_value = int'($urandom_range(0, 400)) - 200;
          if (jobs.job[slot].output_format == OUTPUT_FP32 && slot != 1) begin
            bag.values[element] = $urandom();
            expected_bits = bag.values[element];
            if (expected_bits[30:23] == 8'hff && expected_bits[22:0] != 0)
              expected_bits = 32'h7fc00000;
          end else begin
            bag.values[element] = int_to_single(base_value * (slot == 1 ? bag.count : 1));
            expected_bits = int_to_single(base_value);
          end
          if (bag.empty) expected_bits = 32'h0;
          if (element < dim) begin
            if (element_bytes == 4) begin
              for (int k = 0; k < 4; k++) expected[bag.address+4*element+k] = expected_bits[8*k+:8];
            end else begin
              half = int_to_half(bag.empty ? 0 : base_value,
                                 jobs.job[slot].output_format == OUTPUT_BF16);
              for (int k = 0; k < 2; k++) expected[bag.address+2*element+k] = half[8*k+:8];
            end
          end
        end
        if ($test$plusargs("trace"))
          $display(
              "bag slot %0d number %0d address %h dim %0d empty %0d v0 %h count %0d e0 %h%h",
              slot,
              number,
              bag.address,
              dim,
              bag.empty,
              bag.values[0],
              bag.count,
              expected[bag.address+1],
              expected[bag.address]
          );
        bags[bag.empty?2 : (slot+number)%2].push_back(bag);
      end
    end
  endtask

  // bags of one job alone, dimension 100 in fp32, for the divider clock counts
  task automatic make_pool_bags(int slot, pool_mode_e pool, longint region);
    int base_value;
    logic [31:0] expected_bits;
    bag_t bag;
    jobs.job[slot] = '0;
    jobs.job[slot].seq = 32'(200 + slot);
    jobs.job[slot].table_desc.dim = dim_t'(POOL_DIM);
    jobs.job[slot].output_format = OUTPUT_FP32;
    jobs.job[slot].pool = pool;
    for (int number = 0; number < POOL_BAGS; number++) begin
      bag.slot = slot;
      bag.number = number;
      bag.empty = 1'b0;
      bag.count = $urandom_range(1, 8);
      bag.address = region + longint'(number) * 4 * POOL_DIM;
      bag.values = new[((POOL_DIM + 63) / 64) * 64];
      for (int element = 0; element < bag.values.size(); element++) begin
        base_value = int'($urandom_range(0, 400)) - 200;
        bag.values[element] = int_to_single(base_value * (pool == POOL_MEAN ? bag.count : 1));
        expected_bits = int_to_single(base_value);
        if (element < POOL_DIM) begin
          for (int k = 0; k < 4; k++) expected[bag.address+4*element+k] = expected_bits[8*k+:8];
        end
      end
      bags[number%2].push_back(bag);
    end
  endtask

  // divider clock edges and mean chunks while counting
  int divide_edges;
  int mean_chunks;
  bit counting;

  always @(posedge dut.divide_clk) if (counting) divide_edges++;

  always @(posedge clk) begin
    if (counting && dut.chunk_issue && dut.bag_mean) mean_chunks++;
  end

  task automatic run_pool(string name, int slot, pool_mode_e pool, longint region);
    make_pool_bags(slot, pool, region);
    phase_start = cycle;
    divide_edges = 0;
    mean_chunks = 0;
    counting = 1'b1;

    // the drivers start between edges, as they do after reset
    #1;
    fork
      drive_port(0);
      drive_port(1);
    join
    wait (!busy);
    repeat (20) @(posedge clk);
    counting = 1'b0;
    foreach (expected[address]) begin
      if (address >= region && address < region + SLOT_REGION && !written.exists(address))
        $fatal(1, "%s: byte %h never written", name, address);
    end
    if (pool == POOL_MEAN) begin
      if (mean_chunks == 0 || divide_edges < DIVIDE_LATENCY ||
          divide_edges > mean_chunks * DIVIDE_LATENCY)
        $fatal(
            1, "%s: %0d divider clock edges for %0d mean chunks", name, divide_edges, mean_chunks
        );
    end else if (divide_edges != 0 || mean_chunks != 0) begin
      $fatal(1, "%s: %0d divider clock edges and %0d mean chunks", name, divide_edges, mean_chunks);
    end
    $display("%s: %0d bags in %0d cycles, %0d divider clock edges for %0d mean chunks", name,
             POOL_BAGS, cycle - phase_start, divide_edges, mean_chunks);
  endtask

  // drain sources
  task automatic drive_port(int port);
    bag_t bag;
    int words;
    drain_bag_t header;
    lane_data_t data;
    while (bags[port].size() != 0) begin
      bag = bags[port].pop_front();
      words = bag.empty ? 0 : bag.values.size() / 64;
      header.slot = slot_t'(bag.slot);
      header.number = 32'(bag.number);
      header.count = bag_count_t'(bag.count);
      header.output_address = address_t'(bag.address);
      header.words = 5'(words == 0 ? (jobs.job[bag.slot].table_desc.dim + 63) / 64 : words);
      header.empty = bag.empty;
      repeat ($urandom_range(
          0, 3
      )) begin
        @(posedge clk);
        #1;
      end
      if (port == 0) begin
        drain0.bag = header;
        drain0.bag_valid = 1'b1;
        do begin
          @(posedge clk);
          #1;
        end while (!bag_fire[0]);
        drain0.bag_valid = 1'b0;
      end else begin
        drain1.bag = header;
        drain1.bag_valid = 1'b1;
        do begin
          @(posedge clk);
          #1;
        end while (!bag_fire[1]);
        drain1.bag_valid = 1'b0;
      end
      for (int word = 0; word < words; word++) begin
        for (int lane = 0; lane < 64; lane++) data[lane] = bag.values[64*word+lane];
        // words now and then late, so the writer waits for them at a bag start and mid-bag
        if ($urandom_range(0, 3) == 0) begin
          repeat ($urandom_range(
              1, 12
          )) begin
            @(posedge clk);
            #1;
          end
        end
        if (port == 0) begin
          drain0.word = data;
          drain0.word_last = word == words - 1;
          drain0.word_valid = 1'b1;
          do begin
            @(posedge clk);
            #1;
          end while (!word_fire[0]);
          drain0.word_valid = 1'b0;
        end else begin
          drain1.word = data;
          drain1.word_last = word == words - 1;
          drain1.word_valid = 1'b1;
          do begin
            @(posedge clk);
            #1;
          end while (!word_fire[1]);
          drain1.word_valid = 1'b0;
        end
      end
    end
  endtask

  task automatic drive_empty();
    bag_t bag;
    while (bags[2].size() != 0) begin
      bag = bags[2].pop_front();
      repeat ($urandom_range(
          0, 3
      )) begin
        @(posedge clk);
        #1;
      end
      empty_bags.header.slot = slot_t'(bag.slot);
      empty_bags.header.number = 32'(bag.number);
      empty_bags.header.count = '0;
      empty_bags.header.output_address = address_t'(bag.address);
      empty_bags.header_valid = 1'b1;
      do begin
        @(posedge clk);
        #1;
      end while (!empty_fire);
      empty_bags.header_valid = 1'b0;
    end
  endtask

  // handshakes as sampled at the clock edge
  logic [1:0] bag_fire;
  logic [1:0] word_fire;
  logic empty_fire;

  always @(posedge clk) begin
    bag_fire   <= {drain1.bag_valid && drain1.bag_ready, drain0.bag_valid && drain0.bag_ready};
    word_fire  <= {drain1.word_valid && drain1.word_ready, drain0.word_valid && drain0.word_ready};
    empty_fire <= empty_bags.header_valid && empty_bags.header_ready;
  end

  // back-to-back empty bags with the write channels always ready, one beat a cycle expected
  bit full_speed;
  int rate_first_take;
  int rate_last_beat;
  int rate_beats;

  task automatic measure_rate();
    longint address;
    int dim;
    jobs.job[0].table_desc.dim = 64;
    jobs.job[0].output_format = OUTPUT_FP16;
    dim = 64;
    full_speed = 1'b1;
    rate_first_take = 0;
    rate_beats = 0;
    address = RATE_REGION;
    @(posedge clk);
    #1;
    for (int number = 0; number < RATE_BAGS; number++) begin
      for (int k = 0; k < 2 * dim; k++) expected[address+k] = 8'h00;
      rate_beats += int'((address % 32 + 2 * dim + 31) / 32);
      empty_bags.header.slot = '0;
      empty_bags.header.number = 32'(number);
      empty_bags.header.count = '0;
      empty_bags.header.output_address = address_t'(address);
      empty_bags.header_valid = 1'b1;
      do begin
        @(posedge clk);
        #1;
      end while (!empty_fire);
      if (number == 0) rate_first_take = cycle;
      address += longint'(2 * dim + 4 * (number % 3));
    end
    empty_bags.header_valid = 1'b0;
    wait (!busy);
    $display("%0d empty bags, %0d beats in %0d cycles", RATE_BAGS, rate_beats,
             rate_last_beat - rate_first_take);
    if (rate_last_beat - rate_first_take > rate_beats + 40)
      $fatal(1, "%0d beats took %0d cycles", rate_beats, rate_last_beat - rate_first_take);
    full_speed = 1'b0;
  endtask

  // write subordinate with random stalls, checking every strobed byte
  typedef struct {
    longint address;
    int beats;
    int id;
  } burst_t;

  burst_t aw_queue[$];
  burst_t b_queue[$];
  longint response_address[$];
  longint b_address;

  always @(posedge clk) begin
    if (rst_n) begin
      axi.awready <= full_speed || $urandom_range(0, 3) != 0;
      axi.wready  <= full_speed || $urandom_range(0, 3) != 0;
      if (axi.awvalid && axi.awready) begin
        burst_t burst;
        burst.address = longint'(axi.awaddr);
        burst.beats = int'(axi.awlen) + 1;
        burst.id = int'(axi.awid);
        if (axi.awsize != 3'd5 || axi.awburst != AXI_BURST_INCR) $fatal(1, "bad burst type");
        if ((burst.address & 31) != 0) $fatal(1, "unaligned burst %h", burst.address);
        if ((burst.address >> 12) != ((burst.address + 32 * burst.beats - 1) >> 12))
          $fatal(1, "burst crosses 4 kb at %h", burst.address);
        if (abort_cycle != 0 && cycle > abort_cycle + 2 && burst.address >= SLOT_REGION * 4
            && burst.address < SLOT_REGION * 5)
          aborted_slot_aw_after++;
        if ($test$plusargs("trace"))
          $display("%0d aw %h len %0d", cycle, burst.address, burst.beats);
        aw_queue.push_back(burst);
        response_address.push_back(burst.address);
      end
      if (axi.wvalid && axi.wready) begin
        rate_last_beat <= cycle;
        if (aw_queue.size() == 0) $fatal(1, "write data before its address");
        if ($test$plusargs("trace"))
          $display(
              "%0d w %h strb %h last %0d q %0d data %h",
              cycle,
              aw_queue[0].address,
              axi.wstrb,
              axi.wlast,
              aw_queue.size(),
              axi.wdata
          );
        for (int k = 0; k < 32; k++) begin
          if (axi.wstrb[k]) begin
            longint address;
            address = aw_queue[0].address + k;
            if (!expected.exists(address)) $fatal(1, "write outside the vectors at %h", address);
            if (written.exists(address)) $fatal(1, "byte %h written twice", address);
            if (axi.wdata[8*k+:8] !== expected[address])
              $fatal(
                  1, "byte %h: expected %h, seen %h", address, expected[address], axi.wdata[8*k+:8]
              );
            written[address] = 1'b1;
          end
        end
        aw_queue[0].address += 32;
        aw_queue[0].beats--;
        if ((aw_queue[0].beats == 0) != axi.wlast) $fatal(1, "wlast misplaced");
        if (aw_queue[0].beats == 0) begin
          b_queue.push_back(aw_queue.pop_front());
        end
      end
      if (axi.bvalid && axi.bready) begin
        void'(b_queue.pop_front());
        void'(response_address.pop_front());
        axi.bvalid <= 1'b0;
      end else if (!axi.bvalid && b_queue.size() != 0 && (full_speed || $urandom_range(
              0, 2
          ) == 0)) begin
        b_address = response_address[0];
        axi.bvalid <= 1'b1;
        axi.bid <= axi_id_t'(b_queue[0].id);
        axi.bresp <= b_address == ERROR_ADDRESS ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
    end else begin
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.bvalid  <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        written_bags[slot] += int'(events.bags_written[slot]);
        discarded_bags[slot] += int'(events.bags_discarded[slot]);
        write_errors[slot] += int'(events.write_error[slot]);
        if (events.bags_sent[slot] != 0 || events.rows_flagged[slot] != 0)
          $fatal(1, "foreign event");
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    drain0.bag_valid = 1'b0;
    drain0.word_valid = 1'b0;
    drain1.bag_valid = 1'b0;
    drain1.word_valid = 1'b0;
    empty_bags.header_valid = 1'b0;
    full_speed = 1'b0;
    jobs.active = '1;
    jobs.aborted = '0;
    jobs.start_valid = 1'b0;
    abort_cycle = 0;
    aborted_slot_aw_after = 0;
    counting = 1'b0;
    phase_start = 0;
    make_bags();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      drive_port(0);
      drive_port(1);
      drive_empty();
      begin
        repeat (2000) @(posedge clk);
        jobs.aborted[3] <= 1'b1;
        abort_cycle = cycle;
      end
    join
    wait (!busy);
    repeat (20) @(posedge clk);
    for (int slot = 0; slot < 3; slot++) begin
      if (written_bags[slot] != BAGS_PER_SLOT || discarded_bags[slot] != 0)
        $fatal(
            1,
            "slot %0d: %0d bags written, %0d discarded",
            slot,
            written_bags[slot],
            discarded_bags[slot]
        );
    end
    if (written_bags[3] + discarded_bags[3] != BAGS_PER_SLOT)
      $fatal(1, "aborted slot: %0d written, %0d discarded", written_bags[3], discarded_bags[3]);
    if (write_errors[2] == 0) $fatal(1, "write error not reported");
    if (aborted_slot_aw_after != 0) $fatal(1, "write issued after the abort");
    foreach (expected[address]) begin
      if (!written.exists(address) && address < SLOT_REGION * 4)
        $fatal(1, "byte %h never written", address);
    end
    $display("bags written %0d %0d %0d %0d, discarded %0d", written_bags[0], written_bags[1],
             written_bags[2], written_bags[3], discarded_bags[3]);
    measure_rate();
    if (written_bags[0] != BAGS_PER_SLOT + RATE_BAGS)
      $fatal(1, "%0d bags written in slot 0", written_bags[0]);
    foreach (expected[address]) begin
      if (!written.exists(address) && address >= RATE_REGION)
        $fatal(1, "byte %h never written", address);
    end
    run_pool("sum job", 0, POOL_SUM, SLOT_REGION * 6);
    run_pool("mean job", 1, POOL_MEAN, SLOT_REGION * 7);
    $display("PASS");
    $finish;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - phase_start > WATCHDOG_CYCLES) begin
      $display(
          "bags left %0d %0d, busy %0d active %0d credits %0d outstanding %0d written %0d %0d %0d %0d",
          bags[0].size(), bags[1].size(), busy, dut.bag_active, dut.credits_used, outstanding,
          written_bags[0], written_bags[1], written_bags[2], written_bags[3]);
      $display(
          "flush %0d loaded %0d words_left %0d elements_left %0d word_valid %0d port %0d slice %0d fmt %0d",
          dut.flush_pending, dut.word_loaded, dut.words_left, dut.elements_left, dut.word_valid,
          dut.bag_source, dut.slice, dut.bag_format);
      $display(
          "axi burst_valid %0d beats %0d drop %0d count %0d aw_pending %0d responses pending %0d loaded %0d beats_left %0d fifo %0d",
          dut.axi_side.burst_valid, dut.axi_side.burst_head.beats, dut.axi_side.burst_head.drop,
          dut.axi_side.beat_count, dut.axi_side.aw_pending, dut.axi_side.response_valid,
          dut.axi_side.bag_loaded, dut.axi_side.beats_left, dut.beat_fifo_valid);
      $display("drain valid bag %0d %0d word %0d %0d, pending %0d mean %0d", drain0.bag_valid,
               drain1.bag_valid, drain0.word_valid, drain1.word_valid, dut.divide_pending,
               dut.bag_mean);
      $fatal(1, "watchdog");
    end
  end

endmodule
