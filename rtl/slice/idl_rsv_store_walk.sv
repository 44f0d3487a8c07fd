module idl_rsv_store_walk
  import idl_pkg::*;
  import idl_rsv_store_pkg::*;
#(
    parameter  int unsigned SETS        = 1024,
    localparam int unsigned SetW        = $clog2(SETS),
    localparam int unsigned GroupBits   = (SETS > GROUP_SETS) ? SetW - MEMBER_W : 0,
    localparam int unsigned EvictCountW = $clog2(RSV_ROW_ENTRIES + 1),
    localparam int unsigned BankCreditW = $clog2(DA_QUEUE_DEPTH + 1)
) (
    input logic clk,

    // filter of the running walk
    input line_addr_t                   walk_base,
    input line_addr_t                   walk_limit,
    input logic       [NUM_BUCKETS-1:0] walk_buckets,

    // stage 2: the set whose reserve row is read
    // only its group bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input set_idx_t s2_set,
    /* verilator lint_on UNUSEDSIGNAL */

    // stage 3: the lines of the reserve row as read, or those of its write at stage 5
    // their group bits are taken from stage 2 instead
    /* verilator lint_off UNUSEDSIGNAL */
    input line_addr_t   s3_lines  [RSV_ROW_ENTRIES],
    input logic         s3_forward,
    input line_addr_t   s5_lines  [RSV_ROW_ENTRIES],
    /* verilator lint_on UNUSEDSIGNAL */
    input walk_filter_e s3_filter,
    input logic         s3_disable,

    // stage 4: write-backs of the slot and their room
    input  rsv_mask_t                                    s4_evict,
    input  way_t                                         s4_ways    [RSV_ROW_ENTRIES],
    input  logic      [    WBB_IDX_W:0]                  wbb_room,
    input  logic      [BankCreditW-1:0]                  bank_credit[       DA_BANKS],
    output rsv_mask_t                                    covered,
    output logic      [EvictCountW-1:0]                  evict_count,
    output logic      [   DA_BANKS-1:0][EvictCountW-1:0] evict_bank,
    output logic                                         room_ok
);

  localparam line_addr_t GroupMask = line_addr_t'((64'(1) << GroupBits) - 64'(1));

  // group part of the filter at stage 2
  // Every line of a row ends in the bits of its group, so their share of the compares and of the
  // bucket is found once a row at stage 2. The filter changes only when a walk starts, with none of
  // its slots in the pipeline, so its value at stage 2 still holds at stage 3.
  line_addr_t s2_group_line;
  bucket_t s2_group_bucket;
  logic [NUM_BUCKETS-1:0] s2_swapped[BUCKET_W+1];
  logic s3_base_low_ok;
  logic s3_limit_low_ok;
  logic [NUM_BUCKETS-1:0] s3_buckets;

  assign s2_group_line   = line_addr_t'(s2_set) & GroupMask;
  assign s2_group_bucket = bucket_of(s2_group_line);

  // mask with its index XORed by the group's bucket bits, one swap stage a bit
  always_comb begin
    s2_swapped[0] = walk_buckets;
    for (int k = 0; k < BUCKET_W; k++) begin
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        s2_swapped[k+1][b] = s2_group_bucket[k] ? s2_swapped[k][b^(1<<k)] : s2_swapped[k][b];
      end
    end
  end

  always_ff @(posedge clk) begin
    s3_buckets <= s2_swapped[BUCKET_W];
  end

  // a build of one group has no group bits in its lines
  if (GroupBits > 0) begin : g_group_bits
    always_ff @(posedge clk) begin
      s3_base_low_ok  <= (s2_set[GroupBits-1:0] >= walk_base[GroupBits-1:0]);
      s3_limit_low_ok <= (s2_set[GroupBits-1:0] <= walk_limit[GroupBits-1:0]);
    end
  end else begin : g_one_group
    assign s3_base_low_ok  = 1'b1;
    assign s3_limit_low_ok = 1'b1;
  end

  // filter of the lines' own bits at stage 3
  function automatic logic line_covered(line_addr_t line, walk_filter_e filter, logic disable_rsv);
    line_addr_t upper;
    line_addr_t base_upper;
    line_addr_t limit_upper;
    logic hit;
    upper = line & ~GroupMask;
    base_upper = walk_base & ~GroupMask;
    limit_upper = walk_limit & ~GroupMask;
    unique case (filter)
      WFILT_RANGE: begin
        hit = ((upper > base_upper) || ((upper == base_upper) && s3_base_low_ok)) &&
            ((upper < limit_upper) || ((upper == limit_upper) && s3_limit_low_ok));
      end
      WFILT_BUCKET: hit = s3_buckets[bucket_of(upper)];
      default: hit = 1'b1;
    endcase
    return hit || disable_rsv;
  endfunction

  // Both rows are filtered and the forward select picks the result, because ahead of the
  // compares it would fan out to every line bit.
  rsv_mask_t s3_covered;

  always_comb begin
    for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
      s3_covered[e] = s3_forward ? line_covered(s5_lines[e], s3_filter, s3_disable) :
          line_covered(s3_lines[e], s3_filter, s3_disable);
    end
  end

  always_ff @(posedge clk) begin
    covered <= s3_covered;
  end

  // write-backs and their room at stage 4
  always_comb begin
    evict_count = '0;
    evict_bank  = '0;
    for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
      evict_count += EvictCountW'(s4_evict[e]);
      evict_bank[s4_ways[e][0]] += EvictCountW'(s4_evict[e]);
    end
    room_ok = (wbb_room >= (WBB_IDX_W + 1)'(evict_count));
    // the walk command takes one queue entry in each bank with a dirty entry
    for (int b = 0; b < DA_BANKS; b++) begin
      if ((evict_bank[b] != '0) && (bank_credit[b] == '0)) begin
        room_ok = 1'b0;
      end
    end
  end

endmodule
