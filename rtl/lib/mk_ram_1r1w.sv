module mk_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned MASK_WIDTH = WIDTH,
    localparam int unsigned ADDRESS_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    output logic [        WIDTH-1:0] read_data,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic [   MASK_WIDTH-1:0] write_mask
);

  localparam int unsigned MASK_GROUP = WIDTH / MASK_WIDTH;

  if (MASK_WIDTH == 0 || WIDTH % MASK_WIDTH != 0) begin : g_bad_mask
    $error("mk_ram_1r1w: MASK_WIDTH must divide WIDTH");
  end

  logic [WIDTH-1:0] bit_mask;

  for (genvar i = 0; i < WIDTH; i++) begin : g_bit_mask
    assign bit_mask[i] = write_mask[i/MASK_GROUP];
  end

`ifdef MK_ASAP7

  // macro choice, footprints of the LEF views in nm
  localparam int TILES = 3;
  localparam int unsigned TILE_DEPTHS[TILES] = '{128, 64, 32};
  localparam int unsigned TILE_WIDTHS[TILES] = '{64, 64, 46};
  localparam longint unsigned TILE_SIZES_X[TILES] = '{8360, 8360, 6080};
  localparam longint unsigned TILE_SIZES_Y[TILES] = '{33600, 28000, 16800};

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
  logic [TILE_ADDRESS_WIDTH-1:0] tile_read_address;
  logic [TILE_ADDRESS_WIDTH-1:0] tile_write_address;
  logic [        BANK_WIDTH-1:0] read_bank;
  logic [        BANK_WIDTH-1:0] write_bank;
  logic [        BANK_WIDTH-1:0] read_bank_q;
  logic [             BANKS-1:0] bank_read;
  logic [             BANKS-1:0] bank_write;
  logic [      PADDED_WIDTH-1:0] padded_data;
  logic [      PADDED_WIDTH-1:0] padded_mask;
  logic [      PADDED_WIDTH-1:0] bank_data          [BANKS];

  assign tile_read_address = TILE_ADDRESS_WIDTH'(read_address);
  assign tile_write_address = TILE_ADDRESS_WIDTH'(write_address);
  assign padded_data = PADDED_WIDTH'(write_data);
  assign padded_mask = PADDED_WIDTH'(bit_mask);

  if (BANKS > 1) begin : g_banked
    assign read_bank  = read_address[ADDRESS_WIDTH-1:TILE_ADDRESS_WIDTH];
    assign write_bank = write_address[ADDRESS_WIDTH-1:TILE_ADDRESS_WIDTH];
  end else begin : g_single
    assign read_bank  = '0;
    assign write_bank = '0;
  end

  always_ff @(posedge clk) begin
    if (read_enable) read_bank_q <= read_bank;
  end

  assign read_data = bank_data[read_bank_q][WIDTH-1:0];

  // macro array
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_read[bank]  = read_enable && read_bank == BANK_WIDTH'(bank);
    assign bank_write[bank] = write_enable && write_bank == BANK_WIDTH'(bank);

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (TILE == 0) begin : g_fakeregfile_128x64
        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .wclk(clk),
            .ren_in(bank_read[bank]),
            .wen_in(bank_write[bank]),
            .raddr_in(tile_read_address),
            .waddr_in(tile_write_address),
            .wdata_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in(padded_mask[column*TILE_WIDTH+:TILE_WIDTH]),
            .rdata_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (TILE == 1) begin : g_fakeregfile_64x64
        fakeregfile_64x64 u_macro (
            .rclk(clk),
            .wclk(clk),
            .ren_in(bank_read[bank]),
            .wen_in(bank_write[bank]),
            .raddr_in(tile_read_address),
            .waddr_in(tile_write_address),
            .wdata_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in(padded_mask[column*TILE_WIDTH+:TILE_WIDTH]),
            .rdata_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else begin : g_fakeregfile_32x46
        fakeregfile_32x46 u_macro (
            .rclk(clk),
            .wclk(clk),
            .ren_in(bank_read[bank]),
            .wen_in(bank_write[bank]),
            .raddr_in(tile_read_address),
            .waddr_in(tile_write_address),
            .wdata_in(padded_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in(padded_mask[column*TILE_WIDTH+:TILE_WIDTH]),
            .rdata_out(bank_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

`else

  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory[write_address] <= (memory[write_address] & ~bit_mask) | (write_data & bit_mask);
    end
  end

  // a read of the word being written returns x, so no caller can come to rely on either order
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= write_enable && write_address == read_address ? 'x : memory[read_address];
    end
  end

`endif

endmodule
