module idl_wbb_chk
  import idl_pkg::*;
#(
    parameter int unsigned ENTRIES = WBB_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    input logic               alloc_valid,
    input logic               alloc_merge,
    input wbb_idx_t           merge_idx,
    input logic [ENTRIES-1:0] open,
    input logic [ENTRIES-1:0] started,
    input logic               read_fire,
    input wbb_idx_t           read_idx,
    input logic [ENTRIES-1:0] read_blocked,
    input logic [WBB_IDX_W:0] free_count,
    input logic [ENTRIES-1:0] entry_valid,
    input logic [ENTRIES-1:0] usable,
    input logic [ENTRIES-1:0][$clog2(ENTRIES+1)-1:0] free_rank,
    input logic [ENTRIES-1:0][RSV_ROW_ENTRIES-1:0] rank_hot,
    input logic [ENTRIES-1:0] data_ready,
    input logic [ENTRIES-1:0] from_alloc,
    input logic [ENTRIES-1:0] entry_walk,
    input logic               walk_valid,
    input logic [RSV_ROW_ENTRIES-1:0] walk_mask,

    input logic     data_valid,
    input wbb_idx_t data_idx,

    input logic [NUM_MEM_PORTS-1:0] req_valid,
    input logic [NUM_MEM_PORTS-1:0] req_ready,
    input mem_req_t [NUM_MEM_PORTS-1:0] req
);

  alloc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_merge |-> free_count != '0);

  // a later write-through lands only in an entry that has not been read out
  merge_into_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_merge |-> open[merge_idx] && !started[merge_idx]);

  // a walker slot's write-backs take entries in a cycle of their own, all of them free
  walk_alloc_alone :
  assert property (@(posedge clk) disable iff (!rst_n) walk_valid |-> !alloc_valid);

  walk_alloc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid |-> 32'(free_count) >= $countones(walk_mask));

  walk_entries_closed :
  assert property (@(posedge clk) disable iff (!rst_n) (open & entry_walk & entry_valid) == '0);

  // an entry that takes a merge is not read out before the merged bytes are written
  merge_then_read_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_merge |-> !(read_fire && (read_idx == merge_idx)));

  merge_then_read_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_merge |=> !(read_fire && (read_idx == $past(merge_idx))));

  read_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> !read_blocked[read_idx]);

  // an entry freed by the memory port counts from the cycle after its valid flag drops
  free_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) == $countones(usable));

  usable_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (usable & entry_valid) == '0);

  // the registered ranks match the usable entries below each entry
  for (genvar i = 0; i < ENTRIES; i++) begin : g_rank
    logic [ENTRIES-1:0] below;

    assign below = usable & ENTRIES'((64'd1 << i) - 64'd1);

    free_rank_exact :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(free_rank[i]) == $countones(below));

    rank_hot_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        rank_hot[i] == ((32'(free_rank[i]) < RSV_ROW_ENTRIES) ?
        RSV_ROW_ENTRIES'(1) << free_rank[i] : '0));
  end

  data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid |-> entry_valid[data_idx] && !data_ready[data_idx] && !from_alloc[data_idx]);

  data_only_on_live :
  assert property (@(posedge clk) disable iff (!rst_n) (data_ready & ~entry_valid) == '0);

  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_port
    req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[p] && !req_ready[p] |=> req_valid[p] && $stable(
        req[p]
    ));

    req_on_its_port :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[p] |-> mem_port_of(
        req[p].line
    ) == mem_port_idx_t'(p) && req[p].op == MREQ_WRITE);

    // a write names no miss entry
    req_no_mshr :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[p] |-> req[p].mshr == '0);
  end

endmodule

bind idl_wbb idl_wbb_chk #(
    .ENTRIES(ENTRIES)
) u_wbb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_valid(alloc_if.valid),
    .alloc_merge(alloc_if.merge),
    .merge_idx  (alloc_if.merge_idx),
    .open       (alloc_if.open[ENTRIES-1:0]),
    .started    (started),
    .read_fire  (read_fire),
    .read_idx   (read_idx),
    .read_blocked(read_blocked),
    .free_count (free_count),
    .entry_valid(entry_valid),
    .usable     (usable),
    .free_rank  (free_rank),
    .rank_hot   (rank_hot),
    .data_ready (data_ready),
    .from_alloc (from_alloc),
    .entry_walk (entry_walk),
    .walk_valid (alloc_if.walk_valid),
    .walk_mask  (alloc_if.walk_mask),
    .data_valid (data_if.valid),
    .data_idx   (data_if.data.idx),
    .req_valid  (out_valid),
    .req_ready  (out_ready),
    .req        (out_req)
);
