module mk_row_cache_cov #(
    parameter int unsigned PORTS = 2,
    parameter int unsigned BANK_WIDTH = 2,
    parameter int unsigned WAY_WIDTH = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [PORTS-1:0] lookup_valid,
    input logic [PORTS-1:0][BANK_WIDTH-1:0] lookup_bank,
    input logic [PORTS-1:0] compare_valid,
    input logic [PORTS-1:0] hit,
    input logic [PORTS-1:0] pending_match,
    input logic [PORTS-1:0] output_valid,
    input logic [PORTS-1:0] output_hit,
    input logic [PORTS-1:0] data_read,
    input logic [PORTS-1:0][WAY_WIDTH-1:0] data_way,
    input logic [PORTS-1:0] fill_blocked,
    input logic [PORTS-1:0] fill_hold,
    input logic [PORTS-1:0][BANK_WIDTH-1:0] fill_hold_bank,
    input logic [PORTS-1:0] fill_head_valid,
    input logic [PORTS-1:0] fill_cancelled,
    input logic bank_conflict
);

  logic guard_holds;

  always_comb begin
    guard_holds = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      for (int lane = 0; lane < PORTS; lane++) begin
        if (fill_hold[lane] && lookup_valid[port] && fill_hold_bank[lane] == lookup_bank[port]) begin
          guard_holds = 1'b1;
        end
      end
    end
  end

  c_cache_hit :
  cover property (@(posedge clk) disable iff (!rst_n) (output_valid & output_hit) != '0);

  c_lookup_meets_pending_line :
  cover property (@(posedge clk) disable iff (!rst_n) (compare_valid & ~hit & pending_match) != '0);

  c_hit_and_fill_on_one_way_and_bank :
  cover property (@(posedge clk) disable iff (!rst_n) fill_blocked != '0);

  c_fill_guard_holds_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) guard_holds);

  c_two_hits_on_one_way :
  cover property (@(posedge clk) disable iff (!rst_n)
      data_read == '1 && data_way[0] == data_way[1]);

  c_fill_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) (fill_head_valid & fill_cancelled) != '0);

  c_tag_bank_conflict :
  cover property (@(posedge clk) disable iff (!rst_n) bank_conflict);

endmodule

bind mk_row_cache mk_row_cache_cov #(
    .PORTS(PORTS),
    .BANK_WIDTH(BANK_WIDTH),
    .WAY_WIDTH(WAY_WIDTH)
) u_mk_row_cache_cov (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_valid(lookup_valid),
    .lookup_bank({lookup_line[1].set.bank, lookup_line[0].set.bank}),
    .compare_valid(compare_valid),
    .hit(hit),
    .pending_match(pending_match),
    .output_valid(output_valid),
    .output_hit(output_hit),
    .data_read(data_read),
    .data_way(data_way),
    .fill_blocked(fill_blocked),
    .fill_hold(fill_hold),
    .fill_hold_bank(fill_hold_bank),
    .fill_head_valid(fill_head_valid),
    .fill_cancelled(fill_cancelled),
    .bank_conflict(bank_conflict)
);
