module idl_data_array_chk
  import idl_pkg::*;
  import idl_data_array_pkg::*;
#(
    parameter int unsigned SETS = 1024,
    localparam int unsigned OutstandingW = $clog2(DA_QUEUE_DEPTH + 1) + 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      cmd_valid,
    input da_op_e                    cmd_op,
    input set_idx_t                  cmd_set,
    input set_idx_t                  cmd_move_set,
    input logic       [DA_BANKS-1:0] credit,
    input logic       [DA_BANKS-1:0] push,
    input logic       [DA_BANKS-1:0] issue_want,
    input logic       [DA_BANKS-1:0] issue_grant,
    input logic       [DA_BANKS-1:0] bank_rsp_valid,
    input logic       [DA_BANKS-1:0] bank_wbb_valid,
    input logic       [DA_BANKS-1:0] bank_merge_valid,
    input logic                      rsp_valid,
    input logic                      rsp_ready,
    input slice_rsp_t                rsp,
    input logic                      wbb_valid,
    input logic                      merge_valid,
    input logic       [DA_BANKS-1:0] bank_atomic_valid,
    input logic       [DA_BANKS-1:0] bank_atomic_writes,
    input logic                      atomic_out_valid
);

  // commands
  cmd_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cmd_valid));

  cmd_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> (32'(cmd_set) < SETS) &&
      ((cmd_op != DA_MOVE && cmd_op != DA_SWAP) || (32'(cmd_move_set) < SETS)));

  // queue entries against credits
  logic [DA_BANKS-1:0][OutstandingW-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int bank = 0; bank < DA_BANKS; bank++) begin
        outstanding[bank] <= outstanding[bank] + OutstandingW'(push[bank]) -
            OutstandingW'(credit[bank]);
      end
    end
  end

  for (genvar bank = 0; bank < DA_BANKS; bank++) begin : gen_bank_chk
    credit_within_depth :
    assert property (@(posedge clk) disable iff (!rst_n)
        outstanding[bank] <= OutstandingW'(DA_QUEUE_DEPTH));

    credit_for_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit[bank] |-> (outstanding[bank] != '0));

    grant_wanted :
    assert property (@(posedge clk) disable iff (!rst_n) issue_grant[bank] |-> issue_want[bank]);
  end

  // one command per output class and cycle
  one_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_rsp_valid));

  one_eviction :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_wbb_valid));

  one_merge_done :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_merge_valid));

  // the shared atomic unit serves one bank at a time, and its result lands in that bank's slot
  one_atomic_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_atomic_valid));

  atomic_result_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      bank_atomic_writes
  ) && (atomic_out_valid == (|bank_atomic_writes)));

  // answer handshake
  rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ));

  quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |=> !rsp_valid && !wbb_valid && !merge_valid && (credit == '0));

endmodule

bind idl_data_array idl_data_array_chk #(
    .SETS(SETS)
) u_data_array_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cmd_valid         (cmd_if.valid),
    .cmd_op            (cmd_if.cmd.op),
    .cmd_set           (cmd_if.cmd.set),
    .cmd_move_set      (cmd_if.cmd.move_set),
    .credit            (cmd_if.credit),
    .push              (push),
    .issue_want        (issue_want),
    .issue_grant       (issue_grant),
    .bank_rsp_valid    (bank_rsp_valid),
    .bank_wbb_valid    (bank_wbb_valid),
    .bank_merge_valid  (bank_merge_valid),
    .rsp_valid         (rsp_if.valid),
    .rsp_ready         (rsp_if.ready),
    .rsp               (rsp_if.rsp),
    .wbb_valid         (wbb_if.valid),
    .merge_valid       (merge_if.valid),
    .bank_atomic_valid (bank_atomic_valid),
    .bank_atomic_writes({gen_bank[1].u_bank.a_writes, gen_bank[0].u_bank.a_writes}),
    .atomic_out_valid  (atomic_out_valid)
);
