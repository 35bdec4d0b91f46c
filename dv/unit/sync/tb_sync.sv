module tb_sync;

  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int WIDTH = 4;
  localparam logic [WIDTH-1:0] RESET_VALUE = 4'b1010;

  logic clk;
  logic rst_n;
  logic single_in;
  logic single_out;
  logic [WIDTH-1:0] bus_in;
  logic [WIDTH-1:0] bus_out;

  mk_sync_2ff u_single (
      .clk(clk),
      .rst_n(rst_n),
      .async_in(single_in),
      .sync_out(single_out)
  );

  mk_sync_2ff #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_bus (
      .clk(clk),
      .rst_n(rst_n),
      .async_in(bus_in),
      .sync_out(bus_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // inputs sampled at the last two rising edges, or the reset value after reset
  logic [WIDTH:0] sampled  [2];
  logic [WIDTH:0] expected;

  task automatic check_outputs();
    if ({single_out, bus_out} !== expected) begin
      $fatal(1, "outputs %b, expected %b at %0t", {single_out, bus_out}, expected, $time);
    end
  endtask

  // inputs change at a random time away from the edges
  task automatic cycle(logic reset, logic [WIDTH:0] value);
    repeat ($urandom_range(3) + 1) #1;
    rst_n = !reset;
    {single_in, bus_in} = value;
    @(posedge clk);
    if (reset) begin
      sampled[0] = {1'b0, RESET_VALUE};
      sampled[1] = {1'b0, RESET_VALUE};
    end else begin
      sampled[1] = sampled[0];
      sampled[0] = value;
    end
    expected = sampled[1];
    #1 check_outputs();
    @(negedge clk);
    check_outputs();
  endtask

  initial begin
    int seed;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    single_in = 1'b1;
    bus_in = '0;
    @(negedge clk);

    // reset holds the reset value whatever the input does
    for (int i = 0; i < 4; i++) cycle(1'b1, (WIDTH + 1)'($urandom));

    for (int i = 0; i < CYCLES; i++) begin
      automatic logic reset = $urandom_range(499) == 0;

      cycle(reset, (WIDTH + 1)'($urandom));

      // a reset pulse of one cycle, then an input change in the first cycle after it
      if (reset) cycle(1'b0, (WIDTH + 1)'($urandom));
    end

    $display("PASS");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no completion after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
