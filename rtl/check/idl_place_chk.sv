module idl_place_chk
  import idl_pkg::*;
  import idl_rsv_store_pkg::*;
#(
    parameter  int unsigned NUM_SLICES = MAX_SLICES,
    parameter  int unsigned SETS       = 1024,
    localparam int unsigned SetW       = $clog2(SETS),
    localparam int unsigned TagW       = LINE_ADDR_W - SetW,
    localparam int unsigned Groups     = (SETS > GROUP_SETS) ? SETS / GROUP_SETS : 1,
    localparam int unsigned GroupW     = (Groups > 1) ? $clog2(Groups) : 1,
    localparam int unsigned RsvDepth   = (Groups > 1) ? Groups : 2,
    localparam int unsigned RsvAddrW   = $clog2(RsvDepth),
    localparam int unsigned SliceW     = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1
) (
    input logic clk,
    input logic rst_n,

    // bucket table
    input slice_idx_t [NUM_BUCKETS-1:0] table_slice,
    input logic                         flip_valid,
    input bucket_t                      flip_bucket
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

  // Tag and reserve row writes of every slice, taken at the RAM ports. A RAM keeps no row
  // across a power-down, so the rows of an unpowered slice count as empty.
  logic [NUM_SLICES-1:0] powered;
  logic [NUM_SLICES-1:0] normal_write;
  logic [SetW-1:0] normal_set[NUM_SLICES];
  tag_row_t normal_row[NUM_SLICES];
  logic [NUM_SLICES-1:0] reserve_write;
  logic [RsvAddrW-1:0] reserve_group[NUM_SLICES];
  rsv_row_t reserve_row[NUM_SLICES];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_tap
    assign powered[s] = gen_slice[s].u_slice.u_tag_pipe.u_lookup.u_tag_ram.powered;
    assign normal_write[s] = powered[s] && gen_slice[s].u_slice.u_tag_pipe.u_lookup.u_tag_ram.wen;
    assign normal_set[s] = gen_slice[s].u_slice.u_tag_pipe.u_lookup.u_tag_ram.waddr;
    assign normal_row[s] = tag_row_t'(gen_slice[s].u_slice.u_tag_pipe.u_lookup.u_tag_ram.wdata);
    assign reserve_write[s] = powered[s] &&
        gen_slice[s].u_slice.u_tag_pipe.u_rsv.u_rsv.u_row_ram.wen;
    assign reserve_group[s] = gen_slice[s].u_slice.u_tag_pipe.u_rsv.u_rsv.u_row_ram.waddr;
    assign reserve_row[s] = rsv_row_t'(gen_slice[s].u_slice.u_tag_pipe.u_rsv.u_rsv.u_row_ram.wdata);
  end

  function automatic line_addr_t normal_line(logic [TagW-1:0] tag, logic [SetW-1:0] set);
    return line_addr_t'({tag, set});
  endfunction

  function automatic line_addr_t reserve_line(logic [TagW-1:0] tag, logic [MEMBER_W-1:0] member,
                                              logic [RsvAddrW-1:0] group);
    return (line_addr_t'(tag) << SetW) | (line_addr_t'(member) << (SetW - MEMBER_W)) |
        line_addr_t'(GroupW'(group));
  endfunction

  // shadow rows and the places of every stored line
  tag_row_t shadow_normal[NUM_SLICES][SETS];
  rsv_row_t shadow_reserve[NUM_SLICES][RsvDepth];
  int unsigned places[line_addr_t];
  int unsigned owned[NUM_SLICES][NUM_BUCKETS];
  logic [NUM_SLICES-1:0] was_powered;

  // events of this cycle, flagged for the assertions below
  logic placed_twice;
  logic stray_line;
  logic left_behind;
  line_addr_t placed_twice_line;
  line_addr_t stray_line_addr;
  bucket_t left_behind_bucket;

  line_addr_t touched[$];
  logic twice_now;
  logic stray_now;
  logic behind_now;
  line_addr_t twice_line_now;
  line_addr_t stray_line_now;

  // The shadow is a reference model updated in place, so its process assigns with '='.
  /* verilator lint_off BLKSEQ */
  function automatic void drop(line_addr_t line, logic [SliceW-1:0] s);
    places[line] = places[line] - 1;
    owned[s][bucket_of(line)] = owned[s][bucket_of(line)] - 1;
    if (places[line] == 0) begin
      places.delete(line);
    end
  endfunction

  function automatic void store(line_addr_t line, logic [SliceW-1:0] s);
    if (!places.exists(line)) begin
      places[line] = 0;
    end
    places[line] = places[line] + 1;
    owned[s][bucket_of(line)] = owned[s][bucket_of(line)] + 1;
    touched.push_back(line);
    if (table_slice[bucket_of(line)] != slice_idx_t'(s)) begin
      stray_now = 1'b1;
      stray_line_now = line;
    end
  endfunction

  function automatic void empty_slice(logic [SliceW-1:0] s);
    for (int set = 0; set < SETS; set++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (shadow_normal[s][set].way[w].valid) begin
          drop(normal_line(shadow_normal[s][set].way[w].tag, SetW'(set)), s);
        end
      end
      shadow_normal[s][set] = '0;
    end
    for (int g = 0; g < RsvDepth; g++) begin
      for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
        if (shadow_reserve[s][g].entry[e].valid) begin
          drop(reserve_line(shadow_reserve[s][g].entry[e].tag, shadow_reserve[s][g].entry[e].member,
                            RsvAddrW'(g)), s);
        end
      end
      shadow_reserve[s][g] = '0;
    end
  endfunction

  always @(posedge clk) begin
    twice_now = 1'b0;
    stray_now = 1'b0;
    behind_now = 1'b0;
    twice_line_now = '0;
    stray_line_now = '0;
    touched.delete();
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int set = 0; set < SETS; set++) begin
          shadow_normal[s][set] = '0;
        end
        for (int g = 0; g < RsvDepth; g++) begin
          shadow_reserve[s][g] = '0;
        end
        for (int b = 0; b < NUM_BUCKETS; b++) begin
          owned[s][b] = 0;
        end
      end
      places.delete();
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (was_powered[s] && !powered[s]) begin
          empty_slice(SliceW'(s));
        end
      end

      // removals first, so that a line moving between rows in one cycle is counted once
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (normal_write[s]) begin
          for (int w = 0; w < NUM_WAYS; w++) begin
            if (shadow_normal[s][normal_set[s]].way[w].valid) begin
              drop(normal_line(shadow_normal[s][normal_set[s]].way[w].tag, normal_set[s]),
                   SliceW'(s));
            end
          end
        end
        if (reserve_write[s]) begin
          for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
            if (shadow_reserve[s][reserve_group[s]].entry[e].valid) begin
              drop(reserve_line(shadow_reserve[s][reserve_group[s]].entry[e].tag,
                                shadow_reserve[s][reserve_group[s]].entry[e].member,
                                reserve_group[s]), SliceW'(s));
            end
          end
        end
      end

      // Every line of a written row is checked against the table, including the lines that the
      // write leaves as they were, because a bucket's lines stay in its mapped slice at all times.
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (normal_write[s]) begin
          for (int w = 0; w < NUM_WAYS; w++) begin
            if (normal_row[s].way[w].valid) begin
              store(normal_line(normal_row[s].way[w].tag, normal_set[s]), SliceW'(s));
            end
          end
          shadow_normal[s][normal_set[s]] = normal_row[s];
        end
        if (reserve_write[s]) begin
          for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
            if (reserve_row[s].entry[e].valid) begin
              store(reserve_line(reserve_row[s].entry[e].tag, reserve_row[s].entry[e].member,
                                 reserve_group[s]), SliceW'(s));
            end
          end
          shadow_reserve[s][reserve_group[s]] = reserve_row[s];
        end
      end

      foreach (touched[i]) begin
        if (places.exists(touched[i]) && places[touched[i]] > 1) begin
          twice_now = 1'b1;
          twice_line_now = touched[i];
        end
      end

      // the slice a bucket flips away from keeps none of its lines
      if (flip_valid) begin
        for (int s = 0; s < NUM_SLICES; s++) begin
          if (owned[s][flip_bucket] != 0) begin
            behind_now = 1'b1;
          end
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  always_ff @(posedge clk) begin
    was_powered <= powered;
    if (!rst_n) begin
      placed_twice <= 1'b0;
      stray_line <= 1'b0;
      left_behind <= 1'b0;
    end else begin
      placed_twice <= twice_now;
      stray_line <= stray_now;
      left_behind <= behind_now;
    end
    placed_twice_line <= twice_line_now;
    stray_line_addr <= stray_line_now;
    left_behind_bucket <= flip_bucket;
  end

  // one place per line, across slices and across normal and reserve storage
  one_place :
  assert property (@(posedge clk) disable iff (!rst_n) !placed_twice)
  else $error("line %h stored in two places", placed_twice_line);

  // a slice allocates only lines of the buckets mapped to it
  only_in_mapped_slice :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_line)
  else $error("line %h stored outside its mapped slice", stray_line_addr);

  // nothing of a bucket stays behind its flip
  flip_leaves_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) !left_behind)
  else $error("bucket %0d flipped with lines left in a slice", left_behind_bucket);

endmodule

bind idl_top idl_place_chk #(
    .NUM_SLICES(NUM_SLICES),
    .SETS      (SETS)
) u_place_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .table_slice(bucket_ctl.slice),
    .flip_valid (bucket_ctl.flip_valid),
    .flip_bucket(bucket_ctl.flip_bucket)
);
