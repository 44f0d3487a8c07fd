module idl_tag_pipe_issue
  import idl_pkg::*;
  import idl_tag_pipe_pkg::*;
  import idl_rsv_store_pkg::*;
#(
    parameter int unsigned SETS = 1024,
    localparam int unsigned SetW = $clog2(SETS),
    localparam int unsigned TagW = LINE_ADDR_W - SetW,
    localparam int unsigned RowW = NUM_WAYS * (TagW + 2) + PLRU_W,
    localparam int unsigned EvictCountW = $clog2(RSV_ROW_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    // stage 4: the op, its outcome and its new row
    input logic                             s4_valid,
    input pipe_op_t                         s4_op,
    input set_idx_t                         s4_set,
    input pipe_decision_t                   s4_dec,
    input logic           [       RowW-1:0] s4_new_row,
    input logic                             s4_walk,
    input logic           [EvictCountW-1:0] s4_evict_count,
    // lock that a stage 4 op takes
    input logic           [ LOCK_IDX_W-1:0] s4_lock_idx,

    // lines of the reserve row written at stage 5, for a walker slot's write-backs
    input line_addr_t rsv_lines[RSV_ROW_ENTRIES],

    input mshr_idx_t mshr_alloc_idx,
    input wbb_idx_t  wbb_alloc_idx,
    input walk_wbb_t wbb_walk_idx,

    // stage 5
    output logic                             s5_valid,
    output pipe_op_t                         s5_op,
    output set_idx_t                         s5_set,
    output pipe_decision_t                   s5_dec,
    output logic           [       RowW-1:0] s5_row,
    output logic                             s5_row_write,
    output logic           [EvictCountW-1:0] s5_evict_count,

    // outcome of each walker slot
    output logic walk_result_valid,
    output logic walk_result_replay,
    output logic walk_evicting,

    // commands
    output logic                        da_valid,
    output da_cmd_t                     da_cmd,
    output logic                        mshr_valid,
    output mshr_cmd_t                   mshr_cmd,
    output logic                        wbb_valid,
    output wbb_alloc_t                  wbb_alloc,
    output logic                        wbb_merge,
    output wbb_idx_t                    wbb_merge_idx,
    output logic                        wbb_walk_valid,
    output logic       [RSV_ROW_ENTRIES-1:0] wbb_walk_mask,
    output line_addr_t [RSV_ROW_ENTRIES-1:0] wbb_walk_lines,
    output logic                        fill_done_valid,
    output mshr_idx_t                   fill_done_idx,
    output logic                        fill_done_installed,
    output logic                        fill_retry,
    output logic                        ack_valid,
    output slice_rsp_t                  ack,
    output logic       [NUM_EVENTS-1:0] event_pulse
);

  typedef struct packed {
    logic valid;
    logic dirty;
    logic [TagW-1:0] tag;
  } tag_entry_t;

  typedef struct packed {
    tag_entry_t [NUM_WAYS-1:0] way;
    logic [PLRU_W-1:0] plru;
  } tag_row_t;

  // the write-backs read the tags of the row, not its tree bits
  /* verilator lint_off UNUSEDSIGNAL */
  tag_row_t s5_tags;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s5_tags = tag_row_t'(s5_row);
  assign s5_row_write = s5_valid && s5_dec.row_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_evict_count <= '0;
    end else begin
      s5_evict_count <= (s4_valid && s4_walk && s4_dec.pass) ? s4_evict_count : '0;
    end
  end

  logic [LOCK_IDX_W-1:0] s5_lock_idx;

  always_ff @(posedge clk) begin
    s5_op       <= s4_op;
    s5_set      <= s4_set;
    s5_dec      <= s4_dec;
    s5_row      <= s4_new_row;
    s5_lock_idx <= s4_lock_idx;
  end

  // lines of the walker write-backs in stage 5
  line_addr_t [RSV_ROW_ENTRIES-1:0] s5_evict_lines;

  always_comb begin
    for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
      if (s5_op.walk.rsv_row) begin
        s5_evict_lines[e] = rsv_lines[e];
      end else if (e < NUM_WAYS) begin
        s5_evict_lines[e] = LINE_ADDR_W'({s5_tags.way[e%NUM_WAYS].tag, s5_set[SetW-1:0]});
      end else begin
        s5_evict_lines[e] = '0;
      end
    end
  end

  assign walk_result_valid = s5_valid && (s5_op.src == PSRC_WALK);
  assign walk_result_replay = s5_dec.replay;
  assign walk_evicting = s5_valid && (s5_evict_count != '0);

  assign wbb_walk_valid = walk_evicting;
  assign wbb_walk_mask = s5_dec.walk_evict;
  assign wbb_walk_lines = s5_evict_lines;

  // stage 5: issue
  always_comb begin
    da_valid = s5_valid && s5_dec.da_valid;
    da_cmd = '0;
    da_cmd.op = s5_dec.da_op;
    da_cmd.set = s5_dec.da_set_valid ? s5_dec.da_set : s5_set;
    da_cmd.way = s5_dec.da_way;
    da_cmd.move_set = s5_dec.da_move_set;
    da_cmd.move_way = s5_dec.da_move_way;
    da_cmd.line_clean = s5_dec.da_line_clean;
    da_cmd.lock_idx = s5_lock_idx;
    da_cmd.through = s5_dec.da_through;
    da_cmd.wbb = wbb_alloc_idx;
    da_cmd.evict_line = s5_dec.victim_line;
    da_cmd.walk_rsv = s5_op.walk.rsv_row;
    da_cmd.walk_mask = s5_dec.walk_evict;
    da_cmd.walk_wbb = wbb_walk_idx;
    da_cmd.req = s5_op.req;

    mshr_valid = s5_valid && s5_dec.mshr_valid;
    mshr_cmd.alloc = s5_dec.mshr_alloc;
    mshr_cmd.idx = s5_dec.mshr_alloc ? mshr_alloc_idx : s5_dec.mshr_idx;
    mshr_cmd.install = s5_dec.mshr_install;
    mshr_cmd.req = s5_op.req;

    wbb_valid = s5_valid && s5_dec.wbb_valid;
    wbb_alloc.line = s5_dec.wbb_line;
    wbb_alloc.data_valid = s5_dec.wbb_data_valid;
    wbb_alloc.poison = 1'b0;
    wbb_alloc.writeback = s5_dec.wbb_writeback;
    wbb_alloc.bucket = s5_op.req.bucket;
    wbb_alloc.retire_count = s5_dec.wbb_retire_count;
    wbb_alloc.strobe = s5_dec.wbb_strobe;
    wbb_alloc.data = s5_op.req.data;
    wbb_merge = s5_dec.wbb_merge;
    wbb_merge_idx = s5_dec.wbb_merge_idx;

    fill_done_valid = s5_valid && s5_dec.fill_done;
    fill_retry = s5_valid && s5_dec.fill_retry;
    fill_done_idx = s5_op.fill_idx;
    fill_done_installed = s5_dec.fill_installed;

    ack_valid = s5_valid && s5_dec.ack_valid;
    ack = '0;
    ack.rsp.kind = LRSP_WRITE;
    ack.rsp.port = s5_op.req.port;
    ack.rsp.txn = s5_op.req.txn;
    ack.bucket = s5_op.req.bucket;
    ack.retire = s5_dec.ack_retire;

    event_pulse = '0;
    event_pulse[EVT_DIRECT_HIT] = s5_valid && s5_dec.event_hit;
    event_pulse[EVT_MISS] = s5_valid && s5_dec.event_miss;
    event_pulse[EVT_EVICT] = s5_valid && s5_dec.event_evict;
    event_pulse[EVT_INDIRECT_HIT] = s5_valid && s5_dec.event_indirect;
    event_pulse[EVT_SWAP] = s5_valid && s5_dec.event_swap;
    event_pulse[EVT_MOVE] = s5_valid && s5_dec.event_move;
  end

endmodule
