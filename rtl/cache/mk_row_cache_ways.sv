module mk_row_cache_ways #(
    parameter int unsigned WAYS = mk_pkg::CACHE_WAYS
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic [WAYS-1:0] way_enable,
    input  logic [WAYS-1:0] pending_ways,
    input  logic            pipeline_empty,
    output logic [WAYS-1:0] enabled,
    output logic [WAYS-1:0] reservable,
    output logic            hold_lookups,
    output logic            clear,
    output logic [WAYS-1:0] clear_ways,
    output logic            busy
);

  typedef enum logic [1:0] {
    CHANGE_IDLE,
    CHANGE_WAIT_FILLS,
    CHANGE_DRAIN
  } change_e;

  change_e state;
  logic [WAYS-1:0] retiring;
  logic [WAYS-1:0] turning_off;

  assign turning_off = enabled & ~way_enable;

  // reservations stop in the cycle the mask drops a way
  assign reservable = enabled & way_enable & ~retiring;
  assign hold_lookups = state == CHANGE_DRAIN;
  assign clear = state == CHANGE_DRAIN && pipeline_empty;
  assign clear_ways = retiring;
  assign busy = state != CHANGE_IDLE || enabled != way_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CHANGE_IDLE;
      enabled <= '1;
      retiring <= '0;
    end else begin
      case (state)
        CHANGE_IDLE: begin
          enabled <= enabled | way_enable;
          if (turning_off != '0) begin
            retiring <= turning_off;
            state <= CHANGE_WAIT_FILLS;
          end
        end
        CHANGE_WAIT_FILLS: begin
          if ((pending_ways & retiring) == '0) state <= CHANGE_DRAIN;
        end
        default: begin
          if (pipeline_empty) begin
            enabled <= enabled & ~retiring;
            retiring <= '0;
            state <= CHANGE_IDLE;
          end
        end
      endcase
    end
  end

endmodule
