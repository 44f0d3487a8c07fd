module idl_tag_pipe_lock_chk
  import idl_pkg::*;
  import idl_tag_pipe_pkg::*;
#(
    parameter  int unsigned ENTRIES = 4,
    localparam int unsigned IdxW    = LOCK_IDX_W
) (
    input logic clk,
    input logic rst_n,

    input logic       [ENTRIES-1:0] valid,
    input logic       [ENTRIES-1:0] waiting_rerun,
    input line_addr_t               entry_line   [ENTRIES],
    input set_idx_t                 entry_set    [ENTRIES],
    input way_t                     entry_way    [ENTRIES],

    input logic                  search_hit,
    input logic                  alloc,
    input line_addr_t            alloc_line,
    input logic                  full,
    input logic       [IdxW-1:0] alloc_idx,
    input logic                  merge_valid,
    input logic                  merge_replay,
    input logic       [IdxW-1:0] merge_idx,
    input line_addr_t            merge_line,
    input set_idx_t              merge_set,
    input way_t                  merge_way,
    input logic                  release_entry,
    input logic       [IdxW-1:0] release_idx
);

  // no line and no way held by two locks
  logic twice;
  logic alloc_dup;

  always_comb begin
    twice = 1'b0;
    alloc_dup = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (valid[i] && valid[j] && ((entry_line[i] == entry_line[j]) ||
                                     ((entry_set[i] == entry_set[j]) &&
                                      (entry_way[i] == entry_way[j])))) begin
          twice = 1'b1;
        end
      end
      if (valid[i] && (entry_line[i] == alloc_line)) begin
        alloc_dup = 1'b1;
      end
    end
  end

  no_line_locked_twice :
  assert property (@(posedge clk) disable iff (!rst_n) !twice);

  lock_of_a_free_line :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !full && !alloc_dup);

  waiting_only_on_live :
  assert property (@(posedge clk) disable iff (!rst_n) (waiting_rerun & ~valid) == '0);

  lock_in_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !valid[alloc_idx]);

  // a lock ends once: by its merge report, or by the re-run after a failed merge
  merge_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_valid |-> valid[merge_idx] && !waiting_rerun[merge_idx] &&
      !(release_entry && (release_idx == merge_idx)));

  // a report names the lock of its own line and way
  merge_names_own_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_valid |-> (entry_line[merge_idx] == merge_line) && (entry_set[merge_idx] == merge_set) &&
      (entry_way[merge_idx] == merge_way));

  rerun_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_entry |-> valid[release_idx] && waiting_rerun[release_idx]);

  merge_then_gone :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_valid && !merge_replay |=> !valid[$past(
      merge_idx
  )]);

  search_hits_live :
  assert property (@(posedge clk) disable iff (!rst_n) search_hit |-> (valid != '0));

endmodule

bind idl_tag_pipe_lock idl_tag_pipe_lock_chk #(
    .ENTRIES(ENTRIES)
) u_lock_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid        (valid),
    .waiting_rerun(waiting_rerun),
    .entry_line   (entry_line),
    .entry_set    (entry_set),
    .entry_way    (entry_way),
    .search_hit   (search_hit),
    .alloc        (alloc),
    .alloc_line   (alloc_line),
    .full         (full),
    .alloc_idx    (alloc_idx),
    .merge_valid  (merge_valid),
    .merge_replay (merge_replay),
    .merge_idx    (merge_idx),
    .merge_line   (merge_line),
    .merge_set    (merge_set),
    .merge_way    (merge_way),
    .release_entry(release_entry),
    .release_idx  (release_idx)
);
