module mk_row_cache_data #(
    parameter int unsigned WAYS = mk_pkg::CACHE_WAYS,
    parameter int unsigned BANKS = mk_pkg::CACHE_TAG_BANKS,
    parameter int unsigned ROWS = mk_pkg::CACHE_SETS / mk_pkg::CACHE_TAG_BANKS,
    parameter int unsigned WIDTH = mk_pkg::ROW_DATA_WIDTH,
    parameter int unsigned PORTS = 2,
    localparam int unsigned WAY_WIDTH = $clog2(WAYS),
    localparam int unsigned BANK_WIDTH = $clog2(BANKS),
    localparam int unsigned ROW_WIDTH = ROWS > 1 ? $clog2(ROWS) : 1
) (
    input logic            clk,
    input logic [WAYS-1:0] way_clock_enable,

    // hit reads, at most one a bank
    input  logic [PORTS-1:0]                 read_valid,
    input  logic [PORTS-1:0][ WAY_WIDTH-1:0] read_way,
    input  logic [PORTS-1:0][BANK_WIDTH-1:0] read_bank,
    input  logic [PORTS-1:0][ ROW_WIDTH-1:0] read_row,
    output logic [PORTS-1:0][     WIDTH-1:0] read_data,

    // fill writes, at most one a bank and never on a way and bank read in the same cycle
    input logic [PORTS-1:0]                 write_valid,
    input logic [PORTS-1:0][ WAY_WIDTH-1:0] write_way,
    input logic [PORTS-1:0][BANK_WIDTH-1:0] write_bank,
    input logic [PORTS-1:0][ ROW_WIDTH-1:0] write_row,
    input logic [PORTS-1:0][     WIDTH-1:0] write_data
);

  // way clocks
  logic [WAYS-1:0] way_clk;

  for (genvar way = 0; way < WAYS; way++) begin : g_gate
    mk_clock_gate u_gate (
        .clk(clk),
        .enable(way_clock_enable[way]),
        .test_enable(1'b0),
        .gated_clk(way_clk[way])
    );
  end

  logic [BANKS-1:0][WIDTH-1:0] bank_data;
  logic [PORTS-1:0][BANK_WIDTH-1:0] read_bank_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_read;
    logic [WAY_WIDTH-1:0] bank_read_way;
    logic [ROW_WIDTH-1:0] bank_read_row;
    logic bank_write;
    logic [WAY_WIDTH-1:0] bank_write_way;
    logic [ROW_WIDTH-1:0] bank_write_row;
    logic [WIDTH-1:0] bank_write_data;
    logic [WAY_WIDTH-1:0] read_way_q;
    logic [WIDTH-1:0] way_data[WAYS];

    // bank ports
    always_comb begin
      bank_read = 1'b0;
      bank_read_way = '0;
      bank_read_row = '0;
      bank_write = 1'b0;
      bank_write_way = '0;
      bank_write_row = '0;
      bank_write_data = write_data[0];
      for (int port = 0; port < PORTS; port++) begin
        if (read_valid[port] && read_bank[port] == BANK_WIDTH'(bank)) begin
          bank_read = 1'b1;
          bank_read_way = read_way[port];
          bank_read_row = read_row[port];
        end
        if (write_valid[port] && write_bank[port] == BANK_WIDTH'(bank)) begin
          bank_write = 1'b1;
          bank_write_way = write_way[port];
          bank_write_row = write_row[port];
          bank_write_data = write_data[port];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (bank_read) read_way_q <= bank_read_way;
    end

    assign bank_data[bank] = way_data[read_way_q];

    // macros of each way
    for (genvar way = 0; way < WAYS; way++) begin : g_way
      logic way_read;
      logic way_write;

      assign way_read  = bank_read && bank_read_way == WAY_WIDTH'(way);
      assign way_write = bank_write && bank_write_way == WAY_WIDTH'(way);

      mk_ram_1rw #(
          .DEPTH(ROWS),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk(way_clk[way]),
          .enable(way_read || way_write),
          .write_enable(way_write),
          .address(way_write ? bank_write_row : bank_read_row),
          .write_data(bank_write_data),
          .read_data(way_data[way])
      );
    end
  end

  // lane outputs
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    always_ff @(posedge clk) begin
      if (read_valid[port]) read_bank_q[port] <= read_bank[port];
    end

    assign read_data[port] = bank_data[read_bank_q[port]];
  end

endmodule
