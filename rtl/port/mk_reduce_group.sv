module mk_reduce_group
  import mk_pkg::*;
#(
    parameter bit LANE_GATING = 1'b1
) (
    input  logic                              clk,
    input  logic                              load,
    input  logic      [           31:0]       weight,
    input  logic      [GROUP_LANES-1:0][31:0] value,
    input  logic                              addend_read,
    input  logic                              addend_negative,
    input  logic                              lane_enable,
    input  logic                              read_enable,
    input  acc_word_t                         read_address,
    output logic      [GROUP_LANES-1:0][31:0] read_data,
    input  logic                              write_enable,
    input  acc_word_t                         write_address,
    input  logic                              take_max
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

  always_ff @(posedge lane_clk) begin
    if (load) begin
      weight_q <= weight;
      value_q <= value;
      addend_read_q <= addend_read;
      addend_negative_q <= addend_negative;
    end
  end

  // lanes
  logic [GROUP_LANES-1:0][31:0] addend;
  logic [GROUP_LANES-1:0][31:0] product;
  logic [GROUP_LANES-1:0][31:0] maximum;
  logic [GROUP_LANES-1:0][31:0] write_data;

  for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_lane
    assign addend[lane] = addend_read_q ? read_data[lane] : {addend_negative_q, 31'd0};

    mk_fp_fma u_fma (
        .clk(lane_clk),
        .a(weight_q),
        .b(value_q[lane]),
        .c(addend[lane]),
        .result(product[lane])
    );

    mk_fp_max u_max (
        .a(read_data[lane]),
        .b(product[lane]),
        .result(maximum[lane])
    );

    assign write_data[lane] = take_max ? maximum[lane] : product[lane];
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
