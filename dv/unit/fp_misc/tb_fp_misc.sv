module tb_fp_misc;
  import mk_fp_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int UNITS = 5;

  // one idle cycle in IDLE_ODDS carries junk operands that are not checked
  localparam int IDLE_ODDS = 8;

  typedef struct {
    longint due;
    logic [31:0] expected;
    string operands;
  } pending_t;

  typedef pending_t pending_queue_t[$];

  logic clk;
  longint cycle;
  string directory;
  int seed;
  int finished;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // devices under test
  logic [7:0] dequant_code;
  logic [31:0] dequant_scale;
  logic [31:0] dequant_bias;
  logic [31:0] dequant_result;
  logic [31:0] max_a;
  logic [31:0] max_b;
  logic [31:0] max_result;
  logic [15:0] widen_value;
  logic widen_is_bf16;
  logic [31:0] widen_result;
  logic [31:0] narrow_value;
  logic narrow_is_bf16;
  logic [15:0] narrow_result;
  logic [31:0] divide_dividend;
  logic [24:0] divide_divisor;
  logic [31:0] divide_result;

  mk_fp_dequant u_dequant (
      .clk(clk),
      .code(dequant_code),
      .scale(dequant_scale),
      .bias(dequant_bias),
      .result(dequant_result)
  );

  mk_fp_max u_max (
      .a(max_a),
      .b(max_b),
      .result(max_result)
  );

  mk_fp_widen u_widen (
      .value  (widen_value),
      .is_bf16(widen_is_bf16),
      .result (widen_result)
  );

  mk_fp_narrow u_narrow (
      .value  (narrow_value),
      .is_bf16(narrow_is_bf16),
      .result (narrow_result)
  );

  mk_fp_divide u_divide (
      .clk(clk),
      .dividend(divide_dividend),
      .divisor(divide_divisor),
      .result(divide_result)
  );

  // shared helpers
  function automatic int open_vectors(string name);
    int file;
    file = $fopen({directory, "/", name, ".hex"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/%s.hex", directory, name);
    return file;
  endfunction

  function automatic logic idle_cycle();
    return $urandom_range(IDLE_ODDS - 1) == 0;
  endfunction

  task automatic check_due(string unit, ref pending_queue_t queue, input logic [31:0] actual,
                           ref int checked);
    if (queue.size() != 0 && queue[0].due == cycle) begin
      pending_t head;
      head = queue.pop_front();
      if (actual !== head.expected) begin
        $fatal(1, "%s(%s) = %h, expected %h", unit, head.operands, actual, head.expected);
      end
      checked++;
    end
  endtask

  task automatic finish_unit(string unit, int checked);
    if (checked == 0) $fatal(1, "no %s vectors in %s", unit, directory);
    $display("%s: %0d vectors checked", unit, checked);
    finished++;
  endtask

  // dequantize
  initial begin : dequant_stream
    int file;
    int checked;
    logic done;
    logic [7:0] code;
    logic [31:0] scale;
    logic [31:0] bias;
    logic [31:0] expected;
    pending_queue_t queue;

    wait (directory.len() != 0);
    file = open_vectors("dequant");
    checked = 0;
    done = 1'b0;
    while (!done || queue.size() != 0) begin
      @(posedge clk);
      check_due("dequant", queue, dequant_result, checked);
      if (done || idle_cycle()) begin
        dequant_code  <= 8'($urandom);
        dequant_scale <= $urandom;
        dequant_bias  <= $urandom;
      end else if ($fscanf(file, "%h %h %h %h\n", code, scale, bias, expected) == 4) begin
        dequant_code  <= code;
        dequant_scale <= scale;
        dequant_bias  <= bias;
        queue.push_back('{cycle + longint'(DEQUANT_LATENCY) + 1, expected,
                        $sformatf("%h, %h, %h", code, scale, bias)});
      end else begin
        done = 1'b1;
      end
    end
    finish_unit("dequant", checked);
  end

  // maximum
  initial begin : max_stream
    int file;
    int checked;
    logic done;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] expected;
    pending_queue_t queue;

    wait (directory.len() != 0);
    file = open_vectors("max");
    checked = 0;
    done = 1'b0;
    while (!done || queue.size() != 0) begin
      @(posedge clk);
      check_due("max", queue, max_result, checked);
      if (done || idle_cycle()) begin
        max_a <= $urandom;
        max_b <= $urandom;
      end else if ($fscanf(file, "%h %h %h\n", a, b, expected) == 3) begin
        max_a <= a;
        max_b <= b;
        queue.push_back('{cycle + 1, expected, $sformatf("%h, %h", a, b)});
      end else begin
        done = 1'b1;
      end
    end
    finish_unit("max", checked);
  end

  // widen
  initial begin : widen_stream
    int file;
    int checked;
    logic done;
    logic [15:0] value;
    logic is_bf16;
    logic [31:0] expected;
    pending_queue_t queue;

    wait (directory.len() != 0);
    file = open_vectors("widen");
    checked = 0;
    done = 1'b0;
    while (!done || queue.size() != 0) begin
      @(posedge clk);
      check_due("widen", queue, widen_result, checked);
      if (done || idle_cycle()) begin
        widen_value   <= 16'($urandom);
        widen_is_bf16 <= 1'($urandom);
      end else if ($fscanf(file, "%h %h %h\n", value, is_bf16, expected) == 3) begin
        widen_value   <= value;
        widen_is_bf16 <= is_bf16;
        queue.push_back('{cycle + 1, expected, $sformatf("%h, bf16 %0d", value, is_bf16)});
      end else begin
        done = 1'b1;
      end
    end
    finish_unit("widen", checked);
  end

  // narrow
  initial begin : narrow_stream
    int file;
    int checked;
    logic done;
    logic [31:0] value;
    logic is_bf16;
    logic [15:0] expected;
    pending_queue_t queue;

    wait (directory.len() != 0);
    file = open_vectors("narrow");
    checked = 0;
    done = 1'b0;
    while (!done || queue.size() != 0) begin
      @(posedge clk);
      check_due("narrow", queue, {16'h0000, narrow_result}, checked);
      if (done || idle_cycle()) begin
        narrow_value   <= $urandom;
        narrow_is_bf16 <= 1'($urandom);
      end else if ($fscanf(file, "%h %h %h\n", value, is_bf16, expected) == 3) begin
        narrow_value   <= value;
        narrow_is_bf16 <= is_bf16;
        queue.push_back('{cycle + longint'(NARROW_LATENCY) + 1, {16'h0000, expected},
                        $sformatf("%h, bf16 %0d", value, is_bf16)});
      end else begin
        done = 1'b1;
      end
    end
    finish_unit("narrow", checked);
  end

  // divide
  initial begin : divide_stream
    int file;
    int checked;
    logic done;
    logic [31:0] dividend;
    logic [24:0] divisor;
    logic [31:0] expected;
    pending_queue_t queue;

    wait (directory.len() != 0);
    file = open_vectors("divide");
    checked = 0;
    done = 1'b0;
    while (!done || queue.size() != 0) begin
      @(posedge clk);
      check_due("divide", queue, divide_result, checked);
      if (done || idle_cycle()) begin
        divide_dividend <= $urandom;
        divide_divisor  <= 25'($urandom_range(1 << 24, 1));
      end else if ($fscanf(file, "%h %h %h\n", dividend, divisor, expected) == 3) begin
        divide_dividend <= dividend;
        divide_divisor  <= divisor;
        queue.push_back('{cycle + longint'(DIVIDE_LATENCY) + 1, expected,
                        $sformatf("%h, %0d", dividend, divisor)});
      end else begin
        done = 1'b1;
      end
    end
    finish_unit("divide", checked);
  end

  initial begin
    cycle = 0;
    finished = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "+vectors=DIR is required");
    wait (finished == UNITS);
    $display("fp_misc: seed %0d", seed);
    $display("PASS");
    $finish;
  end

endmodule
