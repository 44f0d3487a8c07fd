module idl_rsv_store
  import idl_pkg::*;
  import idl_rsv_store_pkg::*;
#(
    parameter  int unsigned SETS   = 1024,
    localparam int unsigned SetW   = $clog2(SETS),
    localparam int unsigned TagW   = LINE_ADDR_W - SetW,
    localparam int unsigned Groups = (SETS > GROUP_SETS) ? SETS / GROUP_SETS : 1,
    localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic powered,

    // stage 1: row read, and its set at stage 2
    input  logic     read_en,
    input  set_idx_t read_set,
    output set_idx_t s2_set,

    // stage 3: compare, and the lines of the row as read and whether stage 5 replaces them
    input  line_addr_t s3_line,
    output line_addr_t s3_lines    [RSV_ROW_ENTRIES],
    output logic       s3_forward,
    output set_idx_t   s3_place_set,
    output way_t       s3_place_way,

    // stage 4: outcome, and whether the op passes with it
    input  logic         s4_valid,
    input  rsv_request_t s4_request,
    output rsv_plan_t    s4_plan,
    input  logic         s4_commit,

    // stage 5: row write, and the lines of the row for a walker slot's write-backs
    output logic       s5_write,
    output line_addr_t s5_lines[RSV_ROW_ENTRIES]
);

  typedef struct packed {
    logic valid;
    logic dirty;
    logic [MEMBER_W-1:0] member;
    logic [TagW-1:0] tag;
  } rsv_tag_t;

  typedef struct packed {
    rsv_tag_t [RSV_ROW_ENTRIES-1:0] entry;
    logic [RSV_PLRU_W-1:0] plru;
  } rsv_row_t;

  localparam int unsigned RowW = $bits(rsv_row_t);
  localparam int unsigned RamDepth = (Groups > 1) ? Groups : 2;

  typedef logic [GroupW-1:0] group_t;

  // set fields
  // the helpers read only some bits of their arguments
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic group_t group_of(set_idx_t set);
    return (Groups > 1) ? group_t'(set[GroupW-1:0]) : '0;
  endfunction

  function automatic logic [MEMBER_W-1:0] member_of(line_addr_t line);
    return line[SetW-1-:MEMBER_W];
  endfunction

  function automatic line_addr_t entry_line(rsv_tag_t entry, group_t group);
    return (LINE_ADDR_W'(entry.tag) << SetW) | (LINE_ADDR_W'(entry.member) << (SetW - MEMBER_W)) |
        LINE_ADDR_W'(group);
  endfunction

  // entry e of a group lives in the set whose member is e[3:2], way 12 + e[1:0]
  function automatic set_idx_t entry_set(rsv_entry_t entry, group_t group);
    return (set_idx_t'(entry[RSV_ENTRY_W-1-:MEMBER_W]) << (SetW - MEMBER_W)) | set_idx_t'(group);
  endfunction

  function automatic way_t entry_way(rsv_entry_t entry);
    return way_t'(NUM_WAYS) + way_t'(entry[RSV_ENTRY_W-MEMBER_W-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // stage registers
  // the valid bits are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic s2_valid;
  logic s3_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s2_override;
  rsv_row_t s2_override_row;

  set_idx_t s3_set;
  rsv_row_t s3_row;
  logic s3_same_group;

  set_idx_t s4_set;
  rsv_row_t s4_row;
  rsv_mask_t s4_hit_vec;
  rsv_entry_t s4_hit_entry;
  rsv_entry_t s4_place_entry;

  logic s5_write_q;
  group_t s5_group;
  rsv_row_t s5_row;

  group_t s1_group;
  group_t s2_group;
  group_t s3_group;
  group_t s4_group;

  assign s1_group = group_of(read_set);
  assign s2_group = group_of(s2_set);
  assign s3_group = group_of(s3_set);
  assign s4_group = group_of(s4_set);
  assign s5_write = s5_write_q;

  // reserve tag rows
  logic [RowW-1:0] ram_rdata;
  logic [$clog2(RamDepth)-1:0] ram_raddr;
  logic [$clog2(RamDepth)-1:0] ram_waddr;

  assign ram_raddr = ($clog2(RamDepth))'(s1_group);
  assign ram_waddr = ($clog2(RamDepth))'(s5_group);

  idl_ram_1r1w #(
      .WIDTH(RowW),
      .DEPTH(RamDepth)
  ) u_row_ram (
      .clk    (clk),
      .powered(powered),
      .ren    (read_en),
      .raddr  (ram_raddr),
      .rdata  (ram_rdata),
      .wen    (s5_write_q),
      .waddr  (ram_waddr),
      .wdata  (RowW'(s5_row))
  );

  // stage 2: row read
  // the RAM returns the old row for a read in the cycle of its write
  rsv_row_t s2_row;

  assign s2_row = s2_override ? s2_override_row : rsv_row_t'(ram_rdata);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s2_valid <= read_en;
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_set <= read_set;
    s2_override <= s5_write_q && (s5_group == s1_group);
    s2_override_row <= s5_row;
    s3_set <= s2_set;
    s3_row <= (s5_write_q && (s5_group == s2_group)) ? s5_row : s2_row;
    s3_same_group <= (s4_group == s2_group);
  end

  // stage 3: compare, free entry and LRU entry
  rsv_row_t   s3_row_fwd;
  rsv_mask_t  s3_hit_vec;
  rsv_mask_t  s3_free_vec;
  rsv_entry_t s3_hit_entry;
  rsv_entry_t s3_place_entry;

  // The groups of stages 4 and 2 are compared a cycle ahead, as they move on to stages 5 and 3
  // together, so that the forward select comes from flip-flops.
  assign s3_forward = s5_write_q && s3_same_group;
  assign s3_row_fwd = s3_forward ? s5_row : s3_row;

  always_comb begin
    for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
      s3_hit_vec[e] = s3_row_fwd.entry[e].valid && (s3_row_fwd.entry[e].member == member_of(s3_line)
          ) && (s3_row_fwd.entry[e].tag == s3_line[LINE_ADDR_W-1:SetW]);
      s3_free_vec[e] = !s3_row_fwd.entry[e].valid;
      s3_lines[e] = entry_line(s3_row.entry[e], s3_group);
    end
  end

  always_comb begin
    s3_hit_entry   = '0;
    s3_place_entry = rsv_plru_victim(s3_row_fwd.plru);
    for (int e = RSV_ROW_ENTRIES - 1; e >= 0; e--) begin
      if (s3_hit_vec[e]) begin
        s3_hit_entry = RSV_ENTRY_W'(e);
      end
      if (s3_free_vec[e]) begin
        s3_place_entry = RSV_ENTRY_W'(e);
      end
    end
  end

  assign s3_place_set = entry_set(s3_place_entry, s3_group);
  assign s3_place_way = entry_way(s3_place_entry);

  always_ff @(posedge clk) begin
    s4_set <= s3_set;
    s4_row <= s3_row_fwd;
    s4_hit_vec <= s3_hit_vec;
    s4_hit_entry <= s3_hit_entry;
    s4_place_entry <= s3_place_entry;
  end

  // stage 4: plan
  // The compare ran a cycle before the op ahead wrote the row, so an op behind a write of
  // its group replays. A fill replays only when it would move its victim.
  logic s4_stale;
  logic s4_hit;
  logic s4_may_move;
  rsv_tag_t s4_victim;
  logic s4_hit_dirty;
  rsv_tag_t s4_place_tag;
  rsv_row_t s4_new_row;

  assign s4_stale = s5_write_q && (s5_group == s4_group);
  assign s4_hit = (s4_hit_vec != '0);
  assign s4_hit_dirty = s4_row.entry[s4_hit_entry].dirty;
  assign s4_place_tag = s4_row.entry[s4_place_entry];
  assign s4_may_move = s4_request.alloc_ok && s4_request.victim_ok &&
      (!s4_request.victim_valid || s4_request.enable);

  always_comb begin
    s4_victim.valid = 1'b1;
    s4_victim.dirty = s4_request.victim_dirty;
    s4_victim.member = member_of(s4_request.victim_line);
    s4_victim.tag = s4_request.victim_line[LINE_ADDR_W-1:SetW];
  end

  always_comb begin
    s4_plan = '0;
    s4_new_row = s4_row;
    s4_plan.entry = s4_hit_entry;
    s4_plan.entry_dirty = s4_hit_dirty;

    unique case (s4_request.op)
      // a request is served where the line is and only marks it dirty, and a swap op that
      // follows an indirect hit moves the line into the normal set
      RSV_OP_LOOKUP: begin
        s4_plan.indirect_hit = s4_hit && !s4_request.normal_hit;
        s4_plan.swap_wanted  = s4_plan.indirect_hit && s4_may_move;
        if (s4_stale) begin
          s4_plan.replay = 1'b1;
        end else if (s4_plan.indirect_hit && s4_request.write && !s4_hit_dirty) begin
          s4_plan.row_write = 1'b1;
          s4_new_row.entry[s4_hit_entry].dirty = 1'b1;
        end
      end

      RSV_OP_SWAP: begin
        s4_plan.indirect_hit = s4_hit && !s4_request.normal_hit;
        if (s4_stale) begin
          s4_plan.replay = 1'b1;
        end else if (s4_plan.indirect_hit && s4_may_move) begin
          if (s4_request.unit_locked) begin
            s4_plan.replay = 1'b1;
          end else if (!s4_request.victim_valid) begin
            s4_plan.move = RSV_MOVE_TO_INVALID;
            s4_plan.row_write = 1'b1;
            s4_new_row.entry[s4_hit_entry] = '0;
          end else begin
            s4_plan.move = RSV_MOVE_SWAP;
            s4_plan.row_write = 1'b1;
            s4_new_row.entry[s4_hit_entry] = s4_victim;
            s4_new_row.plru = rsv_plru_touch(s4_row.plru, s4_hit_entry);
          end
        end
      end

      // A fill with a valid victim first frees the LRU entry of a full row, then moves the
      // victim into a free entry, and installs once its way is free. Each step is one data
      // array command, and the fill is presented again after each. Under the walk unit lock
      // the victim leaves the cache instead, because the walk's slot of this set may be
      // waiting for the fill's miss entry.
      RSV_OP_INSTALL: begin
        s4_plan.entry = s4_place_entry;
        if (s4_request.victim_valid && s4_request.enable && !s4_request.unit_locked) begin
          if (s4_stale || s4_request.place_locked) begin
            s4_plan.replay = 1'b1;
          end else if (s4_place_tag.valid) begin
            s4_plan.move = RSV_MOVE_EVICT;
            s4_plan.row_write = 1'b1;
            s4_plan.evict_valid = 1'b1;
            s4_plan.evict_dirty = s4_place_tag.dirty;
            s4_plan.evict_line = entry_line(s4_place_tag, s4_group);
            s4_new_row.entry[s4_place_entry] = '0;
          end else begin
            s4_plan.move = RSV_MOVE_PLACE;
            s4_plan.row_write = 1'b1;
            s4_new_row.entry[s4_place_entry] = s4_victim;
            s4_new_row.plru = rsv_plru_touch(s4_row.plru, s4_place_entry);
          end
        end
      end

      // a draining write or atomic writes the line through and leaves its entry clean
      RSV_OP_CLEAN: begin
        s4_plan.indirect_hit = s4_hit && !s4_request.normal_hit;
        s4_plan.swap_wanted  = s4_plan.indirect_hit && s4_may_move;
        if (s4_stale) begin
          s4_plan.replay = 1'b1;
        end else if (s4_plan.indirect_hit && s4_hit_dirty) begin
          s4_plan.row_write = 1'b1;
          s4_new_row.entry[s4_hit_entry].dirty = 1'b0;
        end
      end

      // an uncorrectable merge takes the line out of its entry
      RSV_OP_DROP: begin
        s4_plan.indirect_hit = s4_hit;
        if (s4_stale) begin
          s4_plan.replay = 1'b1;
        end else if (s4_hit) begin
          s4_plan.row_write = 1'b1;
          s4_new_row.entry[s4_hit_entry] = '0;
        end
      end

      RSV_OP_WALK: begin
        if (s4_stale) begin
          s4_plan.replay = 1'b1;
        end else begin
          for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
            if (s4_request.walk_covered[e] && s4_row.entry[e].valid) begin
              s4_plan.row_write = 1'b1;
              s4_plan.walk_evict[e] = s4_row.entry[e].dirty;
              s4_new_row.entry[e].dirty = 1'b0;
              if (s4_request.walk_invalidate) begin
                s4_new_row.entry[e].valid = 1'b0;
              end
            end
          end
        end
      end

      RSV_OP_INIT: begin
        s4_plan.row_write = 1'b1;
        s4_new_row = '0;
      end

      default: begin
      end
    endcase

    s4_plan.entry_set = entry_set(s4_plan.entry, s4_group);
    s4_plan.entry_way = entry_way(s4_plan.entry);
  end

  // entry flags around the plan, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  rsv_mask_t s4_free_vec;
  rsv_mask_t s4_dirty_vec;
  rsv_mask_t s4_new_dirty_vec;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
      s4_free_vec[e] = !s4_row.entry[e].valid;
      s4_dirty_vec[e] = s4_row.entry[e].dirty;
      s4_new_dirty_vec[e] = s4_new_row.entry[e].dirty;
    end
  end

  // stage 5: row write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_write_q <= 1'b0;
    end else begin
      s5_write_q <= s4_valid && s4_commit && s4_plan.row_write && !s4_plan.replay;
    end
  end

  always_ff @(posedge clk) begin
    s5_group <= s4_group;
    s5_row   <= s4_new_row;
  end

  always_comb begin
    for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
      s5_lines[e] = entry_line(s5_row.entry[e], s5_group);
    end
  end

endmodule
