module mk_regs_table
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // apb access of one descriptor word
    input  logic                      capture,
    input  logic [TABLE_ID_WIDTH-1:0] table_index,
    input  logic [               2:0] table_word,
    input  logic [              31:0] write_data,
    input  logic [              31:0] write_mask,
    input  logic                      write,
    input  logic                      read_entry,
    input  logic                      merge_entry,
    input  logic                      write_entry,
    output logic                      access_write,
    output logic [              31:0] read_word,
    output logic                      snapshot_pending,

    // snapshots for the job engine
    mk_table_if.regs table_port
);

  logic table_enable;
  logic table_write_enable;
  logic [TABLE_ID_WIDTH-1:0] table_address;
  table_desc_t table_read_data;
  table_desc_t table_merged;
  logic [TABLE_ID_WIDTH-1:0] access_table;
  logic [2:0] access_word;
  logic [31:0] access_data;
  logic [31:0] access_mask;

  // table descriptor words
  function automatic logic [31:0] table_word_value(table_desc_t entry, logic [2:0] word);
    unique case (word)
      3'(TABLE_WORD_BASE_LO): return entry.base[31:0];
      3'(TABLE_WORD_BASE_HI): return 32'(entry.base[ADDR_WIDTH-1:32]);
      3'(TABLE_WORD_ROWS_LO): return entry.rows[31:0];
      3'(TABLE_WORD_ROWS_HI): return 32'(entry.rows[ROW_COUNT_WIDTH-1:32]);
      3'(TABLE_WORD_SHAPE): return {5'b0, entry.dim, entry.pitch};
      3'(TABLE_WORD_FORMAT): return {23'b0, entry.cacheable, 5'b0, entry.format};
      3'(TABLE_WORD_MOMENTUM_LO): return entry.momentum_base[31:0];
      3'(TABLE_WORD_MOMENTUM_HI): return 32'(entry.momentum_base[ADDR_WIDTH-1:32]);
      default: return '0;
    endcase
  endfunction

  function automatic table_desc_t table_word_merge(table_desc_t entry, logic [2:0] word,
                                                   logic [31:0] data, logic [31:0] mask);
    logic [31:0] merged;
    table_desc_t result;
    merged = (table_word_value(entry, word) & ~mask) | (data & mask);
    result = entry;
    unique case (word)
      3'(TABLE_WORD_BASE_LO): result.base[31:0] = merged;
      3'(TABLE_WORD_BASE_HI): result.base[ADDR_WIDTH-1:32] = merged[ADDR_WIDTH-33:0];
      3'(TABLE_WORD_ROWS_LO): result.rows[31:0] = merged;
      3'(TABLE_WORD_ROWS_HI): result.rows[ROW_COUNT_WIDTH-1:32] = merged[ROW_COUNT_WIDTH-33:0];
      3'(TABLE_WORD_SHAPE): begin
        result.pitch = merged[PITCH_WIDTH-1:0];
        result.dim   = merged[16+:DIM_WIDTH];
      end
      3'(TABLE_WORD_FORMAT): begin
        result.format    = row_format_e'(merged[2:0]);
        result.cacheable = merged[8];
      end
      3'(TABLE_WORD_MOMENTUM_LO): result.momentum_base[31:0] = merged;
      3'(TABLE_WORD_MOMENTUM_HI): begin
        result.momentum_base[ADDR_WIDTH-1:32] = merged[ADDR_WIDTH-33:0];
      end
      default: ;
    endcase
    return result;
  endfunction

  // table access registers
  always_ff @(posedge clk) begin
    if (capture) begin
      access_table <= table_index;
      access_word  <= table_word;
      access_data  <= write_data;
      access_mask  <= write_mask;
      access_write <= write;
    end
    if (merge_entry)
      table_merged <= table_word_merge(table_read_data, access_word, access_data, access_mask);
  end

  // table ram port, snapshot reads first
  always_comb begin
    table_enable = 1'b0;
    table_write_enable = 1'b0;
    table_address = access_table;
    if (table_port.request_valid) begin
      table_enable  = 1'b1;
      table_address = table_port.request_table;
    end else if (read_entry) begin
      table_enable = 1'b1;
    end else if (write_entry) begin
      table_enable = 1'b1;
      table_write_enable = 1'b1;
    end
  end

  // The macro draws clock power on every edge, enabled or not, so its clock runs only for an
  // access. Everything else here stays on the free-running clock.
  logic table_clk;

  mk_clock_gate table_gate (
      .clk(clk),
      .enable(table_enable),
      .test_enable(1'b0),
      .gated_clk(table_clk)
  );

  mk_ram_1rw #(
      .DEPTH(TABLE_COUNT),
      .WIDTH(TABLE_DESC_WIDTH)
  ) table_ram (
      .clk(table_clk),
      .enable(table_enable),
      .write_enable(table_write_enable),
      .address(table_address),
      .write_data(table_merged),
      .read_data(table_read_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_port.response_valid <= 1'b0;
    end else begin
      table_port.response_valid <= table_port.request_valid;
    end
  end

  assign table_port.request_ready = rst_n;
  assign table_port.response = table_read_data;

  assign read_word = table_word_value(table_read_data, access_word);
  assign snapshot_pending = table_port.request_valid;

endmodule
