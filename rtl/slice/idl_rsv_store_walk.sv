module idl_rsv_store_walk
  import idl_pkg::*;
  import idl_rsv_store_pkg::*;
#(
    localparam int unsigned EvictCountW = $clog2(RSV_ROW_ENTRIES + 1),
    localparam int unsigned BankCreditW = $clog2(DA_QUEUE_DEPTH + 1)
) (
    input logic clk,

    // filter of the running walk
    input line_addr_t                   walk_base,
    input line_addr_t                   walk_limit,
    input logic       [NUM_BUCKETS-1:0] walk_buckets,

    // stage 3: the lines of the reserve row as read, or those of its write at stage 5
    input line_addr_t   s3_lines  [RSV_ROW_ENTRIES],
    input logic         s3_forward,
    input line_addr_t   s5_lines  [RSV_ROW_ENTRIES],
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

  // filter at stage 3
  function automatic logic line_covered(line_addr_t line, walk_filter_e filter, logic disable_rsv);
    logic hit;
    unique case (filter)
      WFILT_RANGE: hit = (line >= walk_base) && (line <= walk_limit);
      WFILT_BUCKET: hit = walk_buckets[bucket_of(line)];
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
