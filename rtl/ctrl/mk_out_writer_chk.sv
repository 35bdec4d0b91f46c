module mk_out_writer_chk
  import mk_fp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic chunk_issue,
    input logic flush_issue,
    input logic mean_bag,
    input logic divide_enable
);

  // mean tokens in the dividers, tracked apart from the design's token pipeline
  logic [DIVIDE_LATENCY-1:0] mean_chunks;
  logic [DIVIDE_LATENCY-1:0] mean_tokens;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mean_chunks <= '0;
      mean_tokens <= '0;
    end else begin
      mean_chunks <= {mean_chunks[DIVIDE_LATENCY-2:0], chunk_issue && mean_bag};
      mean_tokens <= {mean_tokens[DIVIDE_LATENCY-2:0], (chunk_issue || flush_issue) && mean_bag};
    end
  end

  // the dividers are clocked exactly while a mean chunk is in them
  divide_clock_with_mean_chunk :
  assert property (@(posedge clk) disable iff (!rst_n) divide_enable == (mean_chunks != '0));

  // a token that skips the dividers never overtakes a mean token
  skip_behind_mean :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chunk_issue || flush_issue) && !mean_bag |-> mean_tokens == '0);

endmodule

bind mk_out_writer mk_out_writer_chk u_mk_out_writer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .chunk_issue(chunk_issue),
    .flush_issue(flush_issue),
    .mean_bag(bag_mean),
    .divide_enable(divide_data)
);
