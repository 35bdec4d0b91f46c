module mk_emb_cov
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,

    input logic m0_arvalid,
    input logic m0_arready,
    input logic m0_rvalid,
    input logic m0_rready,
    input logic m0_rlast,
    input logic m1_arvalid,
    input logic m1_arready,
    input logic m1_rvalid,
    input logic m1_rready,
    input logic m1_rlast,
    input logic [1:0] row_awvalid,
    input logic [1:0] row_awready,
    input logic [1:0] row_bvalid,
    input logic [1:0] row_bready,
    input logic [1:0] row_berror,
    input axi_id_t [1:0] row_awid,
    input address_t [1:0] row_awaddr,
    input logic [1:0][7:0] row_awlen,
    input axi_id_t [1:0] row_bid,

    input logic start_valid,
    input job_t start_job,

    input logic [JOB_SLOTS-1:0] index_error,
    input logic [JOB_SLOTS-1:0] offset_error,
    input logic [JOB_SLOTS-1:0] array_error,
    input logic [JOB_SLOTS-1:0] read_error,
    input logic [JOB_SLOTS-1:0] write_error,

    input logic table_write,
    input logic [TABLE_ID_WIDTH-1:0] table_written,
    input logic check_waiting,
    input logic [TABLE_ID_WIDTH-1:0] check_table
);

  import "DPI-C" function void mk_coverage_write();

  // The harness has its own main, so the data file is written here at the end of the run. The
  // file name comes from +verilator+coverage+file+.
  final mk_coverage_write();

  // bursts in flight per row manager
  logic [15:0] port0_bursts;
  logic [15:0] port1_bursts;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port0_bursts <= '0;
      port1_bursts <= '0;
    end else begin
      port0_bursts <= port0_bursts + 16'(m0_arvalid && m0_arready)
          - 16'(m0_rvalid && m0_rready && m0_rlast);
      port1_bursts <= port1_bursts + 16'(m1_arvalid && m1_arready)
          - 16'(m1_rvalid && m1_rready && m1_rlast);
    end
  end

  c_rows_on_both_ports :
  cover property (@(posedge clk) disable iff (!rst_n) port0_bursts != '0 && port1_bursts != '0);

  // row writes of scatter-add jobs
  logic [1:0][15:0] row_writes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_writes <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        row_writes[port] <= row_writes[port] + 16'(row_awvalid[port] && row_awready[port])
            - 16'(row_bvalid[port] && row_bready[port]);
      end
    end
  end

  // Bursts awaiting their responses, by port and id in issue order. A new burst is compared with
  // those of both ports as its address is taken.
  localparam int unsigned BURSTS_PER_ID = 8;
  localparam int unsigned BEAT_ADDRESS_WIDTH = ADDR_WIDTH - 6;

  typedef logic [$clog2(BURSTS_PER_ID)-1:0] burst_pointer_t;
  typedef logic [BEAT_ADDRESS_WIDTH-1:0] beat_address_t;

  logic [1:0][ROW_WRITE_IDS-1:0][BURSTS_PER_ID-1:0] burst_live;
  beat_address_t burst_first[2][ROW_WRITE_IDS][BURSTS_PER_ID];
  beat_address_t burst_last[2][ROW_WRITE_IDS][BURSTS_PER_ID];
  burst_pointer_t burst_write[2][ROW_WRITE_IDS];
  burst_pointer_t burst_read[2][ROW_WRITE_IDS];
  logic beat_shared_across_ports;
  logic beat_shared_in_port;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_live <= '0;
      beat_shared_across_ports <= 1'b0;
      beat_shared_in_port <= 1'b0;
      for (int port = 0; port < 2; port++) begin
        for (int id = 0; id < ROW_WRITE_IDS; id++) begin
          burst_write[port][id] <= '0;
          burst_read[port][id]  <= '0;
        end
      end
    end else begin
      beat_shared_across_ports <= 1'b0;
      beat_shared_in_port <= 1'b0;
      for (int port = 0; port < 2; port++) begin
        if (row_awvalid[port] && row_awready[port]) begin
          beat_address_t first;
          beat_address_t last;
          first = row_awaddr[port][ADDR_WIDTH-1:6];
          last  = first + beat_address_t'(row_awlen[port]);
          for (int other = 0; other < 2; other++) begin
            for (int id = 0; id < ROW_WRITE_IDS; id++) begin
              for (int burst = 0; burst < BURSTS_PER_ID; burst++) begin
                if (burst_live[other][id][burst] && first <= burst_last[other][id][burst] &&
                    burst_first[other][id][burst] <= last) begin
                  if (other == port) beat_shared_in_port <= 1'b1;
                  else beat_shared_across_ports <= 1'b1;
                end
              end
            end
          end
          burst_live[port][row_awid[port]][burst_write[port][row_awid[port]]] <= 1'b1;
          burst_first[port][row_awid[port]][burst_write[port][row_awid[port]]] <= first;
          burst_last[port][row_awid[port]][burst_write[port][row_awid[port]]] <= last;
          burst_write[port][row_awid[port]] <= burst_write[port][row_awid[port]] + 1'b1;
        end
        if (row_bvalid[port] && row_bready[port]) begin
          burst_live[port][row_bid[port]][burst_read[port][row_bid[port]]] <= 1'b0;
          burst_read[port][row_bid[port]] <= burst_read[port][row_bid[port]] + 1'b1;
        end
      end
    end
  end

  c_scatter_start :
  cover property (@(posedge clk) disable iff (!rst_n) start_valid && start_job.scatter);

  c_row_writes_on_both_ports :
  cover property (@(posedge clk) disable iff (!rst_n) row_writes[0] != '0 && row_writes[1] != '0);

  c_row_writes_share_beat_across_ports :
  cover property (@(posedge clk) disable iff (!rst_n) beat_shared_across_ports);

  c_row_writes_share_beat_in_port :
  cover property (@(posedge clk) disable iff (!rst_n) beat_shared_in_port);

  c_row_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) (row_bvalid & row_bready & row_berror) != '0);

  // reset
  // Taken at the edge into reset, because the counts in the power-on reset are still random.
  c_reset_with_reads_in_flight :
  cover property (@(posedge clk) rst_n && (port0_bursts != '0 || port1_bursts != '0) ##1 !rst_n);

  c_reset_with_row_writes_in_flight :
  cover property (@(posedge clk) rst_n && row_writes != '0 ##1 !rst_n);

  c_apb_access_first_cycle_after_reset :
  cover property (@(posedge clk) !rst_n ##1 rst_n && psel);

  // job errors
  c_index_error_abort :
  cover property (@(posedge clk) disable iff (!rst_n) index_error != '0);

  c_offset_error :
  cover property (@(posedge clk) disable iff (!rst_n) offset_error != '0);

  c_array_error :
  cover property (@(posedge clk) disable iff (!rst_n) array_error != '0);

  c_row_read_error_abort :
  cover property (@(posedge clk) disable iff (!rst_n) read_error != '0);

  c_output_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) write_error != '0);

  c_table_rewritten_for_posted_job :
  cover property (@(posedge clk) disable iff (!rst_n)
      table_write && check_waiting && check_table == table_written);

  // job shapes
  covergroup job_shape_cg with function sample (job_t shape);
    option.per_instance = 1;
    row_format: coverpoint shape.table_desc.format {
      bins fp32 = {FORMAT_FP32};
      bins fp16 = {FORMAT_FP16};
      bins bf16 = {FORMAT_BF16};
      bins int8 = {FORMAT_INT8};
      bins int4 = {FORMAT_INT4};
    }
    pool: coverpoint shape.pool {
      bins sum = {POOL_SUM};
      bins weighted_sum = {POOL_WEIGHTED_SUM};
      bins mean = {POOL_MEAN};
      bins max = {POOL_MAX};
    }
    output_format: coverpoint shape.output_format {
      bins fp32 = {OUTPUT_FP32}; bins fp16 = {OUTPUT_FP16}; bins bf16 = {OUTPUT_BF16};
    }
    index_width: coverpoint shape.index64 {bins bits32 = {1'b0}; bins bits64 = {1'b1};}
    range_rule: coverpoint shape.range_rule {bins zero = {RANGE_ZERO}; bins abort = {RANGE_ABORT};}
    dim: coverpoint shape.table_desc.dim {
      bins smallest = {8};
      bins below_one_word = {[9 : 63]};
      bins one_word = {64};
      bins several_words = {[65 : 1023]};
      bins largest = {1024};
    }
    cacheable: coverpoint shape.table_desc.cacheable {bins off = {1'b0}; bins on = {1'b1};}
    format_pool_output: cross row_format, pool, output_format;
  endgroup

  job_shape_cg job_shape = new();

  always_ff @(posedge clk) begin
    if (rst_n && start_valid) job_shape.sample(start_job);
  end

endmodule

bind mk_emb mk_emb_cov u_mk_emb_cov (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .m0_arvalid(m0_arvalid),
    .m0_arready(m0_arready),
    .m0_rvalid(m0_rvalid),
    .m0_rready(m0_rready),
    .m0_rlast(m0_rlast),
    .m1_arvalid(m1_arvalid),
    .m1_arready(m1_arready),
    .m1_rvalid(m1_rvalid),
    .m1_rready(m1_rready),
    .m1_rlast(m1_rlast),
    .row_awvalid({m1_awvalid, m0_awvalid}),
    .row_awready({m1_awready, m0_awready}),
    .row_bvalid({m1_bvalid, m0_bvalid}),
    .row_bready({m1_bready, m0_bready}),
    .row_berror({m1_bresp[1], m0_bresp[1]}),
    .row_awid({m1_awid, m0_awid}),
    .row_awaddr({m1_awaddr, m0_awaddr}),
    .row_awlen({m1_awlen, m0_awlen}),
    .row_bid({m1_bid, m0_bid}),
    .start_valid(jobs.start_valid),
    .start_job(jobs.job[jobs.start_slot]),
    .index_error(events_streamer.index_error),
    .offset_error(events_streamer.offset_error),
    .array_error(events_streamer.array_error),
    .read_error(events_port0.read_error | events_port1.read_error),
    .write_error(events_writer.write_error),
    .table_write(regs.table_block.table_write_enable),
    .table_written(regs.table_block.table_address),
    .check_waiting(job_engine.check_state == 2'd1 && job_engine.check_seq != job_engine.fetch_seq),
    .check_table(job_engine.check_descriptor[0][mk_pkg::TABLE_ID_WIDTH-1:0])
);
