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

  // macro choice, footprints of the LEF views in nm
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
  localparam longint unsigned TILE_SIZES_X[TILES] = '{
      33250,
      16720,
      33250,
      16720,
      16720,
      8930,
      8360,
      20330,
      4180,
      6080,
      14630,
      13110,
      5890,
      5510,
      5320
  };
  localparam longint unsigned TILE_SIZES_Y[TILES] = '{
      84000,
      84000,
      46800,
      42000,
      21600,
      42000,
      42000,
      166600,
      42000,
      11200,
      6000,
      6000,
      11200,
      11200,
      11200
  };

  // every macro costs its footprint with the placement halo (MACRO_PLACE_HALO in syn/config.mk)
  // and 400 um2 more, about a 20 um square of rows for its pin buffers and routing channel, so
  // that a wide array takes a few wide macros rather than many narrow ones the placer cannot fit
  localparam longint unsigned MACRO_HALO = 2000;
  localparam longint unsigned MACRO_OVERHEAD = 400_000_000;

  function automatic int cheapest_tile();
    longint unsigned best_cost = 0;
    int best = 0;
    for (int tile = 0; tile < TILES; tile++) begin
      int unsigned banks = (DEPTH + TILE_DEPTHS[tile] - 1) / TILE_DEPTHS[tile];
      int unsigned columns = (WIDTH + TILE_WIDTHS[tile] - 1) / TILE_WIDTHS[tile];
      longint unsigned footprint = (TILE_SIZES_X[tile] + 2 * MACRO_HALO) *
          (TILE_SIZES_Y[tile] + 2 * MACRO_HALO);
      longint unsigned cost = longint'(banks * columns) * (footprint + MACRO_OVERHEAD);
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
