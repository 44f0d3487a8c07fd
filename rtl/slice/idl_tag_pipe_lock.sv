module idl_tag_pipe_lock
  import idl_pkg::*;
  import idl_tag_pipe_pkg::*;
  import idl_rsv_store_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned SETS = 1024,
    localparam int unsigned IdxW = LOCK_IDX_W,
    localparam int unsigned SetW = $clog2(SETS),
    localparam int unsigned GroupW = (SetW > MEMBER_W) ? SetW - MEMBER_W : 1
) (
    input logic clk,
    input logic rst_n,

    // stage 3 search by line
    input  line_addr_t search_line,
    output logic       search_hit,

    // victim filter by set, at stage 3 for the choice and at stage 4 for its check
    input  set_idx_t  early_set,
    output way_mask_t early_locked_ways,
    input  set_idx_t  filter_set,
    output way_mask_t locked_ways,
    output way_mask_t waiting_ways,
    output logic      full,
    output logic      empty,

    // reserve entries of the group of the filter set that are locked
    output rsv_mask_t rsv_locked,

    // stage 3 check of the reserve location that a fill would place its victim in
    input  set_idx_t place_set,
    input  way_t     place_way,
    output logic     place_locked,

    // stage 4 lock of a clean line under a partial write or atomic, whose data array command
    // carries the index
    input  logic                  alloc,
    input  line_addr_t            alloc_line,
    input  set_idx_t              alloc_set,
    input  way_t                  alloc_way,
    output logic       [IdxW-1:0] alloc_idx,

    // merge report from the data array, which ends the lock that it names
    input logic                  merge_valid,
    input logic       [IdxW-1:0] merge_idx,
    input logic                  merge_replay,
    // the checker alone compares the report with its lock
    /* verilator lint_off UNUSEDSIGNAL */
    input line_addr_t            merge_line,
    input set_idx_t              merge_set,
    input way_t                  merge_way,
    /* verilator lint_on UNUSEDSIGNAL */

    // the re-run of a failed merge has passed stage 4
    input logic            release_entry,
    input logic [IdxW-1:0] release_idx
);

  logic [ENTRIES-1:0] valid;
  logic [ENTRIES-1:0] waiting_rerun;
  line_addr_t entry_line[ENTRIES];
  set_idx_t entry_set[ENTRIES];
  way_t entry_way[ENTRIES];
  logic [IdxW-1:0] free_idx;

  // group and member of a set; a build of four sets or fewer has one group
  // only the index bits of the set are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [GroupW-1:0] group_of(set_idx_t set);
    return (SetW > MEMBER_W) ? GroupW'(set[GroupW-1:0]) : '0;
  endfunction

  function automatic logic [MEMBER_W-1:0] member_of(set_idx_t set);
    return (SetW >= MEMBER_W) ? MEMBER_W'(set[SetW-1-:MEMBER_W]) : MEMBER_W'(set);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    rsv_locked = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (valid[i] && (entry_way[i] >= WAY_W'(NUM_WAYS)) && (group_of(
              entry_set[i]
          ) == group_of(
              filter_set
          ))) begin
        rsv_locked[{member_of(entry_set[i]), entry_way[i][RSV_ENTRY_W-MEMBER_W-1:0]}] = 1'b1;
      end
    end
  end

  always_comb begin
    search_hit = 1'b0;
    locked_ways = '0;
    waiting_ways = '0;
    early_locked_ways = '0;
    free_idx = '0;
    place_locked = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (valid[i] && (entry_line[i] == search_line)) begin
        search_hit = 1'b1;
      end
      if (valid[i] && (entry_set[i] == filter_set) && (entry_way[i] < WAY_W'(NUM_WAYS))) begin
        locked_ways[entry_way[i]]  = 1'b1;
        waiting_ways[entry_way[i]] = waiting_rerun[i];
      end
      if (valid[i] && (entry_set[i] == early_set) && (entry_way[i] < WAY_W'(NUM_WAYS))) begin
        early_locked_ways[entry_way[i]] = 1'b1;
      end
      if (valid[i] && (entry_set[i] == place_set) && (entry_way[i] == place_way)) begin
        place_locked = 1'b1;
      end
    end
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (!valid[i]) begin
        free_idx = IdxW'(i);
      end
    end
  end

  assign full = &valid;
  assign empty = (valid == '0);
  assign alloc_idx = free_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      waiting_rerun <= '0;
    end else begin
      if (merge_valid) begin
        if (merge_replay) begin
          waiting_rerun[merge_idx] <= 1'b1;
        end else begin
          valid[merge_idx] <= 1'b0;
        end
      end
      if (release_entry) begin
        valid[release_idx] <= 1'b0;
        waiting_rerun[release_idx] <= 1'b0;
      end
      if (alloc && !full) begin
        valid[free_idx] <= 1'b1;
        waiting_rerun[free_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc && !full) begin
      entry_line[free_idx] <= alloc_line;
      entry_set[free_idx]  <= alloc_set;
      entry_way[free_idx]  <= alloc_way;
    end
  end

endmodule
