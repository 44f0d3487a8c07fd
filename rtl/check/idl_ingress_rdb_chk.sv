module idl_ingress_rdb_chk
  import idl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [RDB_SLOTS-1:0] slot_free,
    input logic [RDB_SLOTS-1:0] slot_filled,
    input logic split_alloc,
    input logic slot_free_any,
    input rdb_slot_t split_slot,
    input logic fill_valid,
    input rdb_slot_t fill_slot,
    input logic slot_release,
    input rdb_slot_t release_slot,
    input logic beat_fire,
    input logic [RD_TXNS-1:0] beat_ready,
    input logic [RD_TXN_W-1:0] grant_idx,
    input logic atomic_push,
    input logic atomic_full,
    input logic atomic_in_valid,
    input logic atomic_queue_full,
    input logic [RD_TXNS-1:0] cur_valid,
    input logic [RD_TXNS-1:0] next_valid,
    input rdb_slot_t cur_slot[RD_TXNS],
    input rdb_slot_t next_slot[RD_TXNS],
    input rdb_slot_t last_slot[RD_TXNS],
    input rdb_slot_t first_slot[RD_TXNS],
    input logic [RD_TXNS-1:0] keep_first,
    input rdb_slot_t slot_next[RDB_SLOTS],
    input logic refill_q,
    input logic [RD_TXN_W-1:0] refill_txn_q,
    input logic g_change
);

  alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    split_alloc |-> slot_free_any && slot_free[split_slot]);

  // every line response lands in a reserved slot that holds no data yet
  fill_reserved_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_valid |-> !slot_free[fill_slot] && !slot_filled[fill_slot]);

  release_used_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_release |-> !slot_free[release_slot]
                     && (slot_filled[release_slot] || (fill_valid && (fill_slot == release_slot))));

  no_alloc_release_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
    split_alloc && slot_release |-> split_slot != release_slot);

  beat_from_ready_head :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire |-> beat_ready[grant_idx]);

  // the line after the current one is known, being looked up, or not yet requested
  for (genvar t = 0; t < RD_TXNS; t++) begin : g_txn
    rdb_slot_t cur;
    rdb_slot_t next;
    rdb_slot_t last;
    rdb_slot_t first;

    assign first = first_slot[t];
    assign cur   = cur_slot[t];
    assign next  = next_slot[t];
    assign last  = last_slot[t];

    // a wrap back on its first line has no line after it
    next_line_tracked :
    assert property (@(posedge clk) disable iff (!rst_n)
      cur_valid[t] && !next_valid[t] && !(refill_q && refill_txn_q == RD_TXN_W'(t))
      && !(keep_first[t] && cur == first) |-> cur == last);

    next_line_linked :
    assert property (@(posedge clk) disable iff (!rst_n)
      cur_valid[t] && next_valid[t] |-> slot_next[cur] == next && !slot_free[next]);
  end

  // the line after next is looked up before its transaction can change line again
  no_change_during_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_fire && refill_q && grant_idx == refill_txn_q |-> !g_change);

  atomic_room :
  assert property (@(posedge clk) disable iff (!rst_n) atomic_push |-> !atomic_full);

  // every atomic beat had its place reserved at its data beat
  atomic_reserved_room :
  assert property (@(posedge clk) disable iff (!rst_n) atomic_in_valid |-> !atomic_queue_full);

endmodule

bind idl_ingress_rdb idl_ingress_rdb_chk u_rdb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot_free    (slot_free),
    .slot_filled  (slot_filled),
    .split_alloc  (split_alloc),
    .slot_free_any(slot_free_any),
    .split_slot   (split_slot),
    .fill_valid   (fill_valid),
    .fill_slot    (fill_slot),
    .slot_release (release_q),
    .release_slot (release_slot_q),
    .beat_fire    (beat_fire),
    .beat_ready   (beat_ready),
    .grant_idx    (grant_idx),
    .atomic_push  (atomic_push),
    .atomic_full  (atomic_full),
    .atomic_in_valid(atomic_in_valid),
    .atomic_queue_full(atomic_queue_full),
    .cur_valid    (cur_valid),
    .next_valid   (next_valid),
    .cur_slot     (cur_slot),
    .next_slot    (next_slot),
    .last_slot    (last_slot),
    .first_slot   (first_slot),
    .keep_first   (keep_first),
    .slot_next    (slot_next),
    .refill_q     (refill_q),
    .refill_txn_q (refill_txn_q),
    .g_change     (g_change)
);
