module idl_tag_pipe_walk
  import idl_pkg::*;
#(
    parameter int unsigned SETS = 1024,
    localparam int unsigned SetW = $clog2(SETS),
    localparam int unsigned TagW = LINE_ADDR_W - SetW,
    localparam int unsigned WaysW = NUM_WAYS * (TagW + 2),
    localparam int unsigned EvictCountW = $clog2(NUM_WAYS + 1),
    localparam int unsigned SlotEvictW = $clog2(RSV_ROW_ENTRIES + 1),
    localparam int unsigned BankCreditW = $clog2(DA_QUEUE_DEPTH + 1),
    localparam int unsigned GroupW = (SetW > 2) ? SetW - 2 : 1
) (
    input logic clk,
    input logic rst_n,

    // filter of the running walk
    input line_addr_t                   walk_base,
    input line_addr_t                   walk_limit,
    input logic       [NUM_BUCKETS-1:0] walk_buckets,

    // stage 3: the row's tags and the miss entries of the set
    input logic         [       WaysW-1:0] s3_ways,
    input logic         [        SetW-1:0] s3_set,
    input walk_filter_e                    s3_filter,
    // the flags of each entry are read, not the line's tag
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_status_t [MSHR_ENTRIES-1:0] mshr_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [MSHR_ENTRIES-1:0] install_flag,

    // stage 4: the forwarded row and the slot's outcome
    // the tags were filtered at stage 3
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [      WaysW-1:0] s4_ways,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [       SetW-1:0] s4_set,
    input logic                   s4_walk,
    input logic                   s4_rsv_row,
    input logic                   s4_pass,
    input logic                   s4_replay,
    input logic [    WBB_IDX_W:0] wbb_room,
    input logic [BankCreditW-1:0] bank_credit     [DA_BANKS],
    // write-backs of the slot, from its normal ways or its reserve row
    input logic [ SlotEvictW-1:0] slot_evict_count,

    // requests waiting for a write-back entry, whether the op at stage 4 is the oldest of
    // them, and whether it took one
    input logic requests_waiting,
    input logic request_first,
    input logic request_take,

    output way_mask_t                                    covered,
    output way_mask_t                                    evict,
    output logic      [EvictCountW-1:0]                  evict_count,
    output logic      [   DA_BANKS-1:0][EvictCountW-1:0] evict_bank,
    output logic                                         room_ok,
    output logic                                         mshr_busy,
    output logic      [    WBB_IDX_W:0]                  need,
    output logic      [    WBB_IDX_W:0]                  held,
    output logic      [    WBB_IDX_W:0]                  held_new,
    output logic                                         keep_oldest,

    // the set in stage 4 belongs to the group under the walk unit lock
    output logic unit_locked
);

  typedef struct packed {
    logic valid;
    logic dirty;
    logic [TagW-1:0] tag;
  } tag_entry_t;

  typedef tag_entry_t [NUM_WAYS-1:0] tag_ways_t;

  tag_ways_t s3_tags;
  tag_ways_t s4_tags;

  assign s3_tags = tag_ways_t'(s3_ways);
  assign s4_tags = tag_ways_t'(s4_ways);

  // filter at stage 3
  way_mask_t s3_filter_hit;
  logic s3_mshr_busy;
  way_mask_t s4_filter_hit;

  always_comb begin
    line_addr_t way_line;
    for (int w = 0; w < NUM_WAYS; w++) begin
      way_line = LINE_ADDR_W'({s3_tags[w].tag, s3_set});
      unique case (s3_filter)
        WFILT_RANGE: s3_filter_hit[w] = (way_line >= walk_base) && (way_line <= walk_limit);
        WFILT_BUCKET: s3_filter_hit[w] = walk_buckets[bucket_of(way_line)];
        default: s3_filter_hit[w] = 1'b1;
      endcase
    end
  end

  // The filter of each miss entry's line is registered a cycle ahead of its use. An entry keeps
  // its line from allocation until it is free, and it gathers for at least one cycle before it can
  // hold a slot back, so the registered filter is that of its present line whenever it counts. The
  // walk filter loads before the walk's first slot enters the pipe.
  logic [MSHR_ENTRIES-1:0] entry_in_range;
  logic [MSHR_ENTRIES-1:0] entry_in_buckets;

  always_ff @(posedge clk) begin
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      entry_in_range[i] <= (mshr_status[i].line >= walk_base) && (mshr_status[i].line <= walk_limit);
      entry_in_buckets[i] <= walk_buckets[bucket_of(mshr_status[i].line)];
    end
  end

  // A slot replays while a line of its set that the walk covers belongs to a miss entry
  // that has stopped gathering and installs, whose targets may still replay against it.
  // Entries of other lines never hold it back.
  always_comb begin
    logic entry_covered;
    s3_mshr_busy = 1'b0;
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      unique case (s3_filter)
        WFILT_RANGE: entry_covered = entry_in_range[i];
        WFILT_BUCKET: entry_covered = entry_in_buckets[i];
        default: entry_covered = 1'b1;
      endcase
      if (mshr_status[i].valid && !mshr_status[i].read_merge_ok && install_flag[i] && entry_covered &&
          (mshr_status[i].line[SetW-1:0] == s3_set)) begin
        s3_mshr_busy = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    s4_filter_hit <= s3_filter_hit;
    mshr_busy <= s3_mshr_busy;
  end

  // write-backs and their room at stage 4
  logic wbb_ok;
  logic slot_wbb_ok;

  assign slot_wbb_ok = (wbb_room >= (WBB_IDX_W + 1)'(slot_evict_count));

  always_comb begin
    evict_count = '0;
    evict_bank  = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      covered[w] = s4_tags[w].valid && s4_filter_hit[w] && !s4_rsv_row;
      evict[w]   = covered[w] && s4_tags[w].dirty;
      evict_count += EvictCountW'(evict[w]);
      evict_bank[w%DA_BANKS] += EvictCountW'(evict[w]);
    end
    wbb_ok  = (wbb_room >= (WBB_IDX_W + 1)'(evict_count));
    room_ok = wbb_ok;
    // the walk command takes one queue entry in each bank with a dirty way
    for (int b = 0; b < DA_BANKS; b++) begin
      if ((evict_bank[b] != '0) && (bank_credit[b] == '0)) begin
        room_ok = 1'b0;
      end
    end
  end

  // A slot that lacks write-back entries collects them as they free up, and other ops
  // may only take entries beyond those held for it. While other ops also replay for want
  // of an entry, freed entries go to the slot and to them in turn, so that neither a
  // stream of write-throughs nor the walk starves the other.
  logic [WBB_IDX_W:0] claim;
  logic request_turn;
  logic slot_waiting;
  logic claim_step;

  assign slot_waiting = (need != '0);
  assign claim_step   = slot_waiting && !request_turn && (claim < need) && (wbb_room > claim);

  // On the requests' turn the open entry is kept for the oldest waiting request in the
  // replay table, so that neither a new request nor a younger one takes it first. Once the
  // slot holds all it needs, one entry beyond them is kept for that request in the same way.
  assign keep_oldest  = slot_waiting && (claim >= need) && requests_waiting;

  always_comb begin
    held = '0;
    held_new = '0;
    if (slot_waiting) begin
      if (claim >= need) begin
        held = need;
        held_new = need;
      end else begin
        held = (request_turn && request_first) ? claim : claim + 1'b1;
        held_new = claim + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      need <= '0;
      claim <= '0;
      request_turn <= 1'b0;
    end else begin
      if (s4_walk) begin
        need <= (s4_replay && !slot_wbb_ok) ? (WBB_IDX_W + 1)'(slot_evict_count) : '0;
      end

      if (!slot_waiting || (s4_walk && !s4_replay)) begin
        claim <= '0;
        request_turn <= 1'b0;
      end else if (claim_step) begin
        claim <= claim + 1'b1;
        request_turn <= requests_waiting;
      end else if (request_turn && (request_take || !requests_waiting)) begin
        request_turn <= 1'b0;
      end
    end
  end

  // walk unit lock
  // From the stage 4 pass of the first normal-set slot of a fellow group until the pass of
  // its reserve-row slot, moves between the group's normal sets and its reserve row must
  // replay. Reserve storage reads unit_locked for its swaps and victim moves.
  logic unit_lock_valid;
  logic [GroupW-1:0] unit_lock_group;
  logic [GroupW-1:0] s4_group;
  logic s4_unit_first;

  // the member is the top two bits of the set, so a build of four sets or fewer has one group
  if (SetW > 2) begin : g_groups
    assign s4_group = s4_set[GroupW-1:0];
    assign s4_unit_first = !s4_rsv_row && (s4_set[SetW-1:GroupW] == '0);
  end else begin : g_one_group
    assign s4_group = '0;
    assign s4_unit_first = !s4_rsv_row && (s4_set == '0);
  end

  assign unit_locked = unit_lock_valid && (unit_lock_group == s4_group);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unit_lock_valid <= 1'b0;
      unit_lock_group <= '0;
    end else if (s4_walk && s4_pass) begin
      if (s4_rsv_row) begin
        unit_lock_valid <= 1'b0;
      end else if (s4_unit_first) begin
        unit_lock_valid <= 1'b1;
        unit_lock_group <= s4_group;
      end
    end
  end

endmodule
