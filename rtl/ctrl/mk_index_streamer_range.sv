module mk_index_streamer_range
  import mk_pkg::*;
#(
    parameter int unsigned COUNT_WIDTH = BAG_COUNT_WIDTH
) (
    // the logic is combinational, and the bound checker samples on these
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    // bag whose indices are taken
    input logic                    bag_valid,
    input slot_t                   bag_slot,
    input logic  [COUNT_WIDTH-1:0] remaining,
    input logic                    weighted,
    input logic                    range_abort,
    input logic                    stop,
    input logic                    output_free,

    // indices and weights, oldest first
    input  logic [1:0]       index_count,
    input  logic [1:0][63:0] index_entry,
    input  logic [1:0]       index_flag,
    input  logic [1:0]       extra_flag,
    input  logic [1:0][63:0] extra_detail,
    input  logic [1:0]       weight_count,
    output logic [1:0]       take,
    output logic [1:0]       weight_pop,
    output logic [1:0]       flagged,
    output logic             finished,

    // out-of-range reports
    output logic      [JOB_SLOTS-1:0][1:0] rows_flagged,
    input  logic                           log_free,
    output logic                           range_valid,
    output logic                           range_stop,
    output slot_t                          range_slot,
    output logic      [         63:0]      range_index,
    output log_code_e                      range_code
);

  logic [1:0] available;
  logic [1:0] limit;

  assign available = weighted && weight_count < index_count ? weight_count : index_count;

  always_comb begin
    limit = available;
    if (remaining == COUNT_WIDTH'(1) && available == 2'd2) limit = 2'd1;
  end

  // an adagrad position is also flagged by its bag number, and the index check reports first
  logic [1:0] any_flag;

  assign any_flag = index_flag | extra_flag;

  // one log entry a cycle, so two out-of-range indices go in separate cycles
  logic [1:0] count;
  logic flag0;
  logic flag1;

  always_comb begin
    count = limit;
    flag0 = count >= 2'd1 && any_flag[0];
    flag1 = count == 2'd2 && any_flag[1];
    if (flag0 && flag1) begin
      count = 2'd1;
      flag1 = 1'b0;
    end
    if ((flag0 || flag1) && !log_free) begin
      count = flag0 ? 2'd0 : 2'd1;
      flag0 = 1'b0;
      flag1 = 1'b0;
    end
  end

  // the abort rule ends the bag ahead of its flagged index
  always_comb begin
    take = 2'd0;
    flagged = 2'b00;
    finished = 1'b0;
    range_valid = 1'b0;
    range_stop = 1'b0;
    range_index = index_entry[0];
    range_code = LOG_INDEX_RANGE;

    if (bag_valid && output_free) begin
      if (stop) begin
        finished = 1'b1;
      end else if (count != '0) begin
        if (range_abort && (flag0 || flag1)) begin
          range_valid = 1'b1;
          range_stop = 1'b1;
          finished = 1'b1;
          if (!flag0) take = 2'd1;
        end else begin
          take = count;
          flagged = {flag1, flag0};
          finished = remaining == COUNT_WIDTH'(count);
          range_valid = flag0 || flag1;
        end
        if (flag0 ? !index_flag[0] : !index_flag[1]) begin
          range_index = flag0 ? extra_detail[0] : extra_detail[1];
          range_code  = LOG_BAG_RANGE;
        end else begin
          range_index = flag0 ? index_entry[0] : index_entry[1];
        end
      end
    end
  end

  assign weight_pop = weighted ? take : 2'd0;
  assign range_slot = bag_slot;

  always_comb begin
    rows_flagged = '0;
    rows_flagged[bag_slot] = 2'(flagged[0]) + 2'(flagged[1]);
  end

endmodule
