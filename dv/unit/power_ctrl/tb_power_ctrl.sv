module tb_power_ctrl;
  import mk_pkg::*;

  localparam int CYCLES = 40000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int IDLE_HOLD_CYCLES = 16;
  localparam int RESPONSE_CYCLES = 3;
  localparam int SETTLE_CYCLES = 3;

  typedef enum int {
    REQUEST_NONE,
    REQUEST_QUIET,
    REQUEST_BUSY
  } request_e;

  logic clk;
  logic rst_n;
  logic qreqn;
  logic request_next;
  logic qacceptn;
  logic qdeny;
  logic qactive;
  logic psel;
  logic [POWER_UNITS-1:0] unit_busy;
  logic [POWER_UNITS-1:0] unit_wake;
  logic jobs_active;
  logic axi_outstanding;
  logic doorbell_pending;
  logic clock_gating_enable;
  logic [POWER_UNITS-1:0] unit_enable;
  logic running;
  logic apb_hold;

  mk_power_ctrl u_power_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .qreqn(qreqn),
      .qacceptn(qacceptn),
      .qdeny(qdeny),
      .qactive(qactive),
      .psel(psel),
      .unit_busy(unit_busy),
      .unit_wake(unit_wake),
      .jobs_active(jobs_active),
      .axi_outstanding(axi_outstanding),
      .doorbell_pending(doorbell_pending),
      .clock_gating_enable(clock_gating_enable),
      .unit_enable(unit_enable),
      .running(running),
      .apb_hold(apb_hold)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // reference state
  logic [1:0] request_pipe;
  logic model_acceptn;
  logic model_deny;
  int idle_cycles[POWER_UNITS];
  int work_history;
  int busy_history;
  request_e request;
  int accepts;
  int denies;
  int gated_cycles;

  // the work that the quiescence rule names, and a busy unit, which may also hold the clock
  function automatic logic work();
    return jobs_active || axi_outstanding || doorbell_pending;
  endfunction

  function automatic logic any_work();
    return work() || unit_busy != '0;
  endfunction

  task automatic check_outputs();
    logic [POWER_UNITS-1:0] expected_enable;

    for (int unit = 0; unit < POWER_UNITS; unit++) begin
      expected_enable[unit] = !rst_n || !clock_gating_enable || unit_busy[unit]
          || unit_wake[unit] || idle_cycles[unit] < IDLE_HOLD_CYCLES;
    end
    if (unit_enable !== expected_enable) begin
      $fatal(1, "unit_enable %b, expected %b at %0t", unit_enable, expected_enable, $time);
    end
    if (!rst_n) return;

    if ({qacceptn, qdeny} !== {model_acceptn, model_deny}) begin
      $fatal(1, "qacceptn %b qdeny %b, expected %b %b at %0t", qacceptn, qdeny, model_acceptn,
             model_deny, $time);
    end
    if (running !== model_acceptn || apb_hold !== !model_acceptn) begin
      $fatal(1, "running %b apb_hold %b with qacceptn %b at %0t", running, apb_hold, model_acceptn,
             $time);
    end

    // qactive follows psel at once and work within a cycle
    if (psel && !qactive) $fatal(1, "qactive low with psel high at %0t", $time);
    if (work_history == 3 && !qactive) $fatal(1, "qactive low with work pending at %0t", $time);
    if (busy_history == 0 && !psel && !any_work() && qactive) begin
      $fatal(1, "qactive high with no work and psel low at %0t", $time);
    end
  endtask

  // the bench drives its inputs after the falling edge and the model follows at the rising edge
  task automatic update_model();
    for (int unit = 0; unit < POWER_UNITS; unit++) begin
      if (!rst_n || unit_busy[unit] || unit_wake[unit] || !model_acceptn) idle_cycles[unit] = 0;
      else if (idle_cycles[unit] < IDLE_HOLD_CYCLES) idle_cycles[unit]++;
      if (rst_n && model_acceptn && clock_gating_enable && !unit_enable[unit]) gated_cycles++;
    end
    work_history = rst_n ? ((work_history << 1) | 32'(work())) & 3 : 0;
    busy_history = rst_n ? ((busy_history << 1) | 32'(any_work())) & 3 : 0;
    if (!rst_n) begin
      request_pipe = '0;
      model_acceptn = 1'b0;
      model_deny = 1'b0;
      return;
    end

    // the request decides one edge after it leaves the synchronizer
    if (!model_acceptn && request_pipe[1]) begin
      model_acceptn = 1'b1;
    end else if (model_acceptn && !model_deny && !request_pipe[1]) begin
      if (request == REQUEST_QUIET) begin
        model_acceptn = 1'b0;
        accepts++;
      end else begin
        model_deny = 1'b1;
        denies++;
      end
    end else if (model_deny && request_pipe[1]) begin
      model_deny = 1'b0;
    end
    request_pipe = {request_pipe[0], qreqn};
  endtask

  task automatic drive_work(logic quiet, int kind);
    psel = !quiet && $urandom_range(7) == 0;
    jobs_active = !quiet && $urandom_range(3) == 0;
    axi_outstanding = !quiet && $urandom_range(3) == 0;
    doorbell_pending = !quiet && $urandom_range(7) == 0;
    for (int unit = 0; unit < POWER_UNITS; unit++) begin
      unit_busy[unit] = !quiet && $urandom_range(5) == 0;
      unit_wake[unit] = !quiet && $urandom_range(9) == 0;
    end

    // a busy request holds one reason to deny
    case (kind)
      1: psel = 1'b1;
      2: jobs_active = 1'b1;
      3: axi_outstanding = 1'b1;
      4: doorbell_pending = 1'b1;
      default: ;
    endcase
  endtask

  task automatic cycle(logic reset, logic quiet, int kind);
    @(negedge clk);
    rst_n = !reset;
    if (reset) request_next = 1'b0;
    qreqn = request_next;
    drive_work(quiet, kind);
    #1 check_outputs();
    @(posedge clk);
    update_model();
  endtask

  // a request from the controller outside, answered before the next one
  task automatic quiescence_request(request_e kind);
    int reason = kind == REQUEST_BUSY ? $urandom_range(4, 1) : 0;

    for (int i = 0; i < SETTLE_CYCLES; i++) cycle(1'b0, kind == REQUEST_QUIET, reason);
    request = kind;
    request_next = 1'b0;
    for (int i = 0; i < RESPONSE_CYCLES; i++) cycle(1'b0, kind == REQUEST_QUIET, reason);
    if (model_acceptn == (kind == REQUEST_QUIET) || model_deny != (kind == REQUEST_BUSY)) begin
      $fatal(1, "no answer to a %s request at %0t", kind.name(), $time);
    end
    request = REQUEST_NONE;

    // stopped or denied for a while, with activity and APB accesses
    repeat ($urandom_range(40)) cycle(1'b0, $urandom_range(1) == 0, 0);
    request_next = 1'b1;
  endtask

  initial begin
    int seed;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    qreqn = 1'b0;
    request_next = 1'b0;
    request = REQUEST_NONE;
    clock_gating_enable = 1'b1;
    drive_work(1'b1, 0);
    repeat (3) cycle(1'b1, 1'b1, 0);

    // leave reset stopped, then run
    repeat (8) cycle(1'b0, 1'b0, 0);
    if (qacceptn !== 1'b0) $fatal(1, "qacceptn high before qreqn rose");
    request_next = 1'b1;

    for (int i = 0; i < CYCLES; i++) begin
      automatic int choice = $urandom_range(999);

      if (choice < 2) begin
        // reset in mid-traffic, qreqn low while it lasts
        repeat ($urandom_range(3, 1)) cycle(1'b1, 1'b0, 0);
        cycle(1'b0, 1'b0, 0);
        request_next = 1'b1;
      end else if (choice < 12) begin
        quiescence_request($urandom_range(1) == 1 ? REQUEST_QUIET : REQUEST_BUSY);
      end else if (choice < 14) begin
        clock_gating_enable = !clock_gating_enable;
        cycle(1'b0, 1'b0, 0);
      end else begin
        // bursts of activity and idle stretches longer than the hold
        automatic logic quiet = (i / 50) % 2 == 0 && $urandom_range(15) != 0;
        cycle(1'b0, quiet, 0);
      end
    end

    if (accepts == 0 || denies == 0 || gated_cycles == 0) begin
      $fatal(1, "%0d accepts, %0d denies, %0d gated unit cycles", accepts, denies, gated_cycles);
    end
    $display("%0d accepts, %0d denies, %0d gated unit cycles", accepts, denies, gated_cycles);
    $display("PASS");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no completion after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
