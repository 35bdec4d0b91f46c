module fifo_test #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    output logic done
);

  logic             rst_n;
  logic             push;
  logic [WIDTH-1:0] push_data;
  logic             pop;
  logic             pop_valid;
  logic [WIDTH-1:0] pop_data;
  logic             full;

  mk_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data(push_data),
      .pop(pop),
      .pop_valid(pop_valid),
      .pop_data(pop_data),
      .full(full)
  );

  logic [WIDTH-1:0] model[$];
  int pushes;
  int pops;
  int full_cycles;
  int wraps;

  task automatic check_outputs();
    if (pop_valid !== (model.size() != 0)) begin
      $fatal(1, "%m: pop_valid %b with %0d entries", pop_valid, model.size());
    end
    if (full !== (model.size() == DEPTH)) begin
      $fatal(1, "%m: full %b with %0d entries", full, model.size());
    end
    if (model.size() != 0 && pop_data !== model[0]) begin
      $fatal(1, "%m: pop_data %h, expected %h", pop_data, model[0]);
    end
  endtask

  // fill and empty phases, so that the queue runs full and empty and its pointers wrap
  task automatic step(logic reset, int push_percent, int pop_percent);
    @(negedge clk);
    if (rst_n) check_outputs();
    rst_n = !reset;
    pop = !reset && model.size() != 0 && $urandom_range(99) < pop_percent;
    push = !reset && (model.size() < DEPTH || pop) && $urandom_range(99) < push_percent;
    push_data = WIDTH'($urandom);

    @(posedge clk);
    if (reset) begin
      model.delete();
    end else begin
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(push_data);
        pushes++;
      end
      if (model.size() == DEPTH) full_cycles++;
    end
  endtask

  initial begin
    done = 1'b0;
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    repeat (2) step(1'b1, 0, 0);

    for (int i = 0; i < CYCLES; i++) begin
      automatic int   phase = (i / 64) % 4;
      automatic logic reset = $urandom_range(999) == 0;

      case (phase)
        0: step(reset, 90, 20);
        1: step(reset, 20, 90);
        2: step(reset, 100, 100);
        default: step(reset, 50, 50);
      endcase

      // a transfer in the first cycle after a reset
      if (reset) step(1'b0, 100, 100);
    end
    @(negedge clk);
    check_outputs();

    wraps = pushes / DEPTH;
    if (full_cycles == 0 || wraps < 10) begin
      $fatal(1, "%m: %0d full cycles and %0d pointer wraps", full_cycles, wraps);
    end
    $display("%m: %0d pushes, %0d pops, %0d full cycles", pushes, pops, full_cycles);
    done = 1'b1;
  end

endmodule
