module mk_fp_lzc #(
    parameter int WIDTH = 32,
    localparam int COUNT_WIDTH = $clog2(WIDTH + 1)
) (
    input  logic [      WIDTH-1:0] value,
    output logic [COUNT_WIDTH-1:0] count
);

  localparam int LEVELS = $clog2(WIDTH);
  localparam int LEAVES = 2 ** LEVELS;

  logic [LEAVES-1:0] padded;

  if (LEAVES > WIDTH) begin : g_pad
    assign padded = {value, {(LEAVES - WIDTH) {1'b0}}};
  end else begin : g_exact
    assign padded = value;
  end

  // binary tree, each node holds the zero count of its span
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int NODES = LEAVES >> level;

    logic [NODES-1:0] valid;
    logic [NODES-1:0][level-1:0] zeros;

    for (genvar node = 0; node < NODES; node++) begin : g_node
      if (level == 1) begin : g_pair
        assign valid[node] = padded[2*node+1] | padded[2*node];
        assign zeros[node] = ~padded[2*node+1];
      end else begin : g_join
        logic high_valid;
        logic low_valid;
        logic [level-2:0] high_zeros;
        logic [level-2:0] low_zeros;

        assign high_valid  = g_level[level-1].valid[2*node+1];
        assign low_valid   = g_level[level-1].valid[2*node];
        assign high_zeros  = g_level[level-1].zeros[2*node+1];
        assign low_zeros   = g_level[level-1].zeros[2*node];

        assign valid[node] = high_valid | low_valid;
        assign zeros[node] = high_valid ? {1'b0, high_zeros} : {1'b1, low_zeros};
      end
    end
  end

  // a power-of-two WIDTH needs one more bit for the all-zero count
  if (COUNT_WIDTH > LEVELS) begin : g_extend
    assign count = g_level[LEVELS].valid[0] ? {1'b0, g_level[LEVELS].zeros[0]} :
        COUNT_WIDTH'(WIDTH);
  end else begin : g_fit
    assign count = g_level[LEVELS].valid[0] ? g_level[LEVELS].zeros[0] : COUNT_WIDTH'(WIDTH);
  end

endmodule
