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

    // job of this slot
    input logic                        scatter,
    input logic [BAG_NUMBER_WIDTH-1:0] bag_count,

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
    input logic [              1:0] port_done,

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
  logic        [             1:0] ports_done;
  logic        [            31:0] written_count;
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
      ports_done <= '0;
      flagged_rows <= '0;
      written_count <= '0;
    end else if (load) begin
      bags_open <= '0;
      stream_ended <= 1'b0;
      write_failed <= 1'b0;
      ports_done <= '0;
      flagged_rows <= '0;
      written_count <= '0;
    end else begin
      bags_open <= bags_open + 32'(bags_change);
      stream_ended <= stream_ended || stream_done;
      write_failed <= write_failed || write_error;
      ports_done <= ports_done | port_done;
      flagged_rows <= flagged_sum[32] ? '1 : flagged_sum[31:0];
      written_count <= written_count + 32'(bags_written);
    end
  end

  assign aborted  = active && abort_cause != STATUS_OK;
  // a scatter-add job writes no bags and ends once both ports have drained their row writes
  assign finished = active && stream_ended && (scatter ? ports_done == '1 : bags_open == '0);

  always_comb begin
    if (abort_cause != STATUS_OK) status = abort_cause;
    else if (write_failed) status = STATUS_WRITE_ERROR;
    else if (flagged_rows != '0) status = STATUS_OK_FLAGGED;
    else status = STATUS_OK;
  end

  // a scatter-add job reports every bag once it ran to its end, write errors included
  assign bags_written_count = !scatter ? written_count
      : abort_cause == STATUS_OK ? 32'(bag_count) : '0;

endmodule
