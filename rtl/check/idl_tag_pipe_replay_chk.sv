module idl_tag_pipe_replay_chk
  import idl_pkg::*;
  import idl_tag_pipe_pkg::*;
#(
    parameter  int unsigned ENTRIES = 8,
    localparam int unsigned IdxW    = REPLAY_IDX_W,
    localparam int unsigned CountW  = $clog2(ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [ENTRIES-1:0] valid,
    input logic [ENTRIES-1:0] pending,
    input logic [ENTRIES-1:0] older[ENTRIES],
    input logic [ENTRIES-1:0] same[ENTRIES],
    input line_addr_t entry_line[ENTRIES],
    input logic [CountW-1:0] count,

    input logic insert_offer,
    input logic insert,
    input logic free_any,
    input logic requeue,
    input logic [IdxW-1:0] requeue_idx,
    input logic release_entry,
    input logic [IdxW-1:0] release_idx,
    input logic issue_valid,
    input logic issue_take,
    input logic [IdxW-1:0] issue_idx
);

  // entries: count, pending only on live entries, and a strict age order among them
  logic order_broken;
  logic same_broken;
  logic issue_jumps;

  always_comb begin
    order_broken = 1'b0;
    same_broken  = 1'b0;
    issue_jumps  = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (valid[i] && valid[j] && (i != j)) begin
          if (older[i][j] == older[j][i]) begin
            order_broken = 1'b1;
          end
          if (older[i][j] && (same[i][j] != (entry_line[i] == entry_line[j]))) begin
            same_broken = 1'b1;
          end
        end
      end
      if (valid[i] && pending[i] && older[i][issue_idx] &&
          (entry_line[i] == entry_line[issue_idx])) begin
        issue_jumps = 1'b1;
      end
    end
  end

  count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == $countones(valid));

  pending_live :
  assert property (@(posedge clk) disable iff (!rst_n) (pending & ~valid) == '0);

  age_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_broken);

  same_line_exact :
  assert property (@(posedge clk) disable iff (!rst_n) !same_broken);

  // the request RAM is written for every offer, so an insert without one would keep a stale word
  insert_offered :
  assert property (@(posedge clk) disable iff (!rst_n) insert |-> insert_offer);

  insert_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) insert |-> free_any);

  requeue_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      requeue |-> valid[requeue_idx] && !pending[requeue_idx]);

  release_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_entry |-> valid[release_idx] && !pending[release_idx]);

  // entries of one line issue in the order they came in
  same_line_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_take |-> !issue_jumps && valid[issue_idx] && pending[issue_idx]);

endmodule

bind idl_tag_pipe_replay idl_tag_pipe_replay_chk #(
    .ENTRIES(ENTRIES)
) u_replay_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid        (valid),
    .pending      (pending),
    .older        (older),
    .same         (same),
    .entry_line   (entry_line),
    .count        (count),
    .insert_offer (insert_offer),
    .insert       (insert),
    .free_any     (free_any),
    .requeue      (requeue),
    .requeue_idx  (requeue_idx),
    .release_entry(release_entry),
    .release_idx  (release_idx),
    .issue_valid  (issue_valid),
    .issue_take   (issue_take),
    .issue_idx    (issue_idx)
);
