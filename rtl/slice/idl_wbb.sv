module idl_wbb
  import idl_pkg::*;
#(
    parameter int unsigned ENTRIES = WBB_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic powered,

    idl_wbb_alloc_if.wbb alloc_if,
    idl_wbb_data_if.dst  data_if,

    idl_mem_req_if.src mem_req_if[NUM_MEM_PORTS],

    // write-throughs retire when the memory port takes them
    output logic    [NUM_MEM_PORTS-1:0]                     retire_valid,
    output bucket_t [NUM_MEM_PORTS-1:0]                     retire_bucket,
    output logic    [NUM_MEM_PORTS-1:0][RETIRE_COUNT_W-1:0] retire_count,

    output logic writeback_event
);

  localparam int unsigned RamAddrW = $clog2(ENTRIES);
  localparam int unsigned AllocW = LINE_W + LINE_BYTES;
  localparam int unsigned FreeW = WBB_IDX_W + 1;
  localparam int unsigned PortArbW = $clog2(NUM_MEM_PORTS);

  typedef struct packed {
    line_mask_t strobe;
    line_data_t data;
  } alloc_row_t;

  // entry state
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0] data_ready;
  logic [ENTRIES-1:0] from_alloc;
  logic [ENTRIES-1:0] entry_poison;
  logic [ENTRIES-1:0] entry_through;
  logic [ENTRIES-1:0] started;
  logic [ENTRIES-1:0] youngest;
  logic [ENTRIES-1:0] entry_walk;
  logic [ENTRIES-1:0] entry_writeback;
  logic [ENTRIES-1:0][ENTRIES-1:0] entry_older;
  mem_port_idx_t [ENTRIES-1:0] entry_port;
  line_addr_t [ENTRIES-1:0] entry_line;
  bucket_t [ENTRIES-1:0] entry_bucket;
  logic [ENTRIES-1:0][RETIRE_COUNT_W-1:0] entry_retire;

  logic [ENTRIES-1:0] alloc_sel;
  logic [ENTRIES-1:0] data_sel;
  logic [ENTRIES-1:0] taken_sel;
  logic [ENTRIES-1:0] merge_sel;
  logic [ENTRIES-1:0] start_sel;
  logic [ENTRIES-1:0] walk_sel;
  line_addr_t [ENTRIES-1:0] walk_line;

  wbb_idx_t alloc_idx;
  logic [FreeW-1:0] free_count;
  logic alloc_fire;
  logic merge_fire;
  mem_port_idx_t alloc_port;

  // A later write to a line whose write-through has not been read out yet merges into
  // that entry instead of taking another.
  assign alloc_fire = alloc_if.valid && !alloc_if.merge;
  assign merge_fire = alloc_if.valid && alloc_if.merge;
  assign alloc_port = mem_port_of(alloc_if.alloc.line);

  // Allocation sees registered state alone: an entry freed by the memory port is usable from the
  // cycle after its valid flag drops, and each usable entry's rank among the usable entries is
  // kept in a register, one-hot below RSV_ROW_ENTRIES.
  localparam int unsigned SlotRankW = $clog2(RSV_ROW_ENTRIES + 1);
  localparam int unsigned FreeRankW = $clog2(ENTRIES + 1);

  logic [ENTRIES-1:0] taken_q;
  logic [ENTRIES-1:0] usable;
  logic [ENTRIES-1:0][FreeRankW-1:0] free_rank;
  logic [ENTRIES-1:0][FreeRankW-1:0] free_rank_next;
  logic [ENTRIES-1:0][RSV_ROW_ENTRIES-1:0] rank_hot;
  logic [ENTRIES-1:0][RSV_ROW_ENTRIES-1:0] rank_hot_next;
  logic [FreeRankW-1:0] consumed;

  assign usable = ~entry_valid & ~taken_q;

  always_comb begin
    alloc_idx = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (usable[i]) begin
        alloc_idx = WBB_IDX_W'(i);
      end
    end
  end

  // walker write-backs
  // The k-th write-back of a slot takes the k-th usable entry, so the slot's entries keep its way
  // order and each one's rank among the usable entries names its line.
  logic [SlotRankW-1:0] walk_total;
  logic [RSV_ROW_ENTRIES-1:0][SlotRankW-1:0] slot_rank;
  logic [RSV_ROW_ENTRIES-1:0][RSV_ROW_ENTRIES-1:0] slot_hot;
  logic [RSV_ROW_ENTRIES-1:0] rank_taken;
  line_addr_t [RSV_ROW_ENTRIES-1:0] rank_line;
  bucket_t [RSV_ROW_ENTRIES-1:0] rank_bucket;
  mem_port_idx_t [RSV_ROW_ENTRIES-1:0] rank_port;
  wbb_idx_t [RSV_ROW_ENTRIES-1:0] rank_idx;
  bucket_t [RSV_ROW_ENTRIES-1:0] walk_bucket_in;
  mem_port_idx_t [RSV_ROW_ENTRIES-1:0] walk_port_in;
  bucket_t [ENTRIES-1:0] walk_bucket;
  mem_port_idx_t [ENTRIES-1:0] walk_port;

  always_comb begin
    walk_total = '0;
    for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
      slot_rank[e] = walk_total;
      walk_total += SlotRankW'(alloc_if.walk_mask[e]);
    end
  end

  // slot_hot[k][e]: slot e holds the k-th write-back
  always_comb begin
    for (int k = 0; k < RSV_ROW_ENTRIES; k++) begin
      for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
        slot_hot[k][e] = alloc_if.walk_mask[e] && (slot_rank[e] == SlotRankW'(k));
      end
      rank_taken[k] = alloc_if.walk_valid && (walk_total > SlotRankW'(k));
    end
  end

  // bucket and port of each line ahead of the selects
  always_comb begin
    for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
      walk_bucket_in[e] = bucket_of(alloc_if.walk_lines[e]);
      walk_port_in[e]   = mem_port_of(alloc_if.walk_lines[e]);
    end
  end

  always_comb begin
    for (int k = 0; k < RSV_ROW_ENTRIES; k++) begin
      rank_line[k]   = '0;
      rank_bucket[k] = '0;
      rank_port[k]   = '0;
      for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
        rank_line[k]   |= slot_hot[k][e] ? alloc_if.walk_lines[e] : '0;
        rank_bucket[k] |= slot_hot[k][e] ? walk_bucket_in[e] : '0;
        rank_port[k]   |= slot_hot[k][e] ? walk_port_in[e] : '0;
      end
    end
  end

  // the entry of each rank, from registers alone
  always_comb begin
    for (int k = 0; k < RSV_ROW_ENTRIES; k++) begin
      rank_idx[k] = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        rank_idx[k] |= (usable[i] && rank_hot[i][k]) ? WBB_IDX_W'(i) : '0;
      end
    end
    for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
      alloc_if.walk_idx[e] = '0;
      for (int k = 0; k < RSV_ROW_ENTRIES; k++) begin
        alloc_if.walk_idx[e] |= slot_hot[k][e] ? rank_idx[k] : '0;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      walk_sel[i] = usable[i] && ((rank_hot[i] & rank_taken) != '0);
      walk_line[i] = '0;
      walk_bucket[i] = '0;
      walk_port[i] = '0;
      for (int k = 0; k < RSV_ROW_ENTRIES; k++) begin
        walk_line[i]   |= rank_hot[i][k] ? rank_line[k] : '0;
        walk_bucket[i] |= rank_hot[i][k] ? rank_bucket[k] : '0;
        walk_port[i]   |= rank_hot[i][k] ? rank_port[k] : '0;
      end
    end
  end

  // ranks of the next cycle
  // The entries taken this cycle are the lowest usable ones, so an entry loses one rank for each
  // of them below it, which is the smaller of its own rank and their number.
  assign consumed = alloc_fire ? FreeRankW'(1) :
      (alloc_if.walk_valid ? FreeRankW'(walk_total) : '0);

  always_comb begin
    logic [FreeRankW-1:0] below;
    logic [FreeRankW-1:0] lost;
    below = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      lost = (consumed < free_rank[i]) ? consumed : free_rank[i];
      free_rank_next[i] = below - lost;
      for (int k = 0; k < RSV_ROW_ENTRIES; k++) begin
        rank_hot_next[i][k] = (free_rank_next[i] == FreeRankW'(k));
      end
      below += FreeRankW'(!entry_valid[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= '0;
      for (int i = 0; i < ENTRIES; i++) begin
        free_rank[i] <= FreeRankW'(i);
        rank_hot[i]  <= (i < RSV_ROW_ENTRIES) ? RSV_ROW_ENTRIES'(1) << i : '0;
      end
    end else begin
      taken_q <= taken_sel;
      free_rank <= free_rank_next;
      rank_hot <= rank_hot_next;
    end
  end

  always_comb begin
    alloc_sel = '0;
    alloc_sel[alloc_idx] = alloc_fire;
    data_sel = '0;
    data_sel[data_if.data.idx] = data_if.valid;
    merge_sel = '0;
    merge_sel[alloc_if.merge_idx] = merge_fire;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count <= FreeW'(ENTRIES);
    end else begin
      free_count <= free_count - FreeW'(consumed) + FreeW'($countones(taken_q));
    end
  end

  assign alloc_if.alloc_idx  = alloc_idx;
  assign alloc_if.free_count = free_count;
  assign alloc_if.walk_count = (WBB_IDX_W + 1)'($countones(entry_valid & entry_walk));

  // a write-back counts when its line comes from the array, one per cycle at most
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writeback_event <= 1'b0;
    end else begin
      writeback_event <= data_if.valid && entry_writeback[data_if.data.idx];
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_valid[i] <= 1'b0;
        data_ready[i]  <= 1'b0;
        started[i]     <= 1'b0;
        youngest[i]    <= 1'b0;
      end else if (alloc_sel[i]) begin
        entry_valid[i] <= 1'b1;
        data_ready[i]  <= alloc_if.alloc.data_valid;
        started[i]     <= 1'b0;
        youngest[i]    <= 1'b1;
      end else if (walk_sel[i]) begin
        entry_valid[i] <= 1'b1;
        data_ready[i]  <= 1'b0;
        started[i]     <= 1'b0;
        youngest[i]    <= 1'b1;
      end else begin
        if (alloc_fire && (entry_line[i] == alloc_if.alloc.line)) begin
          youngest[i] <= 1'b0;
        end
        if (start_sel[i]) begin
          started[i] <= 1'b1;
        end
        if (data_sel[i]) begin
          data_ready[i] <= 1'b1;
        end
        if (taken_sel[i]) begin
          entry_valid[i] <= 1'b0;
          data_ready[i]  <= 1'b0;
        end
      end
    end

    // age order: an entry is younger than every entry valid at its allocation, and than the
    // entries of its own walker slot below it
    always_ff @(posedge clk) begin
      if (alloc_sel[i]) begin
        entry_older[i] <= entry_valid;
      end else if (walk_sel[i]) begin
        entry_older[i] <= entry_valid | (walk_sel & ENTRIES'((64'd1 << i) - 64'd1));
      end else begin
        entry_older[i] <= entry_older[i] & ~alloc_sel & ~walk_sel;
      end
    end

    always_ff @(posedge clk) begin
      if (walk_sel[i]) begin
        entry_line[i]   <= walk_line[i];
        entry_bucket[i] <= walk_bucket[i];
        entry_retire[i] <= '0;
        from_alloc[i]   <= 1'b0;
        entry_through[i] <= 1'b0;
        entry_poison[i] <= 1'b0;
        entry_walk[i] <= 1'b1;
        entry_writeback[i] <= 1'b1;
        entry_port[i] <= walk_port[i];
      end else if (alloc_sel[i]) begin
        entry_line[i]   <= alloc_if.alloc.line;
        entry_walk[i] <= 1'b0;
        entry_writeback[i] <= alloc_if.alloc.writeback;
        entry_port[i] <= alloc_port;
        entry_bucket[i] <= alloc_if.alloc.bucket;
        entry_retire[i] <= alloc_if.alloc.retire_count;
        from_alloc[i]   <= alloc_if.alloc.data_valid;
        entry_through[i] <= (alloc_if.alloc.retire_count != '0);
        entry_poison[i] <= alloc_if.alloc.poison;
      end else begin
        if (data_sel[i]) begin
          entry_poison[i] <= entry_poison[i] | data_if.data.poison;
        end
        if (merge_sel[i]) begin
          entry_retire[i] <= entry_retire[i] + alloc_if.alloc.retire_count;
        end
      end
    end

    // only the youngest entry of a line takes merges, because the memory port takes the
    // entries of a line in allocation order
    assign alloc_if.open[i] = entry_valid[i] && entry_through[i] && !started[i] && youngest[i] &&
        (entry_retire[i] != '1);

    assign alloc_if.status[i].valid = entry_valid[i];
    assign alloc_if.status[i].line  = entry_line[i];
  end

  for (genvar i = ENTRIES; i < WBB_ENTRIES; i++) begin : g_unused
    assign alloc_if.status[i] = '0;
    assign alloc_if.open[i]   = 1'b0;
  end

  // line storage: the allocation and the data array can write in the same
  // cycle, so each has a ram of its own
  alloc_row_t alloc_rdata;
  alloc_row_t evict_row;
  logic read_fire;
  wbb_idx_t read_idx;

  // allocation ram writes land a cycle late, so that a merge can read its entry first
  logic write_valid;
  logic write_merge;
  wbb_idx_t write_idx;
  alloc_row_t write_new;
  alloc_row_t write_base;
  alloc_row_t write_row;
  logic last_valid;
  wbb_idx_t last_idx;
  alloc_row_t last_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      last_valid  <= 1'b0;
    end else begin
      write_valid <= alloc_if.valid;
      last_valid  <= write_valid;
    end
  end

  always_ff @(posedge clk) begin
    write_merge <= merge_fire;
    write_idx <= merge_fire ? alloc_if.merge_idx : alloc_idx;
    write_new <= alloc_row_t'({alloc_if.alloc.strobe, alloc_if.alloc.data});
    last_idx <= write_idx;
    last_row <= write_row;
  end

  // the ram returns the old row in the cycle of a write, so a merge right behind a write
  // to its entry takes the forwarded row
  always_comb begin
    write_base = (last_valid && last_idx == write_idx) ? last_row : alloc_rdata;
    write_row  = write_new;
    if (write_merge) begin
      write_row.strobe = write_base.strobe | write_new.strobe;
      for (int b = 0; b < LINE_BYTES; b++) begin
        write_row.data[b*8+:8] = write_new.strobe[b] ? write_new.data[b*8+:8] :
            write_base.data[b*8+:8];
      end
    end
  end

  idl_ram_1r1w #(
      .WIDTH(AllocW),
      .DEPTH(ENTRIES)
  ) u_alloc_ram (
      .clk    (clk),
      .powered(powered),
      .ren    (read_fire || merge_fire),
      .raddr  (RamAddrW'(merge_fire ? alloc_if.merge_idx : read_idx)),
      .rdata  (alloc_rdata),
      .wen    (write_valid),
      .waddr  (RamAddrW'(write_idx)),
      .wdata  (write_row)
  );

  // the array sends the strobes of its data as well, which only an atomic's write-through of a
  // clean line leaves partial
  idl_ram_1r1w #(
      .WIDTH(AllocW),
      .DEPTH(ENTRIES)
  ) u_evict_ram (
      .clk    (clk),
      .powered(powered),
      .ren    (read_fire),
      .raddr  (RamAddrW'(read_idx)),
      .rdata  (evict_row),
      .wen    (data_if.valid),
      .waddr  (RamAddrW'(data_if.data.idx)),
      .wdata  (alloc_row_t'({data_if.data.strobe, data_if.data.data}))
  );

  // An entry is not read out while a merge into it is decided, issued or written, nor
  // in the cycle that its allocation is written.
  logic [ENTRIES-1:0] read_blocked;

  always_comb begin
    read_blocked = alloc_if.claim[ENTRIES-1:0] | merge_sel;
    if (write_valid) begin
      read_blocked[write_idx] = 1'b1;
    end
  end

  always_comb begin
    start_sel = '0;
    start_sel[read_idx] = read_fire;
  end

  // per-port queues in allocation order
  logic [NUM_MEM_PORTS-1:0] queue_empty;
  wbb_idx_t queue_head[NUM_MEM_PORTS];
  logic [NUM_MEM_PORTS-1:0] head_request;
  logic [PortArbW-1:0] read_port;
  logic capture_valid;
  mem_port_idx_t capture_port;
  wbb_idx_t capture_idx;
  logic [NUM_MEM_PORTS-1:0] out_valid;
  logic [NUM_MEM_PORTS-1:0] out_ready;
  mem_req_t [NUM_MEM_PORTS-1:0] out_req;
  wbb_idx_t out_idx[NUM_MEM_PORTS];
  bucket_t [NUM_MEM_PORTS-1:0] out_bucket;
  logic [NUM_MEM_PORTS-1:0][RETIRE_COUNT_W-1:0] out_retire;

  // Each port has two output slots, so the next entry is offered in the cycle after the port takes
  // one. With a single slot the refill took three cycles on top of the port's two-cycle handshake.
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef struct packed {
    mem_req_t req;
    wbb_idx_t idx;
    bucket_t bucket;
    logic [RETIRE_COUNT_W-1:0] retire;
  } out_entry_t;

  out_entry_t out_push_data;
  out_entry_t out_head[NUM_MEM_PORTS];
  logic [NUM_MEM_PORTS-1:0] out_push;
  logic [NUM_MEM_PORTS-1:0] out_empty;
  logic [OutCountW-1:0] out_count[NUM_MEM_PORTS];

  // The head of a port's queue is its oldest entry not yet read out.
  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_queue
    logic [ENTRIES-1:0] waiting;

    always_comb begin
      for (int i = 0; i < ENTRIES; i++) begin
        waiting[i] = entry_valid[i] && !started[i] && (entry_port[i] == mem_port_idx_t'(p));
      end
    end

    always_comb begin
      queue_head[p] = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (waiting[i] && ((entry_older[i] & waiting) == '0)) begin
          queue_head[p] = WBB_IDX_W'(i);
        end
      end
    end

    assign queue_empty[p] = (waiting == '0);
    assign head_request[p] = !queue_empty[p] && data_ready[queue_head[p]] &&
        ((out_count[p] + OutCountW'(out_push[p])) < OutCountW'(OutDepth)) && !merge_fire &&
        !read_blocked[queue_head[p]];
  end

  // the granted port's index is all that is read
  /* verilator lint_off PINCONNECTEMPTY */
  idl_rr_arb #(
      .N(NUM_MEM_PORTS)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (head_request),
      .advance    (1'b1),
      .grant      (),
      .grant_idx  (read_port),
      .grant_valid(read_fire)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign read_idx = queue_head[read_port];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
    end else begin
      capture_valid <= read_fire;
    end
  end

  always_ff @(posedge clk) begin
    capture_port <= mem_port_idx_t'(read_port);
    capture_idx  <= read_idx;
  end

  // output slots
  always_comb begin
    out_push_data.req = '0;
    out_push_data.req.op = MREQ_WRITE;
    out_push_data.req.line = entry_line[capture_idx];
    out_push_data.req.poison = entry_poison[capture_idx];
    out_push_data.req.strobe = from_alloc[capture_idx] ? alloc_rdata.strobe : evict_row.strobe;
    out_push_data.req.data = from_alloc[capture_idx] ? alloc_rdata.data : evict_row.data;
    out_push_data.idx = capture_idx;
    out_push_data.bucket = entry_bucket[capture_idx];
    out_push_data.retire = entry_retire[capture_idx];
  end

  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_port
    assign out_push[p] = capture_valid && (capture_port == mem_port_idx_t'(p));

    // full is implied by the room check of the read request
    /* verilator lint_off PINCONNECTEMPTY */
    idl_fifo #(
        .WIDTH($bits(out_entry_t)),
        .DEPTH(OutDepth)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (out_push[p]),
        .push_data(out_push_data),
        .full     (),
        .pop      (out_valid[p] && out_ready[p]),
        .pop_data (out_head[p]),
        .empty    (out_empty[p]),
        .count    (out_count[p])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign out_valid[p] = !out_empty[p];
    assign out_req[p] = out_head[p].req;
    assign out_idx[p] = out_head[p].idx;
    assign out_bucket[p] = out_head[p].bucket;
    assign out_retire[p] = out_head[p].retire;

    assign out_ready[p] = mem_req_if[p].ready;
    assign mem_req_if[p].valid = out_valid[p];
    assign mem_req_if[p].req = out_req[p];

    assign retire_valid[p] = out_valid[p] && out_ready[p] && (out_retire[p] != '0);
    assign retire_bucket[p] = out_bucket[p];
    assign retire_count[p] = out_retire[p];
  end

  always_comb begin
    taken_sel = '0;
    for (int p = 0; p < NUM_MEM_PORTS; p++) begin
      if (out_valid[p] && out_ready[p]) begin
        taken_sel[out_idx[p]] = 1'b1;
      end
    end
  end

endmodule
