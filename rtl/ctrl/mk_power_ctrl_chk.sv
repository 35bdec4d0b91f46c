module mk_power_ctrl_chk
  import mk_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   request_sync,
    input logic                   qacceptn,
    input logic                   qdeny,
    input logic                   qactive,
    input logic                   psel,
    input logic [POWER_UNITS-1:0] unit_busy,
    input logic                   jobs_active,
    input logic                   axi_outstanding,
    input logic                   doorbell_pending,
    input logic                   running,
    input logic                   apb_hold
);

  // q-channel protocol, with $past only over cycles out of reset
  logic was_running;

  always_ff @(posedge clk) was_running <= rst_n;

  accept_deny_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(!qacceptn && qdeny));

  accept_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      qacceptn
  ) && was_running |-> $past(
      !request_sync
  ));

  accept_released :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      qacceptn
  ) && was_running |-> $past(
      request_sync
  ));

  deny_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      qdeny
  ) && was_running |-> $past(
      !request_sync
  ));

  deny_released :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      qdeny
  ) && was_running |-> $past(
      request_sync
  ));

  // Acceptance is checked against the activity inputs themselves, not against the controller's
  // own quiet term, so that a term left out of that term shows here.
  logic inputs_idle;

  assign inputs_idle = !jobs_active && !axi_outstanding && !doorbell_pending && unit_busy == '0
      && !psel;

  accept_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      qacceptn
  ) && was_running |-> $past(
      inputs_idle
  ));

  // stopped holds the job engine and the apb port
  stopped_holds_run_and_apb :
  assert property (@(posedge clk) disable iff (!rst_n) !qacceptn |-> !running && apb_hold);

  // an apb access asks for the clock even while stopped
  clock_request_on_psel :
  assert property (@(posedge clk) disable iff (!rst_n) psel |-> qactive);

endmodule

bind mk_power_ctrl mk_power_ctrl_chk power_ctrl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .request_sync(request_sync),
    .qacceptn(qacceptn),
    .qdeny(qdeny),
    .qactive(qactive),
    .psel(psel),
    .unit_busy(unit_busy),
    .jobs_active(jobs_active),
    .axi_outstanding(axi_outstanding),
    .doorbell_pending(doorbell_pending),
    .running(running),
    .apb_hold(apb_hold)
);
