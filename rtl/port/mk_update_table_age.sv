module mk_update_table_age #(
    parameter  int unsigned COUNT       = 64,
    localparam int unsigned INDEX_WIDTH = $clog2(COUNT)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   touch,
    input  logic [INDEX_WIDTH-1:0] touch_index,
    input  logic [      COUNT-1:0] candidates,
    output logic                   oldest_valid,
    output logic [INDEX_WIDTH-1:0] oldest_index
);

  // older[i][j] is set when entry i was touched earlier entry j; only the upper half is stored
  logic [COUNT-1:0][COUNT-1:0] older;

  for (genvar i = 0; i < COUNT; i++) begin : g_row
    for (genvar j = 0; j < COUNT; j++) begin : g_column
      if (i < j) begin : g_stored
        logic earlier;

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            earlier <= 1'b1;
          end else if (touch && touch_index == INDEX_WIDTH'(j)) begin
            earlier <= 1'b1;
          end else if (touch && touch_index == INDEX_WIDTH'(i)) begin
            earlier <= 1'b0;
          end
        end

        assign older[i][j] = earlier;
        assign older[j][i] = !earlier;
      end else if (i == j) begin : g_self
        assign older[i][j] = 1'b1;
      end
    end
  end

  // the candidate older than every other candidate
  logic [COUNT-1:0] oldest;

  always_comb begin
    for (int i = 0; i < COUNT; i++) begin
      oldest[i] = candidates[i] && &(older[i] | ~candidates);
    end
  end

  always_comb begin
    oldest_index = '0;
    for (int i = 0; i < COUNT; i++) begin
      if (oldest[i]) oldest_index = oldest_index | INDEX_WIDTH'(i);
    end
  end

  assign oldest_valid = |candidates;

endmodule
