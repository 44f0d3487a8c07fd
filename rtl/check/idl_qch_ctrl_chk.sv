module idl_qch_ctrl_chk (
    input logic clk,
    input logic rst_n,
    input logic qreqn,
    input logic qactive,
    input logic qacceptn,
    input logic qdeny,
    input logic stop_req,
    input logic running,
    input logic stopped,
    input logic stopped_decoded,
    input logic denied
);

  // controller side
  request_only_from_run :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      qreqn
  ) |-> $past(
      running && qacceptn && !qdeny && stop_req
  ));

  request_held_until_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qreqn) |-> $past(!qacceptn || qdeny));

  exit_only_from_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      qreqn
  ) && $past(
      !qacceptn
  ) |-> $past(
      stopped
  ));

  deny_answered_by_continue :
  assert property (@(posedge clk) disable iff (!rst_n) denied |=> qreqn);

  run_means_running :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> qreqn && qacceptn && !qdeny);

  active_while_powered :
  assert property (@(posedge clk) disable iff (!rst_n) !qactive |-> stopped && !qreqn);

  stopped_means_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) stopped && !qreqn |-> !qacceptn);

  stopped_flag_follows_state :
  assert property (@(posedge clk) disable iff (!rst_n) stopped == stopped_decoded);

  // power controller side, after the synchronizers
  no_accept_and_deny :
  assert property (@(posedge clk) disable iff (!rst_n) !(!qacceptn && qdeny));

  accept_only_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qacceptn) |-> !$past(qreqn, 2));

  exit_only_when_released :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qacceptn) |-> $past(qreqn, 2));

  deny_only_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) |-> !$past(qreqn, 2));

  deny_dropped_after_continue :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qdeny) |-> $past(qreqn, 2));

endmodule

bind idl_qch_ctrl idl_qch_ctrl_chk u_qch_ctrl_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .qreqn          (qreqn),
    .qactive        (qactive),
    .qacceptn       (qacceptn),
    .qdeny          (qdeny),
    .stop_req       (stop_req),
    .running        (running),
    .stopped        (stopped),
    .stopped_decoded((state == Q_STOPPED) || (state == Q_EXIT)),
    .denied         (denied)
);
