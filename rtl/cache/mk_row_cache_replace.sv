module mk_row_cache_replace #(
    parameter int unsigned WAYS = mk_pkg::CACHE_WAYS,
    localparam int unsigned WAY_WIDTH = $clog2(WAYS)
) (
    input  logic [     WAYS-1:0] eligible,
    input  logic [     WAYS-1:0] empty,
    input  logic [     WAYS-2:0] plru,
    input  logic                 hit,
    input  logic [WAY_WIDTH-1:0] hit_way,
    output logic                 victim_valid,
    output logic [WAY_WIDTH-1:0] victim_way,
    output logic [     WAYS-2:0] plru_next
);

  // The tree is stored heap order, node n with children 2n+1 and 2n+2. A set bit points the next
  // victim at the upper half below the node.

  // an empty eligible way first, lowest index
  logic [WAYS-1:0] free;
  logic free_found;
  logic [WAY_WIDTH-1:0] free_way;

  assign free = eligible & empty;

  always_comb begin
    free_found = 1'b0;
    free_way   = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (free[way]) begin
        free_found = 1'b1;
        free_way   = WAY_WIDTH'(way);
      end
    end
  end

  // tree walk, turning away from a half with no eligible way
  logic [WAY_WIDTH-1:0] tree_way;

  always_comb begin
    int unsigned node;
    logic lower_eligible;
    logic upper_eligible;
    logic go_upper;
    node = 0;
    tree_way = '0;
    for (int level = 0; level < WAY_WIDTH; level++) begin
      lower_eligible = 1'b0;
      upper_eligible = 1'b0;
      for (int way = 0; way < WAYS; way++) begin
        if (WAY_WIDTH'(way) >> (WAY_WIDTH - level) == tree_way >> (WAY_WIDTH - level)) begin
          if (way[WAY_WIDTH-1-level]) upper_eligible |= eligible[way];
          else lower_eligible |= eligible[way];
        end
      end
      go_upper = plru[node] ? upper_eligible : !lower_eligible;
      tree_way[WAY_WIDTH-1-level] = go_upper;
      node = 2 * node + 1 + int'(go_upper);
    end
  end

  assign victim_valid = |eligible;
  assign victim_way   = free_found ? free_way : tree_way;

  // touch the hit or reserved way, pointing every node on its path at the other half
  logic [WAY_WIDTH-1:0] touched;

  assign touched = hit ? hit_way : victim_way;

  always_comb begin
    int unsigned node;
    plru_next = plru;
    node = 0;
    for (int level = 0; level < WAY_WIDTH; level++) begin
      plru_next[node] = !touched[WAY_WIDTH-1-level];
      node = 2 * node + 1 + int'(touched[WAY_WIDTH-1-level]);
    end
  end

endmodule
