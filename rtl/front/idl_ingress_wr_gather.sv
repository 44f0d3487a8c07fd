module idl_ingress_wr_gather
  import idl_pkg::*;
#(
    parameter int unsigned AW_QUEUE_DEPTH = 16,
    parameter int unsigned WRITE_QUEUE_DEPTH = 4,
    localparam int unsigned WrapOffsW = 9,
    localparam int unsigned WrapLinesW = WrapOffsW - OFFSET_W,
    localparam int unsigned HighW = ADDR_W - WrapOffsW,
    localparam int unsigned HighSegmentW = 8,
    localparam int unsigned HighSegments = (HighW + HighSegmentW - 1) / HighSegmentW,
    localparam int unsigned HighFlagsW = HighSegments - 1
) (
    input logic clk,
    input logic rst_n,

    // write address channel
    input  logic                      awvalid,
    output logic                      awready,
    input  axi_id_t                   awid,
    input  logic    [     ADDR_W-1:0] awaddr,
    input  logic    [  AXI_LEN_W-1:0] awlen,
    input  logic    [ AXI_SIZE_W-1:0] awsize,
    input  logic    [AXI_BURST_W-1:0] awburst,
    input  part_t                     awuser,
    input  logic    [ AXI_ATOP_W-1:0] awatop,

    // write data channel
    input  logic                 wvalid,
    output logic                 wready,
    input  logic [UP_DATA_W-1:0] wdata,
    input  logic [UP_STRB_W-1:0] wstrb,
    // beats are counted from AWLEN; the bound checker compares WLAST
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 wlast,
    /* verilator lint_on UNUSEDSIGNAL */

    // transaction record allocation
    input  logic    txn_free_any,
    input  wr_txn_t txn_alloc_idx,
    output logic    txn_alloc,
    output axi_id_t txn_alloc_id,

    // progress of each transaction, to the write response stage
    output logic    line_issued,
    output wr_txn_t line_issued_txn,
    output logic    data_done,
    output wr_txn_t data_done_txn,
    output logic    data_done_error,

    // atomics that owe a read beat: a place is reserved at the data beat, and a refused one
    // gets its error beat at once
    output logic    atomic_reserve,
    output logic    atomic_push,
    output axi_id_t atomic_id,
    input  logic    atomic_full,

    // gathered write lines
    output logic         req_valid,
    input  logic         req_grant,
    output logic         req_atomic,
    output atomic_desc_t req_desc,
    output line_addr_t   req_line,
    output part_t        req_part,
    output wr_txn_t      req_txn,
    output line_mask_t   req_mask,
    output line_data_t   req_data
);

  typedef struct packed {
    wr_txn_t txn;
    axi_id_t id;
    addr_t addr;
    logic [AXI_LEN_W-1:0] len;
    logic [AXI_SIZE_W-1:0] size;
    logic wrap;
    logic [WrapOffsW-1:0] wrap_mask;
    logic error;
    logic keep_first;
    logic atomic;
    logic atomic_read;
    logic [AXI_ATOP_W-1:0] atop;
    part_t part;
  } aw_entry_t;

  typedef struct packed {
    logic atomic;
    atomic_desc_t desc;
    line_addr_t line;
    part_t part;
    wr_txn_t txn;
    line_mask_t mask;
    line_data_t data;
  } line_entry_t;

  localparam int unsigned AwEntryW = $bits(aw_entry_t);
  localparam int unsigned LineEntryW = $bits(line_entry_t);
  localparam int unsigned LaneW = $clog2(UP_STRB_W);

  logic aw_accept;
  logic dec_error;
  logic dec_wrap;
  logic [WrapOffsW-1:0] dec_wrap_mask;
  logic dec_keep_first;
  // the gather walks the beats itself and needs no line count
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXI_LEN_W-1:0] dec_line_count;
  logic [WrapLinesW-1:0] dec_wrap_lines;
  /* verilator lint_on UNUSEDSIGNAL */
  logic is_atomic;
  logic atomic_read_reply;
  logic atomic_kind_ok;
  logic atomic_size_ok;
  logic atomic_align_ok;
  logic atomic_burst_ok;
  logic atomic_legal;
  logic [AXI_SIZE_W-1:0] atomic_data_size;
  logic strobe_ok;
  logic beat_refused;

  aw_entry_t aw_push;
  aw_entry_t aw_head;
  aw_entry_t head_next;
  logic [AwEntryW-1:0] aw_queue_bits;
  logic aw_full;
  logic aw_empty;
  logic aw_pop;
  logic aw_head_valid;
  logic aw_head_load;
  logic aw_queue_push;
  logic aw_queue_pop;
  logic aw_queue_empty;
  // queue occupancy is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(AW_QUEUE_DEPTH)-1:0] aw_count;
  logic [$clog2(WRITE_QUEUE_DEPTH+1)-1:0] line_count;
  /* verilator lint_on UNUSEDSIGNAL */

  line_entry_t line_push;
  logic [LineEntryW-1:0] line_head_bits;
  line_entry_t line_head;
  logic line_full;
  logic line_empty;

  logic started;
  addr_t cur_addr;
  logic [AXI_LEN_W-1:0] beats_left;
  line_data_t gather_data;
  line_mask_t gather_mask;
  line_data_t park_data;
  line_mask_t park_mask;

  logic beat;
  addr_t beat_addr;
  logic [AXI_LEN_W-1:0] beat_count;
  logic [WrapOffsW-1:0] step;
  logic [WrapOffsW-1:0] aligned;
  logic [WrapOffsW-1:0] size_mask;
  logic [WrapOffsW-1:0] low_sum;
  logic [OFFSET_W:0] line_sum;
  logic [WrapOffsW-1:0] next_low;
  logic [HighW-1:0] head_high;
  logic [HighW-1:0] head_high_up;
  logic [HighW-1:0] cur_high;
  logic [HighW-1:0] cur_high_up;
  logic [HighW-1:0] next_high;
  logic [HighFlagsW-1:0] head_ones;
  logic [HighFlagsW-1:0] head_up_ones;
  logic [HighFlagsW-1:0] cur_ones;
  logic [HighFlagsW-1:0] cur_up_ones;
  logic [HighFlagsW-1:0] next_ones;
  logic high_carry;
  addr_t next_addr;
  logic last_beat;
  logic line_change;
  logic park_now;
  logic unpark;
  logic line_done;
  logic [LaneW-1:0] lane_low;
  logic [LaneW-1:0] lane_high;
  logic [UP_STRB_W-1:0] lane_bytes;
  line_data_t merged_data;
  line_mask_t merged_mask;

  // all-ones flags of the full segments of an upper address part
  function automatic logic [HighFlagsW-1:0] segment_ones(
      input logic [HighFlagsW*HighSegmentW-1:0] value);
    logic [HighFlagsW-1:0] ones;
    for (int segment = 0; segment < HighFlagsW; segment++) begin
      ones[segment] = &value[segment*HighSegmentW+:HighSegmentW];
    end
    return ones;
  endfunction

  idl_ingress_decode u_decode (
      .offset    (awaddr[OFFSET_W-1:0]),
      .len       (awlen),
      .size      (awsize),
      .burst     (awburst),
      .error     (dec_error),
      .wrap      (dec_wrap),
      .wrap_mask (dec_wrap_mask),
      .keep_first(dec_keep_first),
      .line_count(dec_line_count),
      .wrap_lines(dec_wrap_lines)
  );

  // atomic legality
  assign is_atomic = (awatop != '0);
  assign atomic_read_reply = (awatop[AXI_ATOP_W-1-:$bits(
      ATOP_LOAD
  )] == ATOP_LOAD) || (awatop == ATOP_SWAP) || (awatop == ATOP_COMPARE);
  assign atomic_kind_ok = (awatop[AXI_ATOP_W-1-:$bits(
      ATOP_STORE
  )] == ATOP_STORE) || atomic_read_reply;
  assign atomic_size_ok = (awatop == ATOP_COMPARE) ?
      ((awsize >= AXI_SIZE_W'(1)) && (awsize <= AXI_SIZE_W'(5))) : (awsize <= AXI_SIZE_W'(3));
  assign atomic_data_size = (awatop == ATOP_COMPARE) ? awsize - AXI_SIZE_W'(1) : awsize;
  assign atomic_align_ok = (awaddr[OFFSET_W-1:0] &
                            OFFSET_W'((OFFSET_W'(1) << atomic_data_size) - 1'b1)) == '0;
  assign atomic_burst_ok = (awburst == BURST_INCR) || (awburst == BURST_WRAP);
  assign atomic_legal = atomic_kind_ok && atomic_size_ok && atomic_align_ok && atomic_burst_ok &&
      (awlen == '0);

  // address acceptance
  assign awready = rst_n && txn_free_any && !aw_full;
  assign aw_accept = awvalid && awready;
  assign txn_alloc = aw_accept;
  assign txn_alloc_id = awid;

  always_comb begin
    aw_push.txn = txn_alloc_idx;
    aw_push.id = awid;
    aw_push.addr = awaddr;
    aw_push.len = awlen;
    aw_push.size = awsize;
    aw_push.wrap = dec_wrap;
    aw_push.wrap_mask = dec_wrap_mask;
    aw_push.error = is_atomic ? !atomic_legal : dec_error;
    aw_push.keep_first = dec_keep_first && !is_atomic;
    aw_push.atomic = is_atomic;
    aw_push.atomic_read = is_atomic && atomic_read_reply;
    aw_push.atop = awatop;
    aw_push.part = awuser;
  end

  // address queue with its oldest entry in a register
  // The head is loaded from the queue, or straight from the port when the queue is empty, so the
  // beat logic starts from flip-flops instead of the queue's read mux. The register counts as one
  // of the AW_QUEUE_DEPTH entries, and an entry is seen at the head in the same cycle as before.
  assign aw_head_load = !aw_head_valid || aw_pop;
  assign aw_queue_pop = aw_head_load && !aw_queue_empty;
  assign aw_queue_push = aw_accept && !(aw_head_load && aw_queue_empty);
  assign aw_empty = !aw_head_valid;

  idl_fifo #(
      .WIDTH(AwEntryW),
      .DEPTH(AW_QUEUE_DEPTH - 1)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_queue_push),
      .push_data(aw_push),
      .full     (aw_full),
      .pop      (aw_queue_pop),
      .pop_data (aw_queue_bits),
      .empty    (aw_queue_empty),
      .count    (aw_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_head_valid <= 1'b0;
    end else if (aw_head_load) begin
      aw_head_valid <= !aw_queue_empty || aw_accept;
    end
  end

  assign head_next = aw_queue_empty ? aw_push : aw_entry_t'(aw_queue_bits);

  always_ff @(posedge clk) begin
    if (aw_head_load) begin
      aw_head   <= head_next;
      head_ones <= segment_ones(head_next.addr[WrapOffsW+:HighFlagsW*HighSegmentW]);
    end
  end

  // beat address and byte lanes
  assign wready = rst_n && !aw_empty && !line_full && !(aw_head.atomic_read && atomic_full);
  assign beat = wvalid && wready;

  assign beat_addr = started ? cur_addr : aw_head.addr;
  assign beat_count = started ? beats_left : aw_head.len;
  // The next beat address is formed in its low nine bits, which decide the line change, and the
  // carry into the upper bits only picks an upper part that was incremented beside them.
  assign step = WrapOffsW'(1) << aw_head.size;
  assign size_mask = step - 1'b1;
  assign aligned = beat_addr[WrapOffsW-1:0] & ~size_mask;
  assign low_sum = aligned + step;
  assign next_low = aw_head.wrap ? ((beat_addr[WrapOffsW-1:0] & ~aw_head.wrap_mask)
                                   | (low_sum & aw_head.wrap_mask))
                                 : low_sum;
  // an aligned address plus its step leaves the low nine bits exactly when its bits from the size
  // up are all set
  assign high_carry = !aw_head.wrap && (&(beat_addr[WrapOffsW-1:0] | size_mask));

  // The upper part is incremented in segments of eight bits, each taking its carry from registered
  // all-ones flags of the segments below, so no carry runs past one segment. Written as one 39-bit
  // increment it was built as a ripple chain, far too slow when the units are synthesized together.
  // The flags are loaded with their address and follow its increment.
  assign head_high = aw_head.addr[ADDR_W-1:WrapOffsW];
  assign cur_high = cur_addr[ADDR_W-1:WrapOffsW];

  for (genvar segment = 0; segment < HighSegments; segment++) begin : g_high_segment
    localparam int unsigned Low = segment * HighSegmentW;
    localparam int unsigned Top = ((Low + HighSegmentW < HighW) ? Low + HighSegmentW : HighW) - 1;
    localparam logic [HighFlagsW-1:0] Below = HighFlagsW'((1 << segment) - 1);
    logic head_carry;
    logic cur_carry;

    assign head_carry = &(head_ones | ~Below);
    assign cur_carry = &(cur_ones | ~Below);
    assign head_high_up[Top:Low] = head_carry ? head_high[Top:Low] + 1'b1 : head_high[Top:Low];
    assign cur_high_up[Top:Low] = cur_carry ? cur_high[Top:Low] + 1'b1 : cur_high[Top:Low];

    // a segment that takes the carry is all ones after it when it was one short before
    if (segment < HighFlagsW) begin : g_flag
      localparam logic [HighSegmentW-1:0] OneShort = ~HighSegmentW'(1);

      assign head_up_ones[segment] = head_carry ? (head_high[Top:Low] == OneShort)
                                                : head_ones[segment];
      assign cur_up_ones[segment] = cur_carry ? (cur_high[Top:Low] == OneShort) : cur_ones[segment];
    end
  end

  assign next_high = !high_carry ? (started ? cur_high : head_high) :
                     started ? cur_high_up : head_high_up;
  assign next_ones = !high_carry ? (started ? cur_ones : head_ones) :
                     started ? cur_up_ones : head_up_ones;
  assign next_addr = {next_high, next_low};
  assign last_beat = (beat_count == '0);
  assign line_sum = {1'b0, aligned[OFFSET_W-1:0]} + step[OFFSET_W:0];
  assign line_change = aw_head.wrap ? (next_low[WrapOffsW-1:OFFSET_W] != beat_addr[WrapOffsW-1:OFFSET_W])
                                    : line_sum[OFFSET_W];

  // an atomic takes its whole container, the swap half of a compare included
  assign lane_low = aw_head.atomic ? aligned[LaneW-1:0] : beat_addr[LaneW-1:0];
  assign lane_high = aligned[LaneW-1:0] + LaneW'(step - 1'b1);

  always_comb begin
    for (int lane = 0; lane < UP_STRB_W; lane++) begin
      lane_bytes[lane] = wstrb[lane] && (LaneW'(lane) >= lane_low) && (LaneW'(lane) <= lane_high);
    end
  end

  // merge of the beat into the open line
  always_comb begin
    merged_data = gather_data;
    merged_mask = gather_mask;
    for (int lane = 0; lane < UP_STRB_W; lane++) begin
      if (lane_bytes[lane]) begin
        merged_data[(beat_addr[OFFSET_W-1]*UP_STRB_W+lane)*8+:8] = wdata[lane*8+:8];
        merged_mask[beat_addr[OFFSET_W-1]*UP_STRB_W+lane] = 1'b1;
      end
    end
  end

  // a wrap that starts inside a line finishes that line with its last beats
  assign park_now = aw_head.keep_first && line_change
                 && (beat_addr[WrapOffsW-1:OFFSET_W] == aw_head.addr[WrapOffsW-1:OFFSET_W]);
  assign unpark = aw_head.keep_first && line_change
               && (next_addr[WrapOffsW-1:OFFSET_W] == aw_head.addr[WrapOffsW-1:OFFSET_W]);
  // an atomic must strobe every byte of its container
  always_comb begin
    strobe_ok = 1'b1;
    for (int lane = 0; lane < UP_STRB_W; lane++) begin
      if ((LaneW'(lane) >= lane_low) && (LaneW'(lane) <= lane_high) && !wstrb[lane]) begin
        strobe_ok = 1'b0;
      end
    end
  end

  assign beat_refused = aw_head.error || (aw_head.atomic && !strobe_ok);
  assign line_done = beat && !beat_refused && (last_beat || line_change) && !park_now;

  always_comb begin
    line_push.atomic = aw_head.atomic;
    line_push.desc.atop = aw_head.atomic ? aw_head.atop : '0;
    line_push.desc.size = aw_head.atomic ? aw_head.size : '0;
    line_push.desc.offset = aw_head.atomic ? aw_head.addr[OFFSET_W-1:0] : '0;
    line_push.line = beat_addr[ADDR_W-1:OFFSET_W];
    line_push.part = aw_head.part;
    line_push.txn = aw_head.txn;
    line_push.mask = merged_mask;
    line_push.data = merged_data;
  end

  assign aw_pop = beat && last_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
      gather_mask <= '0;
    end else if (beat) begin
      started <= !last_beat;
      if (aw_head.error || last_beat) begin
        gather_mask <= '0;
      end else if (line_change) begin
        gather_mask <= unpark ? park_mask : '0;
      end else begin
        gather_mask <= merged_mask;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      cur_addr   <= next_addr;
      cur_ones   <= next_ones;
      beats_left <= beat_count - 1'b1;
      if (line_change) begin
        gather_data <= unpark ? park_data : gather_data;
      end else begin
        gather_data <= merged_data;
      end
      if (park_now) begin
        park_data <= merged_data;
        park_mask <= merged_mask;
      end
    end
  end

  // gathered lines wait here for the request arbiter
  idl_fifo #(
      .WIDTH(LineEntryW),
      .DEPTH(WRITE_QUEUE_DEPTH)
  ) u_line_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (line_done),
      .push_data(line_push),
      .full     (line_full),
      .pop      (req_grant),
      .pop_data (line_head_bits),
      .empty    (line_empty),
      .count    (line_count)
  );

  assign line_head = line_entry_t'(line_head_bits);
  assign req_valid = !line_empty;
  assign req_atomic = line_head.atomic;
  assign req_desc = line_head.desc;
  assign req_line = line_head.line;
  assign req_part = line_head.part;
  assign req_txn = line_head.txn;
  assign req_mask = line_head.mask;
  assign req_data = line_head.data;

  // progress reports
  assign line_issued = line_done;
  assign line_issued_txn = aw_head.txn;
  assign data_done = beat && last_beat;
  assign data_done_txn = aw_head.txn;
  assign data_done_error = beat_refused;
  assign atomic_reserve = beat && last_beat && aw_head.atomic_read;
  assign atomic_push = atomic_reserve && beat_refused;
  assign atomic_id = aw_head.id;

endmodule
