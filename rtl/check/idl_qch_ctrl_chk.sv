module idl_qch_ctrl_chk (
    input logic clk,
    input logic rst_n,
    input logic qreqn,
    input logic qacceptn,
    input logic qdeny,
    input logic stopped
);

  // protocol rules seen from the controller
  accept_only_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qacceptn) |-> !$past(qreqn));

  no_accept_and_deny :
  assert property (@(posedge clk) disable iff (!rst_n) !(!qacceptn && qdeny));

  stopped_means_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) stopped && !qreqn |-> !qacceptn);

endmodule

bind idl_qch_ctrl idl_qch_ctrl_chk u_qch_ctrl_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .qreqn   (qreqn),
    .qacceptn(qacceptn),
    .qdeny   (qdeny),
    .stopped (stopped)
);
