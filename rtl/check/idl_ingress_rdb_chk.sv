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
    input logic atomic_full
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

  atomic_room :
  assert property (@(posedge clk) disable iff (!rst_n) atomic_push |-> !atomic_full);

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
    .slot_release (slot_release),
    .release_slot (g_slot),
    .beat_fire    (beat_fire),
    .beat_ready   (beat_ready),
    .grant_idx    (grant_idx),
    .atomic_push  (atomic_push),
    .atomic_full  (atomic_full)
);
