module formal_age_miter #(
    parameter  int unsigned COUNT       = mk_pkg::DESTINATIONS,
    localparam int unsigned INDEX_WIDTH = $clog2(COUNT)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   touch,
    input logic [INDEX_WIDTH-1:0] touch_index,
    input logic [      COUNT-1:0] candidates
);

  logic                   original_valid;
  logic [INDEX_WIDTH-1:0] original_index;
  logic                   mutant_valid;
  logic [INDEX_WIDTH-1:0] mutant_index;

  mk_update_table_age #(
      .COUNT(COUNT)
  ) u_original (
      .clk(clk),
      .rst_n(rst_n),
      .touch(touch),
      .touch_index(touch_index),
      .candidates(candidates),
      .oldest_valid(original_valid),
      .oldest_index(original_index)
  );

  mk_update_table_age #(
      .COUNT(COUNT)
  ) u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .touch(touch),
      .touch_index(touch_index),
      .candidates(candidates),
      .oldest_valid(mutant_valid),
      .oldest_index(mutant_index)
  );

  // reset in the first cycle
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
  end

  // entries touched since reset
  logic [COUNT-1:0] touched;

  always_ff @(posedge clk) begin
    for (int d = 0; d < COUNT; d++) begin
      if (!rst_n) touched[d] <= 1'b0;
      else if (touch && touch_index == INDEX_WIDTH'(d)) touched[d] <= 1'b1;
    end
  end

  // The update table offers only open destinations, and every open was a touch. Its own proof
  // shows this as idle_destinations_touched.
  always_comb begin
    if (!initial_cycle) assume ((candidates & ~touched) == '0);
  end

  // a pair with a touch since reset is ordered by its last touch in both
  logic touched_pair_differs;

  always_comb begin
    touched_pair_differs = 1'b0;
    for (int i = 0; i < COUNT; i++) begin
      for (int j = i + 1; j < COUNT; j++) begin
        if ((touched[i] || touched[j]) && u_original.older[i][j] != u_mutant.older[i][j]) begin
          touched_pair_differs = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (!initial_cycle) begin
      touched_pairs_agree : assert (!touched_pair_differs);
      oldest_agrees : assert (original_valid == mutant_valid && original_index == mutant_index);
    end
  end

endmodule

// both versions of the unit keep their module name, each in its own library
// verilog_format: off
config formal_age_miter_libraries;
  design work.formal_age_miter;
  default liblist work original;
  instance formal_age_miter.u_mutant liblist mutant;
endconfig
// verilog_format: on
