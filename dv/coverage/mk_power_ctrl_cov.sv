module mk_power_ctrl_cov (
    input logic clk,
    input logic rst_n,
    input logic [1:0] state,
    input logic request_sync,
    input logic quiet,
    input logic psel
);

  localparam logic [1:0] STATE_STOPPED = 2'd0;
  localparam logic [1:0] STATE_RUN = 2'd1;

  logic has_run;

  always_ff @(posedge clk) begin
    if (!rst_n) has_run <= 1'b0;
    else if (state == STATE_RUN) has_run <= 1'b1;
  end

  c_qchannel_accept :
  cover property (@(posedge clk) disable iff (!rst_n) state == STATE_RUN && !request_sync && quiet);

  c_qchannel_deny :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == STATE_RUN && !request_sync && !quiet);

  c_apb_access_while_stopped :
  cover property (@(posedge clk) disable iff (!rst_n) has_run && state == STATE_STOPPED && psel);

  c_qchannel_request_meets_apb_access :
  cover property (@(posedge clk) disable iff (!rst_n) state == STATE_RUN && !request_sync && psel);

endmodule

bind mk_power_ctrl mk_power_ctrl_cov u_mk_power_ctrl_cov (
    .clk(clk),
    .rst_n(rst_n),
    .state(state),
    .request_sync(request_sync),
    .quiet(quiet),
    .psel(psel)
);
