module mk_job_engine_slot
  import mk_pkg::*;
#(
    parameter int unsigned COUNT_WIDTH   = 3,
    parameter int unsigned CLOSED_WIDTH  = 4,
    parameter int unsigned FLAGGED_WIDTH = 4
) (
    input logic clk,
    input logic rst_n,

    // slot use
    input logic load,
    input logic release_slot,

    // events of this slot
    input logic [  COUNT_WIDTH-1:0] bags_sent,
    input logic [ CLOSED_WIDTH-1:0] bags_closed,
    input logic [  COUNT_WIDTH-1:0] bags_written,
    input logic [FLAGGED_WIDTH-1:0] rows_flagged,
    input logic                     stream_done,
    input logic                     index_error,
    input logic                     read_error,
    input logic                     offset_error,
    input logic                     array_error,
    input logic                     write_error,
    input logic                     software_abort,

    // state
    output logic    active,
    output logic    aborted,
    output logic    finished,
    output status_e status,
    output logic [31:0] flagged_rows,
    output logic [31:0] bags_written_count
);

  localparam int unsigned CHANGE_WIDTH = (COUNT_WIDTH > CLOSED_WIDTH ? COUNT_WIDTH : CLOSED_WIDTH) + 1;

  logic        [            31:0] bags_open;
  logic                           stream_ended;
  status_e                        abort_cause;
  status_e                        new_cause;
  logic                           write_failed;
  logic        [            32:0] flagged_sum;
  logic signed [CHANGE_WIDTH-1:0] bags_change;

  // first abort cause wins, simultaneous ones in a fixed order
  always_comb begin
    new_cause = STATUS_OK;
    if (index_error) new_cause = STATUS_INDEX_ERROR;
    else if (read_error) new_cause = STATUS_READ_ERROR;
    else if (offset_error) new_cause = STATUS_OFFSET_ERROR;
    else if (array_error) new_cause = STATUS_ARRAY_ERROR;
    else if (software_abort) new_cause = STATUS_ABORTED;
  end

  assign flagged_sum = {1'b0, flagged_rows} + 33'(rows_flagged);
  assign bags_change = signed'(CHANGE_WIDTH'(bags_sent)) - signed'(CHANGE_WIDTH'(bags_closed));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      abort_cause <= STATUS_OK;
    end else if (load) begin
      active <= 1'b1;
      abort_cause <= STATUS_OK;
    end else if (release_slot) begin
      active <= 1'b0;
      abort_cause <= STATUS_OK;
    end else if (active && abort_cause == STATUS_OK) begin
      abort_cause <= new_cause;
    end
  end

  // accounting
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bags_open <= '0;
      stream_ended <= 1'b0;
      write_failed <= 1'b0;
      flagged_rows <= '0;
      bags_written_count <= '0;
    end else if (load) begin
      bags_open <= '0;
      stream_ended <= 1'b0;
      write_failed <= 1'b0;
      flagged_rows <= '0;
      bags_written_count <= '0;
    end else begin
      bags_open <= bags_open + 32'(bags_change);
      stream_ended <= stream_ended || stream_done;
      write_failed <= write_failed || write_error;
      flagged_rows <= flagged_sum[32] ? '1 : flagged_sum[31:0];
      bags_written_count <= bags_written_count + 32'(bags_written);
    end
  end

  assign aborted  = active && abort_cause != STATUS_OK;
  assign finished = active && stream_ended && bags_open == '0;

  always_comb begin
    if (abort_cause != STATUS_OK) status = abort_cause;
    else if (write_failed) status = STATUS_WRITE_ERROR;
    else if (flagged_rows != '0) status = STATUS_OK_FLAGGED;
    else status = STATUS_OK;
  end

endmodule
