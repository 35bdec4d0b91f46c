module mk_reduce_group
  import mk_pkg::*;
#(
    parameter bit LANE_GATING = 1'b1
) (
    input  logic                                   clk,
    input  logic                                   load,
    input  logic           [           31:0]       weight,
    input  logic           [GROUP_LANES-1:0][31:0] value,
    input  logic                                   addend_read,
    input  logic                                   addend_negative,
    input  logic                                   lane_enable,
    input  logic                                   read_enable,
    input  acc_word_t                              read_address,
    output logic           [GROUP_LANES-1:0][31:0] read_data,
    input  logic                                   write_enable,
    input  acc_word_t                              write_address,
    input  logic                                   take_max,
    input  logic                                   gradient_operand,
    input  logic                                   addend_value,
    input  logic                                   keep_value,
    input  logic                                   gradient_write_enable,
    input  gradient_word_t                         gradient_write_address,
    input  logic                                   gradient_read_enable,
    input  gradient_word_t                         gradient_read_address,
    input  logic                                   result_load,
    input  logic                                   scatter_write,
    input  logic                                   round_half,
    input  logic                                   round_brain,
    input  logic                                   square,
    input  logic                                   apply,
    input  logic           [GROUP_LANES-1:0][31:0] lane_sum,
    output logic           [GROUP_LANES-1:0][31:0] result
);

  // The operand registers sit on the lanes' gated clock behind an enable. A gate of their own would
  // put a transfer between two gated clocks on one edge, which Verilator 5.052 can order wrongly.
  logic lane_clk;

  mk_clock_gate u_lane_gate (
      .clk(clk),
      .enable(load || lane_enable || !LANE_GATING),
      .test_enable(1'b0),
      .gated_clk(lane_clk)
  );

  // operands, held while the group is idle
  logic [31:0] weight_q;
  logic [GROUP_LANES-1:0][31:0] value_q;
  logic addend_read_q;
  logic addend_negative_q;
  logic gradient_operand_q;
  logic addend_value_q;
  logic keep_value_q;
  logic square_q;
  logic apply_q;

  always_ff @(posedge lane_clk) begin
    if (load) begin
      square_q <= square;
      apply_q <= apply;
      weight_q <= weight;
      value_q <= value;
      addend_read_q <= addend_read;
      addend_negative_q <= addend_negative;
      gradient_operand_q <= gradient_operand;
      addend_value_q <= addend_value;
      keep_value_q <= keep_value;
    end
  end

  // gradient tile, read in the step's first cycle like the accumulator
  logic [GROUP_LANES-1:0][31:0] gradient;

  mk_ram_1r1w #(
      .DEPTH(GRADIENT_WORDS),
      .WIDTH(GROUP_LANES * 32),
      .MASK_WIDTH(1)
  ) u_gradient (
      .clk(clk),
      .read_enable(gradient_read_enable),
      .read_address(gradient_read_address),
      .read_data(gradient),
      .write_enable(gradient_write_enable),
      .write_address(gradient_write_address),
      .write_data(value),
      .write_mask(1'b1)
  );

  // A step that keeps its row value multiplies +0 by a zero of the value's sign, so the sum is
  // the value itself, signed zeros included.
  logic [31:0] multiplier;

  assign multiplier = keep_value_q ? '0 : weight_q;

  // lanes
  logic [GROUP_LANES-1:0][31:0] factor;
  logic [GROUP_LANES-1:0][31:0] multiplicand;
  logic [GROUP_LANES-1:0][31:0] addend;
  logic [GROUP_LANES-1:0][31:0] product;
  logic [GROUP_LANES-1:0][31:0] maximum;
  logic [GROUP_LANES-1:0][31:0] result_q;
  logic [GROUP_LANES-1:0][31:0] rounded;
  logic [GROUP_LANES-1:0][31:0] write_data;

  for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_lane
    logic [15:0] narrow;
    logic [31:0] widened;

    // optimizer steps: a square step computes fma(G, G, q), an apply step fma(-k, G, row)
    always_comb begin
      factor[lane] = square_q ? read_data[lane] : multiplier;
      if (square_q || apply_q) multiplicand[lane] = read_data[lane];
      else if (keep_value_q) multiplicand[lane] = {value_q[lane][31], 31'd0};
      else if (gradient_operand_q) multiplicand[lane] = gradient[lane];
      else multiplicand[lane] = value_q[lane];
      if (square_q) addend[lane] = lane_sum[lane];
      else if (apply_q) addend[lane] = gradient[lane];
      else if (addend_value_q) addend[lane] = value_q[lane];
      else if (addend_read_q) addend[lane] = read_data[lane];
      else addend[lane] = {addend_negative_q, 31'd0};
    end

    mk_fp_fma u_fma (
        .clk(lane_clk),
        .a(factor[lane]),
        .b(multiplicand[lane]),
        .c(addend[lane]),
        .result(product[lane])
    );

    mk_fp_max u_max (
        .a(read_data[lane]),
        .b(product[lane]),
        .result(maximum[lane])
    );

    // scatter results round to the table's format one stage after the fma
    always_ff @(posedge lane_clk) begin
      if (result_load) result_q[lane] <= product[lane];
    end

    mk_fp_narrow u_narrow (
        .value  (result_q[lane]),
        .is_bf16(round_brain),
        .result (narrow)
    );

    mk_fp_widen u_widen (
        .value  (narrow),
        .is_bf16(round_brain),
        .result (widened)
    );

    assign rounded[lane] = round_half || round_brain ? widened : result_q[lane];
    assign result[lane]  = product[lane];

    always_comb begin
      if (scatter_write) write_data[lane] = rounded[lane];
      else if (take_max) write_data[lane] = maximum[lane];
      else write_data[lane] = product[lane];
    end
  end

  // accumulator tile
  mk_ram_1r1w #(
      .DEPTH(ACC_WORDS),
      .WIDTH(GROUP_LANES * 32),
      .MASK_WIDTH(1)
  ) u_tile (
      .clk(clk),
      .read_enable(read_enable),
      .read_address(read_address),
      .read_data(read_data),
      .write_enable(write_enable),
      .write_address(write_address),
      .write_data(write_data),
      .write_mask(1'b1)
  );

endmodule
