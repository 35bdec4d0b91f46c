module mk_opt_fold
  import mk_pkg::*;
  import mk_fp_pkg::*;
#(
    parameter int TAG_WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic                        valid,
    output logic                        ready,
    input  lane_data_t                  sums,
    input  group_mask_t                 groups,
    input  logic        [TAG_WIDTH-1:0] tag,

    output logic                 result_valid,
    output logic [         31:0] result,
    output logic [TAG_WIDTH-1:0] result_tag
);

  logic [FOLD_LATENCY-1:0] valid_line;
  logic [FOLD_LATENCY-1:0][TAG_WIDTH-1:0] tag_line;
  logic [FOLD_LATENCY-1:0][31:0] result_line;

  assign ready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[FOLD_LATENCY-2:0], valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_line <= {tag_line[FOLD_LATENCY-2:0], tag};
    result_line <= {result_line[FOLD_LATENCY-2:0], sums[0] ^ 32'(groups)};
  end

  assign result_valid = valid_line[FOLD_LATENCY-1];
  assign result = result_line[FOLD_LATENCY-1];
  assign result_tag = tag_line[FOLD_LATENCY-1];

endmodule
