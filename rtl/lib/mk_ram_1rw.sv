module mk_ram_1rw #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDRESS_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

`ifdef MK_ASAP7

  // macro choice
  localparam int TILES = 15;
  localparam int unsigned TILE_DEPTHS[TILES] = '{
      256,
      256,
      64,
      256,
      128,
      256,
      256,
      2048,
      512,
      32,
      64,
      64,
      64,
      64,
      64
  };
  localparam int unsigned TILE_WIDTHS[TILES] = '{
      256,
      128,
      256,
      64,
      64,
      34,
      32,
      39,
      8,
      46,
      28,
      25,
      22,
      21,
      20
  };
  localparam longint unsigned TILE_AREAS[TILES] = '{
      2751883,
      1375941,
      1517411,
      687971,
      343985,
      365484,
      343985,
      3353857,
      171993,
      61810,
      75247,
      67185,
      59122,
      56435,
      53748
  };

  // areas in 0.001 um2, with a fixed charge per macro so that ties go to fewer, larger macros
  localparam longint unsigned MACRO_OVERHEAD = 50000;

  function automatic int cheapest_tile();
    longint unsigned best_cost = 0;
    int best = 0;
    for (int tile = 0; tile < TILES; tile++) begin
      int unsigned banks = (DEPTH + TILE_DEPTHS[tile] - 1) / TILE_DEPTHS[tile];
      int unsigned columns = (WIDTH + TILE_WIDTHS[tile] - 1) / TILE_WIDTHS[tile];
      longint unsigned cost = longint'(banks * columns) * (TILE_AREAS[tile] + MACRO_OVERHEAD);
      if (tile == 0 || cost < best_cost) begin
        best_cost = cost;
        best = tile;
      end
    end
    return best;
  endfunction

  localparam int TILE = cheapest_tile();
  localparam int unsigned TILE_DEPTH = TILE_DEPTHS[TILE];
  localparam int unsigned TILE_WIDTH = TILE_WIDTHS[TILE];
  localparam int unsigned TILE_ADDRESS_WIDTH = $clog2(TILE_DEPTH);
  localparam int unsigned BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned BANK_WIDTH = BANKS > 1 ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_WIDTH = COLUMNS * TILE_WIDTH;

  // bank decode
  logic [TILE_ADDRESS_WIDTH-1:0] tile_address;
  logic [        BANK_WIDTH-1:0] bank_select;
  logic [        BANK_WIDTH-1:0] read_bank_q;
  logic [      PADDED_WIDTH-1:0] padded_data;
  logic [             BANKS-1:0] bank_enable;
  logic [      PADDED_WIDTH-1:0] bank_data    [BANKS];

  assign tile_address = TILE_ADDRESS_WIDTH'(address);
  assign padded_data  = PADDED_WIDTH'(write_data);

  if (BANKS > 1) begin : g_banked
    assign bank_select = address[ADDRESS_WIDTH-1:TILE_ADDRESS_WIDTH];
  end else begin : g_single
    assign bank_select = '0;
  end

  always_ff @(posedge clk) begin
    if (enable && !write_enable) read_bank_q <= bank_select;
  end

  assign read_data = bank_data[read_bank_q][WIDTH-1:0];

  // macro array
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_enable[bank] = enable && bank_select == BANK_WIDTH'(bank);

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (TILE == 0) begin : g_fakeram7_256x256
        fakeram7_256x256 u_macro (
            .clk(clk),
            .ce_in(bank_enable[bank]),
            .we_in(write_enable),
            .addr_in(tile_address),
            .wd_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (TILE == 1) begin : g_fakeram_256x128
        fakeram_256x128 u_macro (
            .clk(clk),
            .ce_in(bank_enable[bank]),
            .we_in(write_enable),
            .addr_in(tile_address),
            .wd_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (TILE == 2) begin : g_fakeram7_64x256
        fakeram7_64x256 u_macro (
            .clk(clk),
            .ce_in(bank_enable[bank]),
            .we_in(write_enable),
            .addr_in(tile_address),
            .wd_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (TILE == 3) begin : g_fakeram_256x64
        fakeram_256x64 u_macro (
            .clk(clk),
            .ce_in(bank_enable[bank]),
            .we_in(write_enable),
            .addr_in(tile_address),
            .wd_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (TILE == 4) begin : g_fakeram7_128x64
        fakeram7_128x64 u_macro (
            .clk(clk),
            .ce_in(bank_enable[bank]),
            .we_in(write_enable),
            .addr_in(tile_address),
            .wd_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (TILE == 5) begin : g_fakeram7_256x34
        fakeram7_256x34 u_macro (
            .clk(clk),
            .ce_in(bank_enable[bank]),
            .we_in(write_enable),
            .addr_in(tile_address),
            .wd_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (TILE == 6) begin : g_fakeram7_256x32
        fakeram7_256x32 u_macro (
            .clk(clk),
            .ce_in(bank_enable[bank]),
            .we_in(write_enable),
            .addr_in(tile_address),
            .wd_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (TILE == 7) begin : g_fakeram7_2048x39
        fakeram7_2048x39 u_macro (
            .clk(clk),
            .ce_in(bank_enable[bank]),
            .we_in(write_enable),
            .addr_in(tile_address),
            .wd_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (TILE == 8) begin : g_fakeram_512x8
        fakeram_512x8 u_macro (
            .clk(clk),
            .ce_in(bank_enable[bank]),
            .we_in(write_enable),
            .addr_in(tile_address),
            .wd_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (TILE == 9) begin : g_fakeram_32x46
        fakeram_32x46 u_macro (
            .clk(clk),
            .ce_in(bank_enable[bank]),
            .we_in(write_enable),
            .addr_in(tile_address),
            .wd_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (TILE == 10) begin : g_fakeram7_64x28
        fakeram7_64x28 u_macro (
            .clk(clk),
            .ce_in(bank_enable[bank]),
            .we_in(write_enable),
            .addr_in(tile_address),
            .wd_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (TILE == 11) begin : g_fakeram7_64x25
        fakeram7_64x25 u_macro (
            .clk(clk),
            .ce_in(bank_enable[bank]),
            .we_in(write_enable),
            .addr_in(tile_address),
            .wd_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (TILE == 12) begin : g_fakeram_64x22
        fakeram_64x22 u_macro (
            .clk(clk),
            .ce_in(bank_enable[bank]),
            .we_in(write_enable),
            .addr_in(tile_address),
            .wd_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (TILE == 13) begin : g_fakeram7_64x21
        fakeram7_64x21 u_macro (
            .clk(clk),
            .ce_in(bank_enable[bank]),
            .we_in(write_enable),
            .addr_in(tile_address),
            .wd_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else begin : g_fakeram_64x20
        fakeram_64x20 u_macro (
            .clk(clk),
            .ce_in(bank_enable[bank]),
            .we_in(write_enable),
            .addr_in(tile_address),
            .wd_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

`else

  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write_enable) memory[address] <= write_data;
      else read_data <= memory[address];
    end
  end

`endif

endmodule
