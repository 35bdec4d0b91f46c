module tb_fifo;

  localparam int TESTS = 5;
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk;
  logic [TESTS-1:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // the depths in use, a one-entry queue and an odd depth
  fifo_test #(
      .DEPTH(1),
      .WIDTH(8)
  ) u_depth1 (
      .clk (clk),
      .done(done[0])
  );

  fifo_test #(
      .DEPTH(2),
      .WIDTH(16)
  ) u_depth2 (
      .clk (clk),
      .done(done[1])
  );

  fifo_test #(
      .DEPTH(3),
      .WIDTH(8)
  ) u_depth3 (
      .clk (clk),
      .done(done[2])
  );

  fifo_test #(
      .DEPTH(4),
      .WIDTH(33)
  ) u_depth4 (
      .clk (clk),
      .done(done[3])
  );

  fifo_test #(
      .DEPTH(24),
      .WIDTH(12)
  ) u_depth24 (
      .clk (clk),
      .done(done[4])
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
