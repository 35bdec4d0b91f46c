module tb_clock_gate;

  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 40000;

  logic clk;
  logic enable;
  logic test_enable;
  logic gated_clk;

  mk_clock_gate u_gate (
      .clk(clk),
      .enable(enable),
      .test_enable(test_enable),
      .gated_clk(gated_clk)
  );

  // a flop behind the gate must see the launching value of a flop on clk
  logic [31:0] count;
  logic [31:0] count_seen;
  int gated_edges;

  always_ff @(posedge clk) count <= count + 32'd1;

  always_ff @(posedge gated_clk) count_seen <= count;

  initial gated_edges = 0;

  always @(posedge gated_clk) gated_edges <= gated_edges + 1;

  // a second gate behind the first, as a lane group behind a unit clock
  logic chained_enable;
  logic chained_clk;
  logic [31:0] chained_seen;
  logic [31:0] chained_from_gated;
  logic [31:0] back_on_clk;
  int chained_edges;

  mk_clock_gate u_chained_gate (
      .clk(gated_clk),
      .enable(chained_enable),
      .test_enable(1'b0),
      .gated_clk(chained_clk)
  );

  always_ff @(posedge chained_clk) begin
    chained_seen <= count;
    chained_from_gated <= count_seen;
  end

  always_ff @(posedge clk) back_on_clk <= chained_seen;

  initial chained_edges = 0;

  always @(posedge chained_clk) chained_edges <= chained_edges + 1;

  // the clock rises at 10n + 5 and falls at 10n, and each loop pass starts at 10n + 1
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  task automatic expect_gated(logic level, string phase);
    if (gated_clk !== level) begin
      $fatal(1, "gated_clk %b in the %s phase at %0t, expected %b", gated_clk, phase, $time, level);
    end
  endtask

  initial begin
    int seed;
    int enabled_cycles;
    int chained_cycles;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    enable = 1'b0;
    test_enable = 1'b0;
    chained_enable = 1'b0;
    enabled_cycles = 0;
    chained_cycles = 0;
    #1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      automatic logic opened;
      automatic logic chained_opened;
      automatic logic [31:0] seen_before;
      automatic logic [31:0] chained_before;

      // low phase: the enable may change and is latched at the rising edge
      #1 expect_gated(1'b0, "low");
      if ($urandom_range(3) == 0) enable = !enable;
      if ($urandom_range(15) == 0) test_enable = !test_enable;
      if ($urandom_range(2) == 0) chained_enable = !chained_enable;
      #2 expect_gated(1'b0, "low");
      opened = enable || test_enable;
      chained_opened = opened && chained_enable;
      seen_before = count_seen;
      chained_before = chained_seen;
      if (opened) enabled_cycles++;
      if (chained_opened) chained_cycles++;

      // high phase: enable and test_enable toggle but must not reach the clock
      #3 expect_gated(opened, "high");
      if (chained_clk !== chained_opened) begin
        $fatal(1, "chained clock %b at %0t, expected %b", chained_clk, $time, chained_opened);
      end
      if ($urandom_range(1) == 0) enable = !enable;
      if ($urandom_range(1) == 0) chained_enable = !chained_enable;
      if ($urandom_range(7) == 0) test_enable = !test_enable;
      #1 expect_gated(opened, "high");
      if ($urandom_range(1) == 0) enable = !enable;
      #1 expect_gated(opened, "high");
      if (opened && count_seen !== count - 32'd1) begin
        $fatal(1, "gated flop saw %0d, expected %0d", count_seen, count - 32'd1);
      end

      // transfers into, out of and across the chained clock take exactly one edge
      if (chained_opened && chained_seen !== count - 32'd1) begin
        $fatal(1, "chained flop saw %0d from clk, expected %0d", chained_seen, count - 32'd1);
      end
      if (chained_opened && chained_from_gated !== seen_before) begin
        $fatal(1, "chained flop saw %0d from the gated clock, expected %0d", chained_from_gated,
               seen_before);
      end
      if (back_on_clk !== chained_before) begin
        $fatal(1, "clk flop saw %0d from the chained clock, expected %0d", back_on_clk,
               chained_before);
      end
      #2;
    end

    if (gated_edges != enabled_cycles) begin
      $fatal(1, "%0d gated edges for %0d enabled cycles", gated_edges, enabled_cycles);
    end
    if (chained_edges != chained_cycles) begin
      $fatal(1, "%0d chained edges for %0d enabled cycles", chained_edges, chained_cycles);
    end
    $display("%0d of %0d cycles enabled, %0d behind both gates", enabled_cycles, CYCLES,
             chained_cycles);
    $display("PASS");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no completion after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
