module tb_ram;

  localparam int TESTS = 9;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk;
  logic [TESTS-1:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // beat buffer, accumulator, tags and odd shapes
  ram_1r1w_test #(
      .DEPTH(512),
      .WIDTH(512)
  ) u_beat_buffer (
      .clk (clk),
      .done(done[0])
  );

  ram_1r1w_test #(
      .DEPTH(128),
      .WIDTH(2048),
      .MASK_WIDTH(64)
  ) u_accumulator (
      .clk (clk),
      .done(done[1])
  );

  ram_1r1w_test #(
      .DEPTH(64),
      .WIDTH(160),
      .MASK_WIDTH(8)
  ) u_tags (
      .clk (clk),
      .done(done[2])
  );

  ram_1r1w_test #(
      .DEPTH(40),
      .WIDTH(50),
      .MASK_WIDTH(5)
  ) u_odd_1r1w (
      .clk (clk),
      .done(done[3])
  );

  ram_1r1w_test #(
      .DEPTH(200),
      .WIDTH(12)
  ) u_narrow_1r1w (
      .clk (clk),
      .done(done[4])
  );

  ram_1rw_test #(
      .DEPTH(256),
      .WIDTH(512)
  ) u_cache_data (
      .clk (clk),
      .done(done[5])
  );

  ram_1rw_test #(
      .DEPTH(1024),
      .WIDTH(128)
  ) u_descriptors (
      .clk (clk),
      .done(done[6])
  );

  ram_1rw_test #(
      .DEPTH(100),
      .WIDTH(30)
  ) u_odd_1rw (
      .clk (clk),
      .done(done[7])
  );

  ram_1rw_test #(
      .DEPTH(3000),
      .WIDTH(36)
  ) u_deep_1rw (
      .clk (clk),
      .done(done[8])
  );

  initial begin
    int seed;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    wait (&done);
    $display("PASS");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no completion after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
