module tb_ctl_axi;

  import mk_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int CLIENT_DESCRIPTOR = 0;
  localparam int CLIENT_ARRAY = 1;
  localparam int CLIENT_COMPLETION = 0;
  localparam int CLIENT_OUTPUT = 1;

  typedef struct packed {
    axi_id_t id;
    address_t address;
    logic [7:0] length;
  } request_t;

  typedef struct packed {
    axi_id_t id;
    address_t address;
    logic [7:0] length;
    logic [7:0] sent;
    logic [63:0] ready_cycle;
  } read_t;

  typedef struct packed {
    axi_id_t id;
    logic [63:0] ready_cycle;
  } response_t;

  logic clk;
  logic rst_n;
  logic outstanding;
  int seed;
  longint cycle;

  mk_axi_read_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) descriptor_read ();
  mk_axi_read_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) array_read ();
  mk_axi_write_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) completion_write ();
  mk_axi_write_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) output_write ();
  mk_axi_read_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) ctl_read ();
  mk_axi_write_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) ctl_write ();

  mk_ctl_axi u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .descriptor_read(descriptor_read),
      .array_read(array_read),
      .completion_write(completion_write),
      .output_write(output_write),
      .ctl_read(ctl_read),
      .ctl_write(ctl_write),
      .outstanding(outstanding)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // knobs
  int request_percent = 50;
  int ready_percent = 70;
  int memory_ready_percent = 70;
  int latency_max = 30;
  bit traffic = 1'b0;

  // bench state
  request_t forwarded_reads[$];
  request_t forwarded_writes[$];
  request_t pending_reads[2][4][$];
  int read_beats_seen[2][4];
  request_t pending_writes[2][$];
  request_t write_data_queue[2][$];
  int write_beat[2];
  read_t memory_reads[16][$];
  request_t memory_bursts[$];
  response_t memory_responses[$];
  logic [CTL_DATA_WIDTH-1:0] memory_w_data[$];
  logic [CTL_DATA_WIDTH/8-1:0] memory_w_strobe[$];
  int open_transactions;
  int reads_done;
  int writes_done;
  int grants[2];
  int pending_data_bursts;

  function automatic logic [CTL_DATA_WIDTH-1:0] pattern(logic [63:0] key, int beat);
    logic [CTL_DATA_WIDTH-1:0] value;
    for (int word = 0; word < CTL_DATA_WIDTH / 32; word++) begin
      value[32*word+:32] = 32'(key * 64'h9E37_79B9_7F4A_7C15) ^ 32'(beat * 977 + word * 31);
    end
    return value;
  endfunction

  function automatic request_t random_request(bit descriptor, bit write);
    request_t request;
    request.address = {$urandom(), $urandom()};
    request.address[4:0] = 5'd0;
    if (write) begin
      request.id = descriptor ? CTL_ID_COMPLETION : CTL_ID_OUTPUT;
      request.length = descriptor ? 8'd0 : 8'($urandom_range(0, 15));
    end else begin
      request.id = descriptor ? CTL_ID_DESCRIPTOR : axi_id_t'($urandom_range(1, 3));
      request.length = descriptor ? 8'd1 : 8'($urandom_range(0, 15));
    end
    return request;
  endfunction

  function automatic int open_reads(int client);
    int count;
    count = 0;
    for (int id = 0; id < 4; id++) count += pending_reads[client][id].size();
    return count;
  endfunction

  // read clients
  always @(posedge clk) begin
    if (!rst_n) begin
      descriptor_read.arvalid <= 1'b0;
      array_read.arvalid <= 1'b0;
      descriptor_read.rready <= 1'b0;
      array_read.rready <= 1'b0;
    end else begin
      if (descriptor_read.arvalid && descriptor_read.arready) begin
        pending_reads[CLIENT_DESCRIPTOR][descriptor_read.arid].push_back(
            '{id: descriptor_read.arid, address: descriptor_read.araddr,
              length: descriptor_read.arlen});
        forwarded_reads.push_back('{id: descriptor_read.arid, address: descriptor_read.araddr,
                                    length: descriptor_read.arlen});
        open_transactions++;
        grants[0]++;
      end
      if (array_read.arvalid && array_read.arready) begin
        pending_reads[CLIENT_ARRAY][array_read.arid].push_back(
            '{id: array_read.arid, address: array_read.araddr, length: array_read.arlen});
        forwarded_reads.push_back('{id: array_read.arid, address: array_read.araddr,
                                    length: array_read.arlen});
        open_transactions++;
        grants[1]++;
      end
      if ((!descriptor_read.arvalid || descriptor_read.arready)) begin
        descriptor_read.arvalid <= 1'b0;
        if (traffic && open_reads(CLIENT_DESCRIPTOR) < 8 &&
            $urandom_range(0, 99) < request_percent) begin
          request_t request;
          request = random_request(1'b1, 1'b0);
          descriptor_read.arvalid <= 1'b1;
          descriptor_read.arid <= request.id;
          descriptor_read.araddr <= request.address;
          descriptor_read.arlen <= request.length;
          descriptor_read.arsize <= 3'd5;
          descriptor_read.arburst <= AXI_BURST_INCR;
        end
      end
      if ((!array_read.arvalid || array_read.arready)) begin
        array_read.arvalid <= 1'b0;
        if (traffic && open_reads(CLIENT_ARRAY) < 48 &&
            $urandom_range(0, 99) < request_percent) begin
          request_t request;
          request = random_request(1'b0, 1'b0);
          array_read.arvalid <= 1'b1;
          array_read.arid <= request.id;
          array_read.araddr <= request.address;
          array_read.arlen <= request.length;
          array_read.arsize <= 3'd5;
          array_read.arburst <= AXI_BURST_INCR;
        end
      end

      // returned data, in order within each id
      if (descriptor_read.rvalid && descriptor_read.rready) begin
        take_read(CLIENT_DESCRIPTOR, descriptor_read.rid, descriptor_read.rdata,
                  descriptor_read.rlast);
      end
      if (array_read.rvalid && array_read.rready) begin
        take_read(CLIENT_ARRAY, array_read.rid, array_read.rdata, array_read.rlast);
      end
      descriptor_read.rready <= $urandom_range(0, 99) < ready_percent;
      array_read.rready <= $urandom_range(0, 99) < ready_percent;
    end
  end

  task automatic take_read(int client, axi_id_t id, logic [CTL_DATA_WIDTH-1:0] data,
                           logic last);
    request_t request;
    if ((client == CLIENT_DESCRIPTOR) != (id == CTL_ID_DESCRIPTOR)) begin
      $fatal(1, "read data of id %0d routed to client %0d", id, client);
    end
    if (pending_reads[client][id].size() == 0) $fatal(1, "unexpected read data on id %0d", id);
    request = pending_reads[client][id][0];
    if (data != pattern(64'(request.address), read_beats_seen[client][id])) begin
      $fatal(1, "read data of %h beat %0d corrupted", request.address,
             read_beats_seen[client][id]);
    end
    if (last != (read_beats_seen[client][id] == int'(request.length))) begin
      $fatal(1, "rlast wrong on id %0d", id);
    end
    read_beats_seen[client][id]++;
    if (last) begin
      read_beats_seen[client][id] = 0;
      void'(pending_reads[client][id].pop_front());
      open_transactions--;
      reads_done++;
    end
  endtask

  // write clients: address and data channels run independently
  logic [1:0] client_awvalid;
  logic [1:0] client_awready;
  request_t client_aw[2];
  logic [1:0] client_wvalid;
  logic [1:0] client_wready;
  logic [CTL_DATA_WIDTH-1:0] client_wdata[2];
  logic [CTL_DATA_WIDTH/8-1:0] client_wstrb[2];
  logic [1:0] client_wlast;
  logic [1:0] client_bvalid;
  logic [1:0] client_bready;
  axi_id_t client_bid[2];

  assign completion_write.awvalid = client_awvalid[CLIENT_COMPLETION];
  assign completion_write.awid = client_aw[CLIENT_COMPLETION].id;
  assign completion_write.awaddr = client_aw[CLIENT_COMPLETION].address;
  assign completion_write.awlen = client_aw[CLIENT_COMPLETION].length;
  assign completion_write.awsize = 3'd5;
  assign completion_write.awburst = AXI_BURST_INCR;
  assign completion_write.wvalid = client_wvalid[CLIENT_COMPLETION];
  assign completion_write.wdata = client_wdata[CLIENT_COMPLETION];
  assign completion_write.wstrb = client_wstrb[CLIENT_COMPLETION];
  assign completion_write.wlast = client_wlast[CLIENT_COMPLETION];
  assign completion_write.bready = client_bready[CLIENT_COMPLETION];
  assign output_write.awvalid = client_awvalid[CLIENT_OUTPUT];
  assign output_write.awid = client_aw[CLIENT_OUTPUT].id;
  assign output_write.awaddr = client_aw[CLIENT_OUTPUT].address;
  assign output_write.awlen = client_aw[CLIENT_OUTPUT].length;
  assign output_write.awsize = 3'd5;
  assign output_write.awburst = AXI_BURST_INCR;
  assign output_write.wvalid = client_wvalid[CLIENT_OUTPUT];
  assign output_write.wdata = client_wdata[CLIENT_OUTPUT];
  assign output_write.wstrb = client_wstrb[CLIENT_OUTPUT];
  assign output_write.wlast = client_wlast[CLIENT_OUTPUT];
  assign output_write.bready = client_bready[CLIENT_OUTPUT];
  assign client_awready = {output_write.awready, completion_write.awready};
  assign client_wready = {output_write.wready, completion_write.wready};
  assign client_bvalid = {output_write.bvalid, completion_write.bvalid};
  assign client_bid[CLIENT_COMPLETION] = completion_write.bid;
  assign client_bid[CLIENT_OUTPUT] = output_write.bid;

  always @(posedge clk) begin
    if (!rst_n) begin
      client_awvalid <= '0;
      client_wvalid <= '0;
      client_bready <= '0;
    end else begin
      for (int client = 0; client < 2; client++) begin
        if (client_awvalid[client] && client_awready[client]) begin
          forwarded_writes.push_back(pending_writes[client][0]);
          void'(pending_writes[client].pop_front());
          open_transactions++;
        end
        if (client_wvalid[client] && client_wready[client]) begin
          write_beat[client]++;
          if (client_wlast[client]) begin
            write_beat[client] = 0;
            void'(write_data_queue[client].pop_front());
          end
        end
        if (client_bvalid[client] && client_bready[client]) begin
          if (client_bid[client] != (client == CLIENT_COMPLETION ? CTL_ID_COMPLETION :
                                     CTL_ID_OUTPUT)) begin
            $fatal(1, "write response of id %0d routed to client %0d", client_bid[client], client);
          end
          open_transactions--;
          writes_done++;
        end

        if (traffic && pending_writes[client].size() < 4 &&
            $urandom_range(0, 99) < request_percent) begin
          request_t request;
          request = random_request(client == CLIENT_COMPLETION, 1'b1);
          pending_writes[client].push_back(request);
          write_data_queue[client].push_back(request);
        end

        if (!client_awvalid[client] || client_awready[client]) begin
          client_awvalid[client] <= 1'b0;
          if (pending_writes[client].size() != 0 && $urandom_range(0, 99) < 70) begin
            client_awvalid[client] <= 1'b1;
            client_aw[client] <= pending_writes[client][0];
          end
        end
        if (!client_wvalid[client] || client_wready[client]) begin
          client_wvalid[client] <= 1'b0;
          if (write_data_queue[client].size() != 0 && $urandom_range(0, 99) < 70) begin
            request_t request;
            request = write_data_queue[client][0];
            client_wvalid[client] <= 1'b1;
            client_wdata[client] <= pattern(64'(request.address) ^ 64'(client), write_beat[client]);
            client_wstrb[client] <= {8{4'(write_beat[client])}};
            client_wlast[client] <= write_beat[client] == int'(request.length);
          end
        end
        client_bready[client] <= $urandom_range(0, 99) < ready_percent;
      end
    end
  end

  // memory behind the manager
  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_read.arready <= 1'b0;
      ctl_read.rvalid <= 1'b0;
      ctl_write.awready <= 1'b0;
      ctl_write.wready <= 1'b0;
      ctl_write.bvalid <= 1'b0;
    end else begin
      // reads
      if (ctl_read.arvalid && ctl_read.arready) begin
        request_t expected;
        if (forwarded_reads.size() == 0) $fatal(1, "read address from nowhere");
        expected = forwarded_reads.pop_front();
        if (ctl_read.arid != expected.id || ctl_read.araddr != expected.address ||
            ctl_read.arlen != expected.length || ctl_read.arsize != 3'd5 ||
            ctl_read.arburst != AXI_BURST_INCR) begin
          $fatal(1, "read address %h forwarded out of grant order or changed", ctl_read.araddr);
        end
        memory_reads[ctl_read.arid].push_back('{
            id: ctl_read.arid,
            address: ctl_read.araddr,
            length: ctl_read.arlen,
            sent: 0,
            ready_cycle: 64'(cycle + longint'($urandom_range(1, latency_max)))
        });
      end
      ctl_read.arready <= $urandom_range(0, 99) < memory_ready_percent;

      if (!ctl_read.rvalid || ctl_read.rready) begin
        int ready_ids[$];
        if (ctl_read.rvalid) begin
          int done_id;
          done_id = int'(ctl_read.rid);
          memory_reads[done_id][0].sent++;
          if (ctl_read.rlast) void'(memory_reads[done_id].pop_front());
        end
        ctl_read.rvalid <= 1'b0;
        ready_ids.delete();
        for (int candidate = 0; candidate < 16; candidate++) begin
          if (memory_reads[candidate].size() != 0 &&
              longint'(memory_reads[candidate][0].ready_cycle) <= cycle) begin
            ready_ids.push_back(candidate);
          end
        end
        if (ready_ids.size() != 0 && $urandom_range(0, 99) < 80) begin
          int next_id;
          read_t read;
          next_id = ready_ids[$urandom_range(0, ready_ids.size()-1)];
          read = memory_reads[next_id][0];
          ctl_read.rvalid <= 1'b1;
          ctl_read.rid <= read.id;
          ctl_read.rdata <= pattern(64'(read.address), int'(read.sent));
          ctl_read.rresp <= AXI_RESP_OKAY;
          ctl_read.rlast <= read.sent == read.length;
        end
      end

      // write addresses and data, matched in order
      if (ctl_write.awvalid && ctl_write.awready) begin
        request_t expected;
        if (forwarded_writes.size() == 0) $fatal(1, "write address from nowhere");
        expected = forwarded_writes.pop_front();
        if (ctl_write.awid != expected.id || ctl_write.awaddr != expected.address ||
            ctl_write.awlen != expected.length) begin
          $fatal(1, "write address %h forwarded out of grant order or changed",
                 ctl_write.awaddr);
        end
        memory_bursts.push_back(expected);
      end
      ctl_write.awready <= $urandom_range(0, 99) < memory_ready_percent;

      if (ctl_write.wvalid && ctl_write.wready) begin
        memory_w_data.push_back(ctl_write.wdata);
        memory_w_strobe.push_back(ctl_write.wstrb);
        if (ctl_write.wlast) pending_data_bursts++;
      end
      ctl_write.wready <= $urandom_range(0, 99) < memory_ready_percent;

      // data may reach memory ahead of its address, so whole bursts are matched in order
      while (pending_data_bursts != 0 && memory_bursts.size() != 0) begin
        request_t burst;
        int client;
        burst = memory_bursts.pop_front();
        client = burst.id == CTL_ID_COMPLETION ? CLIENT_COMPLETION : CLIENT_OUTPUT;
        if (memory_w_data.size() < int'(burst.length) + 1) begin
          $fatal(1, "write burst %h has too few beats", burst.address);
        end
        for (int beat = 0; beat <= int'(burst.length); beat++) begin
          logic [CTL_DATA_WIDTH-1:0] data;
          logic [CTL_DATA_WIDTH/8-1:0] strobe;
          data = memory_w_data.pop_front();
          strobe = memory_w_strobe.pop_front();
          if (data != pattern(64'(burst.address) ^ 64'(client), beat) || strobe != {8{4'(beat)}}) begin
            $fatal(1, "write data of %h beat %0d not from its burst", burst.address, beat);
          end
        end
        pending_data_bursts--;
        memory_responses.push_back('{
            id: burst.id,
            ready_cycle: 64'(cycle + longint'($urandom_range(1, latency_max)))
        });
      end

      // responses
      if (ctl_write.bvalid && ctl_write.bready) void'(memory_responses.pop_front());
      if (!ctl_write.bvalid || ctl_write.bready) begin
        ctl_write.bvalid <= 1'b0;
        if (memory_responses.size() != 0 && longint'(memory_responses[0].ready_cycle) <= cycle &&
            $urandom_range(0, 99) < 80) begin
          ctl_write.bvalid <= 1'b1;
          ctl_write.bid <= memory_responses[0].id;
          ctl_write.bresp <= AXI_RESP_OKAY;
        end
      end
    end
  end

  // outstanding matches the bench's count of open transactions, once both have settled
  always @(negedge clk) begin
    if (rst_n && outstanding != (open_transactions != 0)) begin
      $fatal(1, "outstanding %0d with %0d open transactions", outstanding, open_transactions);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog");
  end

  task automatic drain();
    longint start;
    traffic = 1'b0;
    start = cycle;
    while (open_transactions != 0 || pending_writes[0].size() != 0 ||
           pending_writes[1].size() != 0 || write_data_queue[0].size() != 0 ||
           write_data_queue[1].size() != 0) begin
      @(posedge clk);
      if (cycle - start > 20_000) $fatal(1, "traffic did not drain");
    end
    repeat (10) @(posedge clk);
    if (outstanding) $fatal(1, "outstanding after drain");
  endtask

  task automatic run(string name, int requests, int ready, int memory_ready, int cycles);
    request_percent = requests;
    ready_percent = ready;
    memory_ready_percent = memory_ready;
    traffic = 1'b1;
    repeat (cycles) @(posedge clk);
    drain();
    $display("%s: %0d reads and %0d writes, read grants %0d and %0d", name, reads_done,
             writes_done, grants[0], grants[1]);
  endtask

  task automatic reset_in_traffic();
    int length;
    request_percent = 60;
    traffic = 1'b1;
    repeat ($urandom_range(100, 2000)) @(posedge clk);
    rst_n <= 1'b0;
    length = $urandom_range(1, 5);
    repeat (length) @(posedge clk);
    traffic = 1'b0;
    forwarded_reads.delete();
    forwarded_writes.delete();
    memory_bursts.delete();
    memory_responses.delete();
    memory_w_data.delete();
    memory_w_strobe.delete();
    pending_data_bursts = 0;
    for (int client = 0; client < 2; client++) begin
      pending_writes[client].delete();
      write_data_queue[client].delete();
      write_beat[client] = 0;
      for (int id = 0; id < 4; id++) begin
        pending_reads[client][id].delete();
        read_beats_seen[client][id] = 0;
      end
    end
    for (int id = 0; id < 16; id++) memory_reads[id].delete();
    open_transactions = 0;
    @(posedge clk);
    rst_n <= 1'b1;
    #1;
    array_read.arvalid = 1'b1;
    array_read.arid = CTL_ID_INDEX;
    array_read.araddr = 48'h0000_0000_1000;
    array_read.arlen = 8'd15;
    array_read.arsize = 3'd5;
    array_read.arburst = AXI_BURST_INCR;
    $display("reset for %0d cycles in traffic", length + 1);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // a request is offered in the first cycle after reset
    #1;
    descriptor_read.arvalid = 1'b1;
    descriptor_read.arid = CTL_ID_DESCRIPTOR;
    descriptor_read.araddr = 48'h1234_5678_9A00;
    descriptor_read.arlen = 8'd1;
    descriptor_read.arsize = 3'd5;
    descriptor_read.arburst = AXI_BURST_INCR;
    @(posedge clk);

    run("busy", 100, 100, 100, 3000);
    run("backpressure", 60, 50, 40, 5000);
    run("sparse", 10, 80, 90, 3000);
    reset_in_traffic();
    run("after reset", 60, 70, 70, 3000);

    $display("PASS");
    $finish;
  end

endmodule
