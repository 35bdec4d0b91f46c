module ram_1rw_test #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned CYCLES = 20000,
    localparam int unsigned ADDRESS_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output logic done
);

  logic                     enable;
  logic                     write_enable;
  logic [ADDRESS_WIDTH-1:0] address;
  logic [        WIDTH-1:0] write_data;
  logic [        WIDTH-1:0] read_data;

  mk_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .enable(enable),
      .write_enable(write_enable),
      .address(address),
      .write_data(write_data),
      .read_data(read_data)
  );

  logic [WIDTH-1:0] shadow[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expected_valid;
  int reads;
  int writes;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  function automatic logic [ADDRESS_WIDTH-1:0] random_address();
    if ($urandom_range(1) == 0) return ADDRESS_WIDTH'($urandom_range(3));
    return ADDRESS_WIDTH'($urandom_range(DEPTH - 1));
  endfunction

  task automatic check_read_data();
    if (expected_valid && read_data !== expected) begin
      $fatal(1, "%m: read data %h, expected %h", read_data, expected);
    end
  endtask

  task automatic check_banks();
`ifdef MK_ASAP7
    if ($countones(u_ram.bank_enable) != 32'(enable)) begin
      $fatal(1, "%m: %0d banks enabled for enable %b", $countones(u_ram.bank_enable), enable);
    end
`endif
  endtask

  task automatic step(logic do_enable, logic do_write, logic [ADDRESS_WIDTH-1:0] where,
                      logic [WIDTH-1:0] data);
    @(negedge clk);
    check_read_data();
    enable = do_enable;
    write_enable = do_write;
    address = where;
    write_data = data;
    #1 check_banks();

    @(posedge clk);
    if (do_enable && do_write) begin
      shadow[where] = data;
      writes++;
    end else if (do_enable) begin
      expected = shadow[where];
      expected_valid = 1'b1;
      reads++;
    end
  endtask

  initial begin : stimulus
    logic [ADDRESS_WIDTH-1:0] last_write;

    done = 1'b0;
    expected_valid = 1'b0;
    reads = 0;
    writes = 0;
    enable = 1'b0;
    write_enable = 1'b0;

    // fill
    for (int where = 0; where < DEPTH; where++) begin
      step(1'b1, 1'b1, ADDRESS_WIDTH'(where), random_word());
    end

    // random traffic, with write_enable also toggling while idle
    last_write = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      automatic logic do_enable = $urandom_range(3) != 0;
      automatic logic do_write = $urandom_range(1) != 0;
      automatic
      logic [ADDRESS_WIDTH-1:0]
      where = $urandom_range(
          2
      ) == 0 ? last_write : random_address();

      step(do_enable, do_write, where, random_word());
      if (do_enable && do_write) last_write = where;
    end

    @(negedge clk);
    check_read_data();
    enable = 1'b0;
    $display("%m: %0d reads, %0d writes", reads, writes);
    done = 1'b1;
  end

endmodule
