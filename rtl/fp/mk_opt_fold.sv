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

  // The fold by halves splits into three halvings across lane groups, done by an eight-input
  // tree for each lane position of a group, and three halvings of the eight tree outputs done by
  // the pair and tail adders. A fold whose active groups all lie in the lower half, quarter or
  // eighth of the lanes starts one, two or three halvings later, because those halvings only add
  // +0. It then takes 4, 2 or 1 passes through the tree instead of 8.
  localparam int TREE_INPUTS = 8;
  localparam int PASS_WIDTH = 3;
  localparam logic [31:0] NEGATIVE_ZERO = 32'h8000_0000;

  // ages in cycles after the accepting cycle
  localparam int TREE_AGE = 1 + 3 * ADD_LATENCY;
  localparam int PAIR_AGE = TREE_AGE + 1 + ADD_LATENCY;
  localparam int SECOND_PAIR_AGE = PAIR_AGE + 2;
  localparam int QUARTER_AGE = TREE_AGE + 4 + ADD_LATENCY;
  localparam int LOW_HALF_AGE = PAIR_AGE + 4;
  localparam int HIGH_HALF_AGE = PAIR_AGE + 6;
  localparam int LOW_HALF_DONE_AGE = LOW_HALF_AGE + ADD_LATENCY;
  localparam int WHOLE_AGE = HIGH_HALF_AGE + ADD_LATENCY;

  if (FOLD_LATENCY != WHOLE_AGE + ADD_LATENCY + 1) begin : g_latency_check
    $error("mk_opt_fold: FOLD_LATENCY does not match the schedule");
  end

  // span of the active lanes
  typedef enum logic [1:0] {
    SPAN_8,
    SPAN_16,
    SPAN_32,
    SPAN_64
  } span_e;

  span_e span;

  always_comb begin
    if (groups[LANE_GROUPS-1:LANE_GROUPS/2] != '0) begin
      span = SPAN_64;
    end else if (groups[LANE_GROUPS/2-1:LANE_GROUPS/4] != '0) begin
      span = SPAN_32;
    end else if (groups[1]) begin
      span = SPAN_16;
    end else begin
      span = SPAN_8;
    end
  end

  // Lanes of inactive groups are held as +0. A fold that starts late skips adds of +0, which
  // would have turned a -0 lane into +0, so that is done here.
  lane_data_t captured;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!groups[lane/GROUP_LANES]) begin
        captured[lane] = '0;
      end else if (span != SPAN_64 && sums[lane] == NEGATIVE_ZERO) begin
        captured[lane] = '0;
      end else begin
        captured[lane] = sums[lane];
      end
    end
  end

  // fold being passed through the tree
  logic accept;
  logic busy;
  logic [PASS_WIDTH-1:0] pass;
  span_e hold_span;
  lane_data_t hold;
  logic final_pass;

  always_comb begin
    case (hold_span)
      SPAN_64: final_pass = pass == PASS_WIDTH'(7);
      SPAN_32: final_pass = pass == PASS_WIDTH'(3);
      SPAN_16: final_pass = pass == PASS_WIDTH'(1);
      default: final_pass = 1'b1;
    endcase
  end

  assign ready  = rst_n && (!busy || final_pass);
  assign accept = valid && ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      pass <= '0;
    end else if (accept) begin
      busy <= 1'b1;
      pass <= '0;
    end else if (busy) begin
      busy <= !final_pass;
      pass <= pass + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      hold <= captured;
      hold_span <= span;
    end
  end

  // Tree inputs. Passes of a full fold take lane positions 0, 4, 1, 5, 2, 6, 3, 7 and those of
  // a 32-lane fold 0, 2, 1, 3, so that each pair adder operand follows its partner.
  logic [TREE_INPUTS-1:0][31:0] tree_inputs;
  logic [2:0] position;

  always_comb begin
    case (hold_span)
      SPAN_64: position = {pass[0], pass[2:1]};
      SPAN_32: position = {1'b0, pass[0], pass[1]};
      SPAN_16: position = {2'b00, pass[0]};
      default: position = '0;
    endcase
  end

  always_comb begin
    for (int input_index = 0; input_index < TREE_INPUTS; input_index++) begin
      case (hold_span)
        SPAN_64: tree_inputs[input_index] = hold[8*input_index+int'(position)];
        SPAN_32: tree_inputs[input_index] = hold[4*input_index+int'(position[1:0])];
        SPAN_16: tree_inputs[input_index] = hold[2*input_index+int'(position[0])];
        default: tree_inputs[input_index] = hold[input_index];
      endcase
    end
  end

  // eight-input tree, by halves
  logic [3:0][31:0] tree_first;
  logic [1:0][31:0] tree_second;
  logic [31:0] tree_out;

  for (genvar index = 0; index < 4; index++) begin : g_tree_first
    mk_fp_add u_add (
        .clk(clk),
        .a  (tree_inputs[index]),
        .b  (tree_inputs[index+4]),
        .sum(tree_first[index])
    );
  end

  for (genvar index = 0; index < 2; index++) begin : g_tree_second
    mk_fp_add u_add (
        .clk(clk),
        .a  (tree_first[index]),
        .b  (tree_first[index+2]),
        .sum(tree_second[index])
    );
  end

  mk_fp_add u_tree_last (
      .clk(clk),
      .a  (tree_second[0]),
      .b  (tree_second[1]),
      .sum(tree_out)
  );

  // fold ages
  logic [FOLD_LATENCY:1] age_valid;
  span_e [FOLD_LATENCY:1] age_span;
  logic [TAG_WIDTH-1:0] age_tag[1:FOLD_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_valid <= '0;
    end else begin
      age_valid <= {age_valid[FOLD_LATENCY-1:1], accept};
    end
  end

  always_ff @(posedge clk) begin
    age_span[1] <= span;
    age_tag[1]  <= tag;
    for (int index = 2; index <= FOLD_LATENCY; index++) begin
      age_span[index] <= age_span[index-1];
      age_tag[index]  <= age_tag[index-1];
    end
  end

  // pair adder, on the tree outputs of an even pass and the odd pass after it
  logic [31:0] previous_tree;
  logic [31:0] pair_out;

  always_ff @(posedge clk) begin
    previous_tree <= tree_out;
  end

  mk_fp_add u_pair (
      .clk(clk),
      .a  (previous_tree),
      .b  (tree_out),
      .sum(pair_out)
  );

  // tail adder, its four uses never meet in one cycle
  logic quarter_add;
  logic low_half_add;
  logic high_half_add;
  logic whole_add;
  logic [31:0] first_pair;
  logic [31:0] second_pair;
  logic [31:0] low_half;
  logic [31:0] tail_a;
  logic [31:0] tail_b;
  logic [31:0] tail_out;

  assign quarter_add = age_valid[QUARTER_AGE] && age_span[QUARTER_AGE] == SPAN_32;
  assign low_half_add = age_valid[LOW_HALF_AGE] && age_span[LOW_HALF_AGE] == SPAN_64;
  assign high_half_add = age_valid[HIGH_HALF_AGE] && age_span[HIGH_HALF_AGE] == SPAN_64;
  assign whole_add = age_valid[WHOLE_AGE] && age_span[WHOLE_AGE] == SPAN_64;

  always_ff @(posedge clk) begin
    if (age_valid[PAIR_AGE] && age_span[PAIR_AGE] != SPAN_8) begin
      first_pair <= pair_out;
    end
    if (age_valid[SECOND_PAIR_AGE] && age_span[SECOND_PAIR_AGE] inside {SPAN_32, SPAN_64}) begin
      second_pair <= pair_out;
    end
    if (age_valid[LOW_HALF_DONE_AGE] && age_span[LOW_HALF_DONE_AGE] == SPAN_64) begin
      low_half <= tail_out;
    end
  end

  // idle operands are held at zero to save power
  always_comb begin
    if (quarter_add) begin
      tail_a = first_pair;
      tail_b = second_pair;
    end else if (low_half_add) begin
      tail_a = first_pair;
      tail_b = pair_out;
    end else if (high_half_add) begin
      tail_a = second_pair;
      tail_b = pair_out;
    end else if (whole_add) begin
      tail_a = low_half;
      tail_b = tail_out;
    end else begin
      tail_a = '0;
      tail_b = '0;
    end
  end

  mk_fp_add u_tail (
      .clk(clk),
      .a  (tail_a),
      .b  (tail_b),
      .sum(tail_out)
  );

  // Each span leaves its result at its own age, and the results then run in step to
  // FOLD_LATENCY, so folds come out in order and at a fixed latency.
  logic [31:0] result_line[TREE_AGE+1:FOLD_LATENCY];

  always_ff @(posedge clk) begin
    result_line[TREE_AGE+1] <= tree_out;
    for (int index = TREE_AGE + 2; index <= FOLD_LATENCY; index++) begin
      if (index == PAIR_AGE + 1 && age_span[PAIR_AGE] == SPAN_16) begin
        result_line[index] <= pair_out;
      end else if (index == QUARTER_AGE + ADD_LATENCY + 1 &&
                   age_span[QUARTER_AGE+ADD_LATENCY] == SPAN_32) begin
        result_line[index] <= tail_out;
      end else if (index == FOLD_LATENCY && age_span[FOLD_LATENCY-1] == SPAN_64) begin
        result_line[index] <= tail_out;
      end else begin
        result_line[index] <= result_line[index-1];
      end
    end
  end

  assign result_valid = age_valid[FOLD_LATENCY];
  assign result = result_line[FOLD_LATENCY];
  assign result_tag = age_tag[FOLD_LATENCY];

endmodule
