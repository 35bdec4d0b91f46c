module mk_power_ctrl
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // q-channel
    input  logic qreqn,
    output logic qacceptn,
    output logic qdeny,
    output logic qactive,

    // activity
    input logic                   psel,
    input logic [POWER_UNITS-1:0] unit_busy,
    input logic [POWER_UNITS-1:0] unit_wake,
    input logic                   jobs_active,
    input logic                   axi_outstanding,
    input logic                   doorbell_pending,

    // clock enables and run control
    input  logic                   clock_gating_enable,
    output logic [POWER_UNITS-1:0] unit_enable,
    output logic                   running,
    output logic                   apb_hold
);

  localparam int unsigned IDLE_HOLD_CYCLES = 16;

  typedef enum logic [1:0] {
    Q_STOPPED = 2'd0,
    Q_RUN = 2'd1,
    Q_DENIED = 2'd2
  } q_state_e;

  q_state_e state;
  logic request_sync;
  logic work_pending;
  logic quiet;
  logic [POWER_UNITS-1:0][$clog2(IDLE_HOLD_CYCLES+1)-1:0] idle_count;

  // request synchronizer
  mk_sync_2ff #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) request_synchronizer (
      .clk(clk),
      .rst_n(rst_n),
      .async_in(qreqn),
      .sync_out(request_sync)
  );

  // quiescence condition
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      work_pending <= 1'b0;
    end else begin
      work_pending <= jobs_active | axi_outstanding | doorbell_pending | (|unit_busy);
    end
  end

  assign quiet = !work_pending && !jobs_active && !axi_outstanding && !doorbell_pending
      && !(|unit_busy) && !psel;

  // the psel term stays combinational so the clock request appears with the clock stopped
  assign qactive = psel | work_pending;

  // q-channel handshake
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= Q_STOPPED;
      qacceptn <= 1'b0;
      qdeny <= 1'b0;
    end else begin
      unique case (state)
        Q_STOPPED: begin
          if (request_sync) begin
            state <= Q_RUN;
            qacceptn <= 1'b1;
          end
        end
        Q_RUN: begin
          if (!request_sync) begin
            if (quiet) begin
              state <= Q_STOPPED;
              qacceptn <= 1'b0;
            end else begin
              state <= Q_DENIED;
              qdeny <= 1'b1;
            end
          end
        end
        Q_DENIED: begin
          if (request_sync) begin
            state <= Q_RUN;
            qdeny <= 1'b0;
          end
        end
        default: begin
          state <= Q_STOPPED;
          qacceptn <= 1'b0;
          qdeny <= 1'b0;
        end
      endcase
    end
  end

  assign running  = state != Q_STOPPED;
  assign apb_hold = state == Q_STOPPED;

  // Unit clock enables with idle hysteresis. The wake terms are the valid inputs of a unit, so they
  // enter the enable without a register and the unit is clocked at the edge that takes the transfer.
  // Reset opens every gate, because the unit registers reset synchronously.
  for (genvar unit = 0; unit < POWER_UNITS; unit++) begin : g_unit
    logic active;

    assign active = unit_busy[unit] || unit_wake[unit];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        idle_count[unit] <= '0;
      end else if (active || !running) begin
        idle_count[unit] <= '0;
      end else if (idle_count[unit] != IDLE_HOLD_CYCLES[$bits(idle_count[unit])-1:0]) begin
        idle_count[unit] <= idle_count[unit] + 1'b1;
      end
    end

    assign unit_enable[unit] = !rst_n || !clock_gating_enable || active
        || idle_count[unit] != IDLE_HOLD_CYCLES[$bits(
        idle_count[unit]
    )-1:0];
  end

endmodule
