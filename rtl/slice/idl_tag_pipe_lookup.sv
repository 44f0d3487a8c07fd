module idl_tag_pipe_lookup
  import idl_pkg::*;
  import idl_tag_pipe_pkg::*;
#(
    parameter  int unsigned SETS = 1024,
    localparam int unsigned SetW = $clog2(SETS),
    localparam int unsigned TagW = LINE_ADDR_W - SetW,
    localparam int unsigned RowW = NUM_WAYS * (TagW + 2) + PLRU_W
) (
    input logic clk,
    input logic rst_n,
    input logic powered,

    // stage 1: the granted op
    input logic     issue,
    input pipe_op_t s1_op,
    input set_idx_t s1_set,

    // partition masks, and the locked ways of the set in stage 3
    input  way_mask_t alloc_mask  [NUM_PARTITIONS],
    output set_idx_t  s3_set,
    input  way_mask_t s3_lock_ways,

    // stage 5: the row write, and the op that has issued but is not in the status vectors yet
    input logic                  s5_row_write,
    input set_idx_t              s5_set,
    input logic       [RowW-1:0] s5_row,
    input logic                  s5_valid,
    input line_addr_t            s5_line,
    input logic                  s5_line_effect,
    input logic                  s5_victim_valid,
    input line_addr_t            s5_victim_line,
    input logic                  s5_request_replay,
    input logic                  s5_from_new,

    // hazard sources
    // the status fields are read by the hazard unit
    input mshr_status_t [MSHR_ENTRIES-1:0] mshr_status,
    input line_status_t [ WBB_ENTRIES-1:0] wbb_status,
    input logic                            wbb_fresh_valid,
    input line_addr_t                      wbb_fresh_line,
    input logic                            wbb_fresh_walk,
    input logic                            table_search_hit,
    input logic                            table_s3_first,
    input logic                            lock_search_hit,

    // stages 2 and 3
    output logic                s2_valid,
    output pipe_op_t            s2_op,
    output set_idx_t            s2_set,
    output logic                s3_valid,
    output pipe_op_t            s3_op,
    output logic     [RowW-1:0] s3_row_fwd,
    output logic                s3_mshr_multi,

    // stage 4 registers
    output logic                           s4_valid,
    output pipe_op_t                       s4_op,
    output set_idx_t                       s4_set,
    output logic         [       RowW-1:0] s4_row,
    output way_mask_t                      s4_hit_vec,
    output way_t                           s4_hit_way,
    output fill_choice_t                   s4_choice,
    output logic                           s4_order_block,
    output logic                           s4_older_block,
    output logic                           s4_mshr_match,
    output mshr_idx_t                      s4_mshr_idx,
    output logic                           s4_mshr_read_ok,
    output logic                           s4_mshr_write_ok,
    output logic                           s4_wbb_match,
    output logic         [WBB_ENTRIES-1:0] s4_wbb_hit,
    output logic                           s4_wbb_fresh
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

  logic s2_override;
  tag_row_t s2_override_row;
  tag_row_t s3_row;
  way_mask_t s3_alloc_mask;
  tag_row_t s5_row_q;

  assign s5_row_q = tag_row_t'(s5_row);

  // normal tag rows
  logic [RowW-1:0] ram_rdata;

  idl_ram_1r1w #(
      .WIDTH(RowW),
      .DEPTH(SETS)
  ) u_tag_ram (
      .clk    (clk),
      .powered(powered),
      .ren    (issue),
      .raddr  (s1_set[SetW-1:0]),
      .rdata  (ram_rdata),
      .wen    (s5_row_write),
      .waddr  (s5_set[SetW-1:0]),
      .wdata  (s5_row)
  );

  // stage 2: tag row read
  tag_row_t s2_row;

  assign s2_row = s2_override ? s2_override_row : tag_row_t'(ram_rdata);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s2_valid <= issue;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
    end
  end

  // the RAM returns the old row for a read in the cycle of its write
  always_ff @(posedge clk) begin
    s2_op <= s1_op;
    s2_set <= s1_set;
    s2_override <= s5_row_write && (s5_set == s1_set);
    s2_override_row <= s5_row_q;
  end

  // The victim choice takes the partition mask a cycle early. Stage 4 reads the mask
  // again, and a fill whose choice no longer matches goes back to the MSHR.
  always_ff @(posedge clk) begin
    s3_op <= s2_op;
    s3_set <= s2_set;
    s3_alloc_mask <= alloc_mask[s2_op.req.part];
    s3_row <= (s5_row_write && (s5_set == s2_set)) ? s5_row_q : s2_row;
  end

  // stage 3: compare and hazard check
  tag_row_t s3_fwd;
  way_mask_t s3_hit_vec;
  logic s3_mshr_match;
  mshr_idx_t s3_mshr_idx;
  logic s3_mshr_read_ok;
  logic s3_mshr_write_ok;
  logic s3_wbb_match;
  logic [WBB_ENTRIES-1:0] s3_wbb_hit;
  logic s3_wbb_fresh;
  logic s3_older_block;
  logic s3_passes_s5;

  assign s3_fwd = (s5_row_write && (s5_set == s3_set)) ? s5_row_q : s3_row;
  assign s3_row_fwd = RowW'(s3_fwd);

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      s3_hit_vec[w] = s3_fwd.way[w].valid && (s3_fwd.way[w].tag == s3_op.req.line[LINE_ADDR_W-1:SetW]);
    end
  end

  idl_tag_pipe_hazard u_hazard (
      .line         (s3_op.req.line),
      .mshr_status  (mshr_status),
      .wbb_status   (wbb_status),
      .mshr_match   (s3_mshr_match),
      .mshr_idx     (s3_mshr_idx),
      .mshr_read_ok (s3_mshr_read_ok),
      .mshr_write_ok(s3_mshr_write_ok),
      .wbb_match    (s3_wbb_match),
      .wbb_hit      (s3_wbb_hit),
      .mshr_multi   (s3_mshr_multi)
  );

  // an allocation in stage 5 this cycle is not in the status vector yet
  assign s3_wbb_fresh = (wbb_fresh_valid && (wbb_fresh_line == s3_op.req.line)) || wbb_fresh_walk;

  // A request that replayed changed nothing but the replay table. A table entry behind it in
  // the pipe that is older, which every entry is against a new request, does not replay on it.
  assign s3_passes_s5 = s5_request_replay && (s3_op.src == PSRC_REPLAY) && (s5_from_new || table_s3_first);

  // the op in stage 5 has issued, but the status vectors show it only next cycle
  assign s3_older_block = s5_valid &&
      ((s5_line_effect && !s3_passes_s5 && (s5_line == s3_op.req.line)) ||
       (s5_victim_valid && (s5_victim_line == s3_op.req.line)));

  // victim of a fill and way of a hit
  way_mask_t s3_invalid_allowed;
  way_t s3_hit_way;
  fill_choice_t s3_choice;

  always_comb begin
    s3_hit_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (s3_hit_vec[w]) begin
        s3_hit_way = WAY_W'(w);
      end
    end
  end

  always_comb begin
    s3_choice.allowed = s3_alloc_mask & ~s3_lock_ways;
    for (int w = 0; w < NUM_WAYS; w++) begin
      s3_invalid_allowed[w] = s3_choice.allowed[w] && !s3_fwd.way[w].valid;
    end
    s3_choice.way = WAY_W'(plru_victim(s3_fwd.plru, s3_choice.allowed));
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (s3_invalid_allowed[w]) begin
        s3_choice.way = WAY_W'(w);
      end
    end
    s3_choice.valid = s3_fwd.way[s3_choice.way].valid;
    s3_choice.dirty = s3_fwd.way[s3_choice.way].dirty;
    s3_choice.line  = LINE_ADDR_W'({s3_fwd.way[s3_choice.way].tag, s3_set[SetW-1:0]});
    s3_choice.plru  = plru_touch(s3_fwd.plru, s3_choice.way);
  end

  // A swap op does not wait for requests of its line in the replay table. It moves the line
  // without serving anything, and a full swap queue keeps those requests from entering, so the
  // two would wait for each other.
  logic s3_table_block;

  assign s3_table_block = table_search_hit && (s3_op.src != PSRC_SWAP);

  always_ff @(posedge clk) begin
    s4_op <= s3_op;
    s4_set <= s3_set;
    s4_row <= s3_row_fwd;
    s4_hit_vec <= s3_hit_vec;
    s4_hit_way <= s3_hit_way;
    s4_choice <= s3_choice;
    s4_order_block <= s3_table_block || lock_search_hit || s3_older_block;
    s4_older_block <= s3_older_block;
    s4_mshr_match <= s3_mshr_match;
    s4_mshr_idx <= s3_mshr_idx;
    s4_mshr_read_ok <= s3_mshr_read_ok;
    s4_mshr_write_ok <= s3_mshr_write_ok;
    // A walker slot's last write-back leaves stage 5 as the op behind it reaches stage 4,
    // so the op sees that entry only as a fresh allocation at stage 3.
    s4_wbb_match <= s3_wbb_match || s3_wbb_fresh;
    s4_wbb_hit <= s3_wbb_hit;
    s4_wbb_fresh <= s3_wbb_fresh;
  end

endmodule
