module ram_1r1w_test #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned MASK_WIDTH = WIDTH,
    parameter int unsigned CYCLES = 20000,
    localparam int unsigned ADDRESS_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned MASK_GROUP = WIDTH / MASK_WIDTH;

  logic                     read_enable;
  logic [ADDRESS_WIDTH-1:0] read_address;
  logic [        WIDTH-1:0] read_data;
  logic                     write_enable;
  logic [ADDRESS_WIDTH-1:0] write_address;
  logic [        WIDTH-1:0] write_data;
  logic [   MASK_WIDTH-1:0] write_mask;

  mk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MASK_WIDTH(MASK_WIDTH)
  ) u_ram (
      .clk(clk),
      .read_enable(read_enable),
      .read_address(read_address),
      .read_data(read_data),
      .write_enable(write_enable),
      .write_address(write_address),
      .write_data(write_data),
      .write_mask(write_mask)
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

  function automatic logic [MASK_WIDTH-1:0] random_mask();
    logic [MASK_WIDTH-1:0] mask = '0;
    case ($urandom_range(
        3
    ))
      0: return '1;
      1: return ~(MASK_WIDTH'(1) << $urandom_range(MASK_WIDTH - 1)) | MASK_WIDTH'(MASK_WIDTH == 1);
      2: return MASK_WIDTH'(1) << $urandom_range(MASK_WIDTH - 1);
      default: begin
        for (int i = 0; i < MASK_WIDTH; i += 32) mask = (mask << 32) | MASK_WIDTH'($urandom);
        return mask != '0 ? mask : '1;
      end
    endcase
  endfunction

  function automatic logic [ADDRESS_WIDTH-1:0] random_address();
    // a small hot set makes back-to-back reuse of one word common
    if ($urandom_range(1) == 0) return ADDRESS_WIDTH'($urandom_range(3));
    return ADDRESS_WIDTH'($urandom_range(DEPTH - 1));
  endfunction

  function automatic logic [WIDTH-1:0] merge(logic [WIDTH-1:0] old_word, logic [WIDTH-1:0] data,
                                             logic [MASK_WIDTH-1:0] mask);
    logic [WIDTH-1:0] word = old_word;
    for (int i = 0; i < WIDTH; i++) if (mask[i/MASK_GROUP]) word[i] = data[i];
    return word;
  endfunction

  task automatic check_read_data();
    if (expected_valid && read_data !== expected) begin
      $fatal(1, "%m: read data %h, expected %h", read_data, expected);
    end
  endtask

  task automatic check_banks();
`ifdef MK_ASAP7
    if ($countones(u_ram.bank_read) != 32'(read_enable)) begin
      $fatal(1, "%m: %0d banks read for read_enable %b", $countones(u_ram.bank_read), read_enable);
    end
    if ($countones(u_ram.bank_write) != 32'(write_enable)) begin
      $fatal(1, "%m: %0d banks written for write_enable %b", $countones(u_ram.bank_write),
             write_enable);
    end
`endif
  endtask

  task automatic step(logic do_read, logic [ADDRESS_WIDTH-1:0] address_r, logic do_write,
                      logic [ADDRESS_WIDTH-1:0] address_w, logic [WIDTH-1:0] data,
                      logic [MASK_WIDTH-1:0] mask);
    @(negedge clk);
    check_read_data();
    read_enable = do_read;
    read_address = address_r;
    write_enable = do_write;
    write_address = address_w;
    write_data = data;
    write_mask = mask;
    #1 check_banks();

    @(posedge clk);
    if (do_read) begin
      expected = shadow[address_r];
      expected_valid = 1'b1;
      reads++;
    end
    if (do_write) begin
      shadow[address_w] = merge(shadow[address_w], data, mask);
      writes++;
    end
  endtask

  initial begin : stimulus
    logic [ADDRESS_WIDTH-1:0] last_write;

    done = 1'b0;
    expected_valid = 1'b0;
    reads = 0;
    writes = 0;
    read_enable = 1'b0;
    write_enable = 1'b0;

    // fill
    for (int address = 0; address < DEPTH; address++) begin
      step(1'b0, '0, 1'b1, ADDRESS_WIDTH'(address), random_word(), '1);
    end

    // random traffic
    last_write = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      automatic logic do_read = $urandom_range(3) != 0;
      automatic logic do_write = $urandom_range(2) != 0;
      automatic
      logic [ADDRESS_WIDTH-1:0]
      address_r = $urandom_range(
          3
      ) == 0 ? last_write : random_address();
      automatic logic [ADDRESS_WIDTH-1:0] address_w = random_address();

      if (do_read && do_write && address_r == address_w) do_write = 1'b0;
      step(do_read, address_r, do_write, address_w, random_word(), random_mask());
      if (do_write) last_write = address_w;
    end

    @(negedge clk);
    check_read_data();
    read_enable  = 1'b0;
    write_enable = 1'b0;
    $display("%m: %0d reads, %0d writes", reads, writes);
    done = 1'b1;
  end

endmodule
