module mk_job_engine_completion
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable_rise,

    // completion ring
    input address_t        complete_base,
    input logic     [15:0] complete_mask,
    input logic     [32:0] complete_size,
    input seq_t            complete_head,

    // oldest window entry
    input  logic                         retire_done,
    input  seq_t                         retire_seq,
    input  status_e                      retire_status,
    input  logic    [INVALID_CAUSES-1:0] retire_cause,
    input  logic                         retire_irq,
    input  logic    [              31:0] retire_tag,
    input  logic    [              31:0] retire_flagged_rows,
    input  logic    [              31:0] retire_bags_written,
    output logic                         retire_write,
    output logic                         retire_drop,

    // descriptor read error
    input logic     fetch_error,
    input seq_t     fetch_error_seq,
    input address_t fetch_error_address,

    mk_axi_write_if.manager completion_write,
    mk_log_if.source        log,

    output logic halted,
    output seq_t complete_tail,
    output logic job_completed,
    output logic job_failed,
    output logic queue_halted,
    output logic outstanding,
    output logic log_busy
);

  localparam int unsigned MAX_COMPLETION_WRITES = 4;

  logic [32:0] retire_distance;
  logic awvalid;
  logic wvalid;
  address_t awaddr;
  completion_t record;
  logic [2:0] writes_outstanding;
  logic [1:0] response_write_pointer;
  logic [1:0] response_read_pointer;
  logic [1:0] response_flags[MAX_COMPLETION_WRITES];
  logic response_accept;
  logic response_error;
  logic response_failed;

  logic ring_log_valid;
  log_entry_t ring_log;
  logic retire_log_valid;
  log_entry_t retire_log;
  logic log_valid;
  log_entry_t log_entry;
  logic log_pending_valid;
  log_entry_t log_pending;

  // records in ring order
  assign retire_distance = {1'b0, retire_seq - complete_head};
  assign retire_write = !halted && retire_done && !awvalid && !wvalid
      && writes_outstanding < 3'(MAX_COMPLETION_WRITES) && retire_distance < complete_size;
  assign retire_drop = halted && retire_done;

  always_comb begin
    record = '0;
    record.seq = retire_seq;
    record.status = retire_status;
    record.invalid_cause = 8'(retire_cause);
    record.tag = retire_tag;
    record.flagged_rows = retire_flagged_rows;
    record.bags_written = retire_bags_written;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
    end else if (retire_write) begin
      awvalid <= 1'b1;
      wvalid  <= 1'b1;
    end else begin
      if (completion_write.awready) awvalid <= 1'b0;
      if (completion_write.wready) wvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_write) begin
      awaddr <= complete_base + address_t'({retire_seq[15:0] & complete_mask, 5'b0});
      completion_write.wdata <= CTL_DATA_WIDTH'(record);
    end
  end

  assign completion_write.awid = CTL_ID_COMPLETION;
  assign completion_write.awaddr = awaddr;
  assign completion_write.awlen = 8'd0;
  assign completion_write.awsize = 3'($clog2(CTL_BEAT_BYTES));
  assign completion_write.awburst = AXI_BURST_INCR;
  assign completion_write.awvalid = rst_n && awvalid;
  assign completion_write.wstrb = '1;
  assign completion_write.wlast = 1'b1;
  assign completion_write.wvalid = rst_n && wvalid;
  assign completion_write.bready = rst_n;

  // write responses
  assign response_accept = completion_write.bvalid && completion_write.bready;
  assign response_error = response_accept && completion_write.bresp[1] && !halted && !fetch_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_outstanding <= '0;
      response_write_pointer <= '0;
      response_read_pointer <= '0;
    end else begin
      writes_outstanding <= writes_outstanding + 3'(retire_write) - 3'(response_accept);
      response_write_pointer <= response_write_pointer + 2'(retire_write);
      response_read_pointer <= response_read_pointer + 2'(response_accept);
    end
  end

  always_ff @(posedge clk) begin
    if (retire_write) begin
      response_flags[response_write_pointer] <= {
        retire_status != STATUS_OK && retire_status != STATUS_OK_FLAGGED, retire_irq
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      complete_tail <= '0;
      job_completed <= 1'b0;
      job_failed <= 1'b0;
      queue_halted <= 1'b0;
      halted <= 1'b0;
      response_failed <= 1'b0;
    end else begin
      job_completed <= 1'b0;
      job_failed <= 1'b0;
      queue_halted <= fetch_error || response_error;
      if (enable_rise) begin
        complete_tail <= '0;
        halted <= 1'b0;
        response_failed <= 1'b0;
      end else begin
        if (fetch_error || response_error) halted <= 1'b1;
        if (response_accept && completion_write.bresp[1]) response_failed <= 1'b1;

        // A record issued before a halt and answered without error counts, as it is in the ring,
        // but none counts behind a record whose write failed.
        if (response_accept && !response_failed && !completion_write.bresp[1]) begin
          complete_tail <= complete_tail + 1'b1;
          job_completed <= response_flags[response_read_pointer][0];
          job_failed <= response_flags[response_read_pointer][1];
        end
      end
    end
  end

  assign outstanding = awvalid || wvalid || writes_outstanding != '0;

  // log entries
  always_comb begin
    ring_log_valid = fetch_error || response_error;
    ring_log = '0;
    ring_log.code = LOG_RING;
    ring_log.source = SOURCE_JOB_ENGINE;
    if (fetch_error) begin
      ring_log.seq = fetch_error_seq;
      ring_log.detail = 64'(fetch_error_address);
    end else begin
      ring_log.seq = complete_tail;
      ring_log.detail = 64'(complete_base + address_t'({complete_tail[15:0] & complete_mask, 5'b0}));
    end
  end

  always_comb begin
    retire_log_valid = 1'b0;
    retire_log = '0;
    retire_log.source = SOURCE_JOB_ENGINE;
    retire_log.seq = retire_seq;
    if (retire_status == STATUS_INVALID) begin
      retire_log_valid  = retire_write;
      retire_log.code   = LOG_INVALID;
      retire_log.detail = 64'(retire_cause);
    end else begin
      retire_log_valid = retire_write && retire_status inside {STATUS_ABORTED, STATUS_INDEX_ERROR,
          STATUS_READ_ERROR, STATUS_OFFSET_ERROR, STATUS_ARRAY_ERROR};
      retire_log.code = LOG_ABORT;
      retire_log.detail = 64'(retire_status);
    end
  end

  // a ring error and a record can meet once, so one entry of overflow is enough
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_valid <= 1'b0;
      log_pending_valid <= 1'b0;
    end else begin
      if (log_pending_valid) begin
        log_valid <= 1'b1;
        log_pending_valid <= ring_log_valid || retire_log_valid;
      end else begin
        log_valid <= ring_log_valid || retire_log_valid;
        log_pending_valid <= ring_log_valid && retire_log_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (log_pending_valid) begin
      log_entry   <= log_pending;
      log_pending <= ring_log_valid ? ring_log : retire_log;
    end else begin
      log_entry   <= ring_log_valid ? ring_log : retire_log;
      log_pending <= retire_log;
    end
  end

  assign log.valid = log_valid;
  assign log.entry = log_entry;
  assign log_busy  = log_valid || log_pending_valid;

endmodule
