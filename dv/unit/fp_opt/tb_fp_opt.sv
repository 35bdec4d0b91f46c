module tb_fp_opt;
  import mk_pkg::*;
  import mk_fp_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int UNITS = 5;
  localparam int TAG_WIDTH = 12;

  // one idle cycle in IDLE_ODDS carries junk operands that are not checked
  localparam int IDLE_ODDS = 8;

  // the fold tree is offered back to back in stretches of this many folds, then at random
  localparam int FOLD_STRETCH = 400;

  // reset in mid-traffic after this many folds, for RESET_CYCLES cycles
  localparam int RESET_FOLD = 3000;
  localparam int RESET_CYCLES = 3;

  typedef struct {
    longint due;
    logic [31:0] expected;
    logic [TAG_WIDTH-1:0] tag;
    string operands;
  } pending_t;

  typedef pending_t pending_queue_t[$];

  logic clk;
  logic rst_n;
  longint cycle;
  string directory;
  int seed;
  int finished;
  int folds_accepted;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // devices under test
  logic [31:0] add_a;
  logic [31:0] add_b;
  logic [31:0] add_sum;
  logic [31:0] sqrt_operand;
  logic [31:0] sqrt_result;
  logic [31:0] quotient_dividend;
  logic [31:0] quotient_divisor;
  logic [31:0] quotient_result;

  logic fold_valid;
  logic fold_ready;
  lane_data_t fold_sums;
  group_mask_t fold_groups;
  logic [TAG_WIDTH-1:0] fold_tag;
  logic fold_result_valid;
  logic [31:0] fold_result;
  logic [TAG_WIDTH-1:0] fold_result_tag;

  logic scalar_valid;
  logic [31:0] scalar_s;
  logic [31:0] scalar_momentum;
  dim_t scalar_dim;
  logic [31:0] scalar_lr;
  logic [31:0] scalar_eps;
  logic [TAG_WIDTH-1:0] scalar_tag;
  logic scalar_result_valid;
  logic [31:0] scalar_momentum_next;
  logic [31:0] scalar_step;
  logic [TAG_WIDTH-1:0] scalar_result_tag;

  mk_fp_add u_add (
      .clk(clk),
      .a  (add_a),
      .b  (add_b),
      .sum(add_sum)
  );

  mk_fp_sqrt u_sqrt (
      .clk(clk),
      .operand(sqrt_operand),
      .result(sqrt_result)
  );

  mk_fp_quotient u_quotient (
      .clk(clk),
      .dividend(quotient_dividend),
      .divisor(quotient_divisor),
      .result(quotient_result)
  );

  mk_opt_fold #(
      .TAG_WIDTH(TAG_WIDTH)
  ) u_fold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(fold_valid),
      .ready(fold_ready),
      .sums(fold_sums),
      .groups(fold_groups),
      .tag(fold_tag),
      .result_valid(fold_result_valid),
      .result(fold_result),
      .result_tag(fold_result_tag)
  );

  mk_opt_scalar #(
      .TAG_WIDTH(TAG_WIDTH)
  ) u_scalar (
      .clk(clk),
      .rst_n(rst_n),
      .valid(scalar_valid),
      .s(scalar_s),
      .momentum(scalar_momentum),
      .dim(scalar_dim),
      .lr(scalar_lr),
      .eps(scalar_eps),
      .tag(scalar_tag),
      .result_valid(scalar_result_valid),
      .momentum_next(scalar_momentum_next),
      .step(scalar_step),
      .result_tag(scalar_result_tag)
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

  // adder
  initial begin : add_stream
    int file;
    int checked;
    logic done;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] expected;
    pending_queue_t queue;

    wait (directory.len() != 0);
    file = open_vectors("add");
    checked = 0;
    done = 1'b0;
    while (!done || queue.size() != 0) begin
      @(posedge clk);
      check_due("add", queue, add_sum, checked);
      if (done || idle_cycle()) begin
        add_a <= $urandom;
        add_b <= $urandom;
      end else if ($fscanf(file, "%h %h %h\n", a, b, expected) == 3) begin
        add_a <= a;
        add_b <= b;
        queue.push_back('{cycle + longint'(ADD_LATENCY) + 1, expected, '0, $sformatf("%h, %h", a, b)
                        });
      end else begin
        done = 1'b1;
      end
    end
    finish_unit("add", checked);
  end

  // square root
  initial begin : sqrt_stream
    int file;
    int checked;
    logic done;
    logic [31:0] operand;
    logic [31:0] expected;
    pending_queue_t queue;

    wait (directory.len() != 0);
    file = open_vectors("sqrt");
    checked = 0;
    done = 1'b0;
    while (!done || queue.size() != 0) begin
      @(posedge clk);
      check_due("sqrt", queue, sqrt_result, checked);
      if (done || idle_cycle()) begin
        sqrt_operand <= $urandom;
      end else if ($fscanf(file, "%h %h\n", operand, expected) == 2) begin
        sqrt_operand <= operand;
        queue.push_back('{cycle + longint'(SQRT_LATENCY) + 1, expected, '0, $sformatf("%h", operand)
                        });
      end else begin
        done = 1'b1;
      end
    end
    finish_unit("sqrt", checked);
  end

  // divider
  initial begin : quotient_stream
    int file;
    int checked;
    logic done;
    logic [31:0] dividend;
    logic [31:0] divisor;
    logic [31:0] expected;
    pending_queue_t queue;

    wait (directory.len() != 0);
    file = open_vectors("quotient");
    checked = 0;
    done = 1'b0;
    while (!done || queue.size() != 0) begin
      @(posedge clk);
      check_due("quotient", queue, quotient_result, checked);
      if (done || idle_cycle()) begin
        quotient_dividend <= $urandom;
        quotient_divisor  <= $urandom;
      end else if ($fscanf(file, "%h %h %h\n", dividend, divisor, expected) == 3) begin
        quotient_dividend <= dividend;
        quotient_divisor  <= divisor;
        queue.push_back('{cycle + longint'(QUOTIENT_LATENCY) + 1, expected, '0,
                        $sformatf("%h, %h", dividend, divisor)});
      end else begin
        done = 1'b1;
      end
    end
    finish_unit("quotient", checked);
  end

  // fold tree
  function automatic int fold_interval(logic [LANE_GROUPS-1:1] upper);
    if (upper[LANE_GROUPS-1:4] != '0) return 8;
    if (upper[3:2] != '0) return 4;
    if (upper[1]) return 2;
    return 1;
  endfunction

  initial begin : fold_stream
    int file;
    int checked;
    int accepted;
    logic done;
    logic loaded;
    logic [7:0] groups;
    logic [31:0] expected;
    logic [31:0] lane;
    lane_data_t sums;
    longint last_accept;
    int last_interval;
    logic offered_since;
    pending_queue_t queue;

    fold_valid = 1'b0;
    wait (directory.len() != 0);
    wait (rst_n === 1'b1);
    file = open_vectors("fold");
    checked = 0;
    accepted = 0;
    done = 1'b0;
    loaded = 1'b0;
    last_accept = 0;
    last_interval = 0;
    offered_since = 1'b0;
    while (!done || queue.size() != 0) begin
      @(posedge clk);

      // a reset drops every fold in flight, and the one offered stays offered
      if (!rst_n) begin
        if (fold_ready) $fatal(1, "fold: ready in reset");
        queue.delete();
        offered_since = 1'b0;
        continue;
      end

      // results, exactly FOLD_LATENCY cycles after the handshake
      if (fold_result_valid) begin
        if (queue.size() == 0 || queue[0].due != cycle) begin
          $fatal(1, "fold: result %h tag %h with none due", fold_result, fold_result_tag);
        end
        if (fold_result_tag !== queue[0].tag) begin
          $fatal(1, "fold: tag %h, expected %h", fold_result_tag, queue[0].tag);
        end
      end
      if (queue.size() != 0 && queue[0].due == cycle && !fold_result_valid) begin
        $fatal(1, "fold: no result for %s", queue[0].operands);
      end
      check_due("fold", queue, fold_result, checked);

      // handshake, with the rate check while the offer was never withdrawn
      if (fold_valid && fold_ready) begin
        if (offered_since && accepted != 0 && cycle - last_accept > longint'(last_interval)) begin
          $fatal(1, "fold: %0d cycles between folds, at most %0d expected", cycle - last_accept,
                 last_interval);
        end
        queue.push_back('{cycle + longint'(FOLD_LATENCY), expected, TAG_WIDTH'(accepted),
                        $sformatf("groups %h, fold %0d", fold_groups, accepted)});
        last_accept   = cycle;
        last_interval = fold_interval(fold_groups[LANE_GROUPS-1:1]);
        offered_since = 1'b1;
        accepted++;
        folds_accepted = accepted;
        loaded = 1'b0;
      end

      // offer the next fold, back to back in stretches, idle cycles between at random
      if (!loaded && !done) begin
        if ((accepted / FOLD_STRETCH) % 2 == 1 && idle_cycle()) begin
          fold_valid <= 1'b0;
          offered_since = 1'b0;
        end else if ($fscanf(file, "%h %h", groups, expected) == 2) begin
          for (int index = 0; index < LANES; index++) begin
            void'($fscanf(file, "%h", lane));
            sums[index] = lane;
          end
          fold_valid <= 1'b1;
          fold_sums <= sums;
          fold_groups <= groups;
          fold_tag <= TAG_WIDTH'(accepted);
          loaded = 1'b1;
        end else begin
          fold_valid <= 1'b0;
          done = 1'b1;
        end
      end
    end
    finish_unit("fold", checked);
  end

  // scalar path
  initial begin : scalar_stream
    int file;
    int checked;
    int following_checked;
    int issued;
    logic done;
    logic [31:0] s;
    logic [31:0] momentum;
    logic [10:0] dim;
    logic [31:0] lr;
    logic [31:0] eps;
    logic [31:0] following;
    logic [31:0] step;
    pending_queue_t following_queue;
    pending_queue_t step_queue;

    scalar_valid = 1'b0;
    wait (directory.len() != 0);
    wait (rst_n === 1'b1);
    file = open_vectors("scalar");
    checked = 0;
    following_checked = 0;
    issued = 0;
    done = 1'b0;
    while (!done || step_queue.size() != 0) begin
      @(posedge clk);

      // a reset drops every run in flight, and outputs in reset are not looked at
      if (!rst_n) begin
        following_queue.delete();
        step_queue.delete();
      end else if (scalar_result_valid) begin
        if (step_queue.size() == 0 || step_queue[0].due != cycle) begin
          $fatal(1, "scalar: result with none due");
        end
        if (scalar_result_tag !== step_queue[0].tag) begin
          $fatal(1, "scalar: tag %h, expected %h", scalar_result_tag, step_queue[0].tag);
        end
      end else if (step_queue.size() != 0 && step_queue[0].due == cycle) begin
        $fatal(1, "scalar: no result for %s", step_queue[0].operands);
      end
      check_due("scalar m'", following_queue, scalar_momentum_next, following_checked);
      check_due("scalar k", step_queue, scalar_step, checked);
      scalar_valid <= 1'b0;
      scalar_s <= $urandom;
      scalar_momentum <= $urandom;
      scalar_dim <= dim_t'($urandom_range(MAX_DIM, MIN_DIM));
      scalar_lr <= $urandom;
      scalar_eps <= $urandom;
      scalar_tag <= TAG_WIDTH'($urandom);
      if (!done && !idle_cycle()) begin
        if ($fscanf(
                file, "%h %h %h %h %h %h %h\n", s, momentum, dim, lr, eps, following, step
            ) == 7) begin
          string operands;
          operands = $sformatf("s %h, m %h, D %0d, lr %h, eps %h", s, momentum, dim, lr, eps);
          scalar_valid <= 1'b1;
          scalar_s <= s;
          scalar_momentum <= momentum;
          scalar_dim <= dim;
          scalar_lr <= lr;
          scalar_eps <= eps;
          scalar_tag <= TAG_WIDTH'(issued);
          following_queue.push_back('{cycle + longint'(SCALAR_LATENCY) + 1, following,
                                    TAG_WIDTH'(issued), operands});
          step_queue.push_back('{cycle + longint'(SCALAR_LATENCY) + 1, step, TAG_WIDTH'(issued),
                               operands});
          issued++;
        end else begin
          done = 1'b1;
        end
      end
    end
    if (following_checked != checked)
      $fatal(1, "scalar: %0d m' and %0d k checked", following_checked, checked);
    finish_unit("scalar", checked);
  end

  // reset, then the streams start
  initial begin
    cycle = 0;
    finished = 0;
    folds_accepted = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "+vectors=DIR is required");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // reset in mid-traffic, with folds and scalar runs in flight
    wait (folds_accepted == RESET_FOLD);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    wait (finished == UNITS);
    $display("fp_opt: seed %0d", seed);
    $display("PASS");
    $finish;
  end

endmodule
