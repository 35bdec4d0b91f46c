module tb_fp_fma;
  import mk_fp_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2_000_000;

  // one idle cycle in IDLE_ODDS carries junk operands that are not checked
  localparam int IDLE_ODDS = 8;

  typedef struct {
    longint due;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] expected;
  } pending_t;

  logic clk;
  logic [31:0] a;
  logic [31:0] b;
  logic [31:0] c;
  logic [31:0] result;
  longint cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mk_fp_fma u_dut (
      .clk(clk),
      .a(a),
      .b(b),
      .c(c),
      .result(result)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  initial begin
    string directory;
    int seed;
    int file;
    int fields;
    int checked;
    logic [31:0] next_a;
    logic [31:0] next_b;
    logic [31:0] next_c;
    logic [31:0] next_expected;
    logic input_done;
    pending_t in_flight[$];

    cycle = 0;
    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "+vectors=DIR is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    file = $fopen({directory, "/fma.hex"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/fma.hex", directory);

    checked = 0;
    input_done = 1'b0;
    while (!input_done || in_flight.size() != 0) begin
      @(posedge clk);

      // check
      if (in_flight.size() != 0 && in_flight[0].due == cycle) begin
        pending_t head;
        head = in_flight.pop_front();
        if (result !== head.expected) begin
          $fatal(1, "fma(%h, %h, %h) = %h, expected %h", head.a, head.b, head.c, result,
                 head.expected);
        end
        checked++;
      end

      // drive
      if (input_done || $urandom_range(IDLE_ODDS - 1) == 0) begin
        a <= $urandom;
        b <= $urandom;
        c <= $urandom;
      end else begin
        fields = $fscanf(file, "%h %h %h %h\n", next_a, next_b, next_c, next_expected);
        if (fields == 4) begin
          a <= next_a;
          b <= next_b;
          c <= next_c;
          in_flight.push_back('{cycle + longint'(FMA_LATENCY) + 1, next_a, next_b, next_c,
                              next_expected});
        end else begin
          input_done = 1'b1;
        end
      end
    end

    $fclose(file);
    if (checked == 0) $fatal(1, "no vectors in %s/fma.hex", directory);
    $display("fp_fma: %0d vectors checked, seed %0d", checked, seed);
    $display("PASS");
    $finish;
  end

endmodule
