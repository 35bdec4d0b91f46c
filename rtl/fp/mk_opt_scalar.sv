module mk_opt_scalar
  import mk_pkg::*;
  import mk_fp_pkg::*;
#(
    parameter int TAG_WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                 valid,
    input logic [         31:0] s,
    input logic [         31:0] momentum,
    input dim_t                 dim,
    input logic [         31:0] lr,
    input logic [         31:0] eps,
    input logic [TAG_WIDTH-1:0] tag,

    output logic                 result_valid,
    output logic [         31:0] momentum_next,
    output logic [         31:0] step,
    output logic [TAG_WIDTH-1:0] result_tag
);

  localparam int DIVISOR_WIDTH = 25;
  localparam int MOMENTUM_DELAY = DIVIDE_LATENCY;
  localparam int EPS_DELAY = DIVIDE_LATENCY + ADD_LATENCY + SQRT_LATENCY;
  localparam int LR_DELAY = EPS_DELAY + ADD_LATENCY;
  localparam int NEXT_DELAY = SQRT_LATENCY + ADD_LATENCY + QUOTIENT_LATENCY;

  // operand delay lines
  logic [MOMENTUM_DELAY-1:0][31:0] momentum_line;
  logic [EPS_DELAY-1:0][31:0] eps_line;
  logic [LR_DELAY-1:0][31:0] lr_line;
  logic [NEXT_DELAY-1:0][31:0] next_line;
  logic [SCALAR_LATENCY-1:0][TAG_WIDTH-1:0] tag_line;
  logic [SCALAR_LATENCY-1:0] valid_line;

  // s / D
  logic [31:0] share;

  mk_fp_divide u_share (
      .clk(clk),
      .dividend(s),
      .divisor(DIVISOR_WIDTH'(dim)),
      .result(share)
  );

  // m' = m + s / D
  logic [31:0] accumulated;

  mk_fp_add u_accumulate (
      .clk(clk),
      .a  (momentum_line[MOMENTUM_DELAY-1]),
      .b  (share),
      .sum(accumulated)
  );

  // d = sqrt(m') + eps
  logic [31:0] root;
  logic [31:0] denominator;

  mk_fp_sqrt u_root (
      .clk(clk),
      .operand(accumulated),
      .result(root)
  );

  mk_fp_add u_offset (
      .clk(clk),
      .a  (root),
      .b  (eps_line[EPS_DELAY-1]),
      .sum(denominator)
  );

  // k = lr / d
  mk_fp_quotient u_step (
      .clk(clk),
      .dividend(lr_line[LR_DELAY-1]),
      .divisor(denominator),
      .result(step)
  );

  always_ff @(posedge clk) begin
    momentum_line <= {momentum_line[MOMENTUM_DELAY-2:0], momentum};
    eps_line <= {eps_line[EPS_DELAY-2:0], eps};
    lr_line <= {lr_line[LR_DELAY-2:0], lr};
    next_line <= {next_line[NEXT_DELAY-2:0], accumulated};
    tag_line <= {tag_line[SCALAR_LATENCY-2:0], tag};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[SCALAR_LATENCY-2:0], valid};
    end
  end

  assign result_valid  = valid_line[SCALAR_LATENCY-1];
  assign momentum_next = next_line[NEXT_DELAY-1];
  assign result_tag    = tag_line[SCALAR_LATENCY-1];

endmodule
