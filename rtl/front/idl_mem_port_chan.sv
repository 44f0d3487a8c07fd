module idl_mem_port_chan
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned QUEUE_DEPTH = 2,
    parameter int unsigned OUT_DEPTH = 4,
    localparam int unsigned SliceW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1,
    localparam int unsigned ShareW = 4,
    localparam int unsigned AxiCacheW = 4,
    localparam int unsigned AxiProtW = 3
) (
    input logic clk,
    input logic rst_n,

    // slice requests for this port
    input  logic     [NUM_SLICES-1:0] req_valid,
    input  mem_req_t                  req_data [NUM_SLICES],
    output logic     [NUM_SLICES-1:0] req_ready,

    // drain share
    input logic                  reserve_active,
    input logic [    ShareW-1:0] share_limit,
    input logic [NUM_SLICES-1:0] slice_draining,

    // write address
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic [   MEM_ID_W-1:0] m_axi_awid,
    output logic [     ADDR_W-1:0] m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] m_axi_awlen,
    output logic [ AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [AXI_BURST_W-1:0] m_axi_awburst,
    output logic [  AxiCacheW-1:0] m_axi_awcache,
    output logic [   AxiProtW-1:0] m_axi_awprot,
    output logic                   m_axi_awuser,

    // write data
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [MEM_DATA_W-1:0] m_axi_wdata,
    output logic [MEM_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,

    // write response
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  MEM_ID_W-1:0] m_axi_bid,
    input  logic [AXI_RESP_W-1:0] m_axi_bresp,

    // read address
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    output logic [   MEM_ID_W-1:0] m_axi_arid,
    output logic [     ADDR_W-1:0] m_axi_araddr,
    output logic [  AXI_LEN_W-1:0] m_axi_arlen,
    output logic [ AXI_SIZE_W-1:0] m_axi_arsize,
    output logic [AXI_BURST_W-1:0] m_axi_arburst,
    output logic [  AxiCacheW-1:0] m_axi_arcache,
    output logic [   AxiProtW-1:0] m_axi_arprot,

    // read data
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  MEM_ID_W-1:0] m_axi_rid,
    input  logic [MEM_DATA_W-1:0] m_axi_rdata,
    input  logic [AXI_RESP_W-1:0] m_axi_rresp,
    // single-beat reads, so rlast carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */

    // read data toward the slices
    output logic       fill_valid,
    output slice_idx_t fill_slice,
    output mem_rsp_t   fill_rsp,
    input  logic       fill_take,

    // errors
    output logic       write_error,
    output line_addr_t write_error_line,
    output slice_idx_t write_error_slice,
    output logic       read_error,
    output line_addr_t read_error_line,
    output slice_idx_t read_error_slice
);

  localparam int unsigned TrackW = $clog2(MEM_TRACKERS);
  localparam int unsigned CountW = $clog2(MEM_TRACKERS + 1);
  localparam int unsigned NumSlots = NUM_SLICES * QUEUE_DEPTH;
  localparam int unsigned SlotW = (NumSlots > 1) ? $clog2(NumSlots) : 1;
  localparam logic [AXI_SIZE_W-1:0] LineSize = AXI_SIZE_W'(OFFSET_W);
  localparam logic [AxiCacheW-1:0] MemCache = AxiCacheW'('b0011);
  localparam int unsigned PipeCountW = 2;

  typedef logic [TrackW-1:0] track_idx_t;

  typedef struct packed {
    track_idx_t id;
    line_addr_t line;
  } ar_entry_t;

  typedef struct packed {
    track_idx_t id;
    line_addr_t line;
    logic poison;
  } aw_entry_t;

  typedef struct packed {
    line_mask_t strobe;
    line_data_t data;
  } w_entry_t;

  localparam int unsigned OutCountW = $clog2(OUT_DEPTH + 1);

  logic running;

  // queues
  logic [NumSlots-1:0] cand_hot;
  logic [NUM_SLICES-1:0] cand_valid;
  mem_req_t cand_req[NUM_SLICES];
  logic [SlotW-1:0] cand_slot[NUM_SLICES];
  logic [NumSlots-1:0] slot_valid;
  logic [NumSlots-1:0] slot_write;
  logic [NumSlots-1:0] slot_ready;
  logic [NumSlots-1:0] slot_ok;
  logic [NumSlots-1:0] slot_drain;
  mem_req_t read_req;
  logic probe_older_match;
  logic [SlotW-1:0] probe_older_slot;
  logic [NumSlots-1:0] pop_slot;

  // tracker
  logic probe_match;
  track_idx_t probe_idx;
  logic alloc_valid;
  logic alloc_ready;
  track_idx_t alloc_idx;
  logic [CountW-1:0] free_count;
  logic r_free;
  line_addr_t r_line;
  slice_idx_t r_slice;
  mshr_idx_t r_mshr;
  logic b_free;
  line_addr_t b_line;
  slice_idx_t b_slice;

  // arbitration
  logic [NumSlots-1:0] waiting;
  logic [NumSlots-1:0] wait_track;
  logic [NumSlots-1:0] wait_queue;
  logic [NumSlots-1:0] in_pipe;
  track_idx_t wait_idx[NumSlots];
  logic [SlotW-1:0] wait_slot[NumSlots];
  logic [NUM_SLICES-1:0] eligible;
  logic [NUM_SLICES-1:0] drain_head;
  logic [NUM_SLICES-1:0] drain_request;
  logic [NUM_SLICES-1:0] any_request;
  logic [NUM_SLICES-1:0] arb_request;
  logic [NUM_SLICES-1:0] arb_grant;
  logic [NumSlots-1:0] grant_slots;
  logic [SliceW-1:0] arb_idx;
  logic arb_valid;
  logic [CountW-1:0] reserve_level;
  logic [PipeCountW-1:0] pipe_count;
  logic normal_room;
  logic drain_room;
  logic priority_mode;
  logic [ShareW-1:0] share_count;
  logic [ShareW-1:0] share_seen;
  logic pick_drain;

  // check stage
  logic s1_valid;
  logic [NumSlots-1:0] s1_hot;
  logic [SliceW-1:0] s1_slice;
  logic [SlotW-1:0] s1_slot;
  line_addr_t s1_line;
  logic s1_drain;
  logic s1_write;

  // decide stage
  logic s2_valid;
  logic [NumSlots-1:0] s2_hot;
  logic [SliceW-1:0] s2_slice;
  logic [SlotW-1:0] s2_slot;
  mem_req_t s2_req;
  logic s2_drain;
  logic s2_match;
  track_idx_t s2_match_idx;
  logic s2_queue_block;
  logic [SlotW-1:0] s2_queue_slot;
  logic s2_wait_track;
  logic s2_wait_queue;
  logic s2_write;
  logic s2_free_hit;
  logic s2_blocked;
  logic s2_track_room;

  // output queues
  ar_entry_t ar_push_data;
  ar_entry_t ar_head;
  // room is counted ahead in read_pending and write_pending; the full flags feed the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic ar_full;
  logic aw_full;
  logic w_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ar_empty;
  logic [OutCountW-1:0] ar_count;
  aw_entry_t aw_push_data;
  aw_entry_t aw_head;
  logic aw_empty;
  // every AW entry has its W entry, which leaves later, so w_count covers both
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OutCountW-1:0] aw_count;
  /* verilator lint_on UNUSEDSIGNAL */
  w_entry_t w_push_data;
  w_entry_t w_head;
  logic w_empty;
  logic [OutCountW-1:0] w_count;
  logic [OutCountW:0] read_pending;
  logic [OutCountW:0] write_pending;
  logic read_room;
  logic write_room;
  logic [OutCountW-1:0] w_credit;
  logic ar_push;
  logic aw_push;
  logic aw_fire;
  logic w_fire;
  logic ar_fire;

  // downstream responses
  typedef struct packed {
    track_idx_t id;
    logic [AXI_RESP_W-1:0] resp;
    line_data_t data;
  } r_entry_t;

  localparam int unsigned RDepth = 2;
  localparam int unsigned RCountW = $clog2(RDepth + 1);

  r_entry_t r_push_data;
  r_entry_t r_head;
  logic r_full;
  logic r_empty;
  // occupancy is visible through full and empty
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RCountW-1:0] r_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic r_accept;
  logic r_take;
  track_idx_t r_free_idx;
  line_addr_t fill_line;
  logic b_valid_q;
  track_idx_t b_id_q;
  logic [AXI_RESP_W-1:0] b_resp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  idl_mem_port_queue #(
      .NUM_SLICES (NUM_SLICES),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .running          (running),
      .req_valid        (req_valid),
      .req_data         (req_data),
      .req_ready        (req_ready),
      .slot_valid       (slot_valid),
      .slot_write       (slot_write),
      .slot_ready       (slot_ready),
      .cand_hot         (cand_hot),
      .cand_valid       (cand_valid),
      .cand_req         (cand_req),
      .cand_slot        (cand_slot),
      .read_slot        (s1_slot),
      .read_req         (read_req),
      .probe_slot       (s1_slot),
      .probe_line       (s1_line),
      .probe_older_match(probe_older_match),
      .probe_older_slot (probe_older_slot),
      .pop_slot         (pop_slot)
  );

  idl_mem_port_track u_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .probe_line (s1_line),
      .probe_match(probe_match),
      .probe_idx  (probe_idx),
      .alloc_valid(alloc_valid),
      .alloc_line (s2_req.line),
      .alloc_slice(slice_idx_t'(s2_slice)),
      .alloc_mshr (s2_req.mshr),
      .alloc_ready(alloc_ready),
      .alloc_idx  (alloc_idx),
      .free_count (free_count),
      .r_look_idx (r_head.id),
      .r_free     (r_free),
      .r_idx      (r_free_idx),
      .r_line     (r_line),
      .r_slice    (r_slice),
      .r_mshr     (r_mshr),
      .b_free     (b_free),
      .b_idx      (b_id_q),
      .b_line     (b_line),
      .b_slice    (b_slice)
  );

  // eligible candidates
  // A slot that waits for an older entry of its line, or that is already in
  // the check pipeline, stays out, so it never holds back the other slots of
  // its slice or the other slices.
  assign reserve_level = reserve_active ? CountW'(MEM_RSV_TRACKERS) : '0;
  assign pipe_count = PipeCountW'(s1_valid) + PipeCountW'(s2_valid);
  assign normal_room = free_count > reserve_level + CountW'(pipe_count);
  assign drain_room = free_count > CountW'(pipe_count);

  // output room counts the candidates already in the pipeline, so a
  // candidate never fails for want of an output slot
  assign read_pending = (OutCountW + 1)'(ar_count) + (OutCountW + 1)'(s1_valid && !s1_write) +
      (OutCountW + 1)'(s2_valid && !s2_write);
  assign write_pending = (OutCountW + 1)'(w_count) + (OutCountW + 1)'(s1_valid && s1_write) +
      (OutCountW + 1)'(s2_valid && s2_write);
  assign read_room = read_pending < (OutCountW + 1)'(OUT_DEPTH);
  assign write_room = write_pending < (OutCountW + 1)'(OUT_DEPTH);

  // The requests to the arbiter come from the slots directly, and the age
  // pick among a slice's slots runs beside the arbiter, to keep it off the
  // path into the check stage.
  assign in_pipe = s1_hot | s2_hot;

  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      slot_ok[k] = slot_valid[k] && !waiting[k] && !in_pipe[k] &&
          (slot_write[k] ? write_room : read_room);
      slot_drain[k] = slot_ok[k] && slot_write[k] && reserve_active &&
          slice_draining[k/QUEUE_DEPTH];
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      eligible[s] = |slot_ok[s*QUEUE_DEPTH+:QUEUE_DEPTH];
      drain_head[s] = |slot_drain[s*QUEUE_DEPTH+:QUEUE_DEPTH];
      drain_request[s] = drain_head[s] && drain_room;
      any_request[s] = drain_request[s] || (eligible[s] && normal_room);
    end
  end

  // drain share
  // After share_limit grants to other requests in a row, only draining
  // write-backs may be picked while one is eligible. The count takes each grant
  // from the check stage a cycle later, so the arbiter's outcome ends at flops.
  always_comb begin
    share_seen = share_count;
    if (s1_valid) begin
      if (s1_drain) begin
        share_seen = '0;
      end else if (share_count != '1) begin
        share_seen = share_count + 1'b1;
      end
    end
  end

  assign priority_mode = (|drain_request) && (share_seen >= share_limit);
  assign arb_request   = priority_mode ? drain_request : any_request;

  idl_rr_arb #(
      .N(NUM_SLICES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (arb_request),
      .advance    (1'b1),
      .grant      (arb_grant),
      .grant_idx  (arb_idx),
      .grant_valid(arb_valid)
  );

  assign slot_ready = priority_mode ? slot_drain : slot_ok;
  assign pick_drain = |(cand_hot & grant_slots & slot_drain);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      share_count <= '0;
    end else begin
      share_count <= share_seen;
    end
  end

  // check stage
  // The slots in the pipeline are kept one-hot, so the next pick masks them
  // without decoding a slot number.
  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      grant_slots[k] = arb_grant[k/QUEUE_DEPTH];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_hot   <= '0;
    end else begin
      s1_valid <= arb_valid;
      s1_hot   <= cand_hot & grant_slots;
    end
  end

  always_ff @(posedge clk) begin
    if (arb_valid) begin
      s1_slice <= arb_idx;
      s1_slot  <= cand_slot[arb_idx];
      s1_line  <= cand_req[arb_idx].line;
      s1_drain <= pick_drain;
      s1_write <= (cand_req[arb_idx].op == MREQ_WRITE);
    end
  end

  // decide stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_hot   <= '0;
    end else begin
      s2_valid <= s1_valid;
      s2_hot   <= s1_hot;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_slice <= s1_slice;
      s2_slot <= s1_slot;
      s2_req <= read_req;
      s2_drain <= s1_drain;
      s2_match <= probe_match;
      s2_match_idx <= probe_idx;
      s2_queue_block <= probe_older_match;
      s2_queue_slot <= probe_older_slot;
    end
  end

  assign s2_write = (s2_req.op == MREQ_WRITE);
  assign s2_free_hit = (r_free && (r_free_idx == s2_match_idx)) ||
      (b_free && (b_id_q == s2_match_idx));
  assign s2_blocked = s2_queue_block || (s2_match && !s2_free_hit);
  assign s2_track_room = s2_drain ? (free_count != '0) : (free_count > reserve_level);
  assign alloc_valid = s2_valid && !s2_blocked && s2_track_room && alloc_ready;

  assign pop_slot = alloc_valid ? s2_hot : '0;

  // same-line waits
  // A slot behind a live entry of its line waits for that entry's response.
  // A slot behind an older queued request of its line, in its own slice or
  // another, waits until that request leaves its queue, then checks again.
  assign s2_wait_track = s2_valid && s2_match && !s2_free_hit;
  assign s2_wait_queue = s2_valid && s2_queue_block && !s2_wait_track;
  assign waiting = wait_track | wait_queue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_track <= '0;
      wait_queue <= '0;
    end else begin
      for (int unsigned k = 0; k < NumSlots; k++) begin
        if (s2_wait_track && s2_hot[k]) begin
          wait_track[k] <= 1'b1;
        end else if ((r_free && (r_free_idx == wait_idx[k])) ||
                     (b_free && (b_id_q == wait_idx[k]))) begin
          wait_track[k] <= 1'b0;
        end
        if (s2_wait_queue && s2_hot[k]) begin
          wait_queue[k] <= 1'b1;
        end else if (pop_slot[wait_slot[k]]) begin
          wait_queue[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_wait_track) begin
      wait_idx[s2_slot] <= s2_match_idx;
    end
    if (s2_wait_queue) begin
      wait_slot[s2_slot] <= s2_queue_slot;
    end
  end

  // output queues
  assign ar_push = alloc_valid && !s2_write;
  assign aw_push = alloc_valid && s2_write;
  assign ar_push_data = '{id: alloc_idx, line: s2_req.line};
  assign aw_push_data = '{id: alloc_idx, line: s2_req.line, poison: s2_req.poison};
  assign w_push_data = '{strobe: s2_req.strobe, data: s2_req.data};
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;

  idl_fifo #(
      .WIDTH($bits(ar_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ar_push),
      .push_data(ar_push_data),
      .full     (ar_full),
      .pop      (ar_fire),
      .pop_data (ar_head),
      .empty    (ar_empty),
      .count    (ar_count)
  );

  idl_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_push),
      .push_data(aw_push_data),
      .full     (aw_full),
      .pop      (aw_fire),
      .pop_data (aw_head),
      .empty    (aw_empty),
      .count    (aw_count)
  );

  idl_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_push),
      .push_data(w_push_data),
      .full     (w_full),
      .pop      (w_fire),
      .pop_data (w_head),
      .empty    (w_empty),
      .count    (w_count)
  );

  // W of a write leaves only after its AW, so a count of sent AWs gates W
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_credit <= '0;
    end else begin
      w_credit <= w_credit + OutCountW'(aw_fire) - OutCountW'(w_fire);
    end
  end

  // read address
  assign m_axi_arvalid = !ar_empty;
  assign m_axi_arid = MEM_ID_W'(ar_head.id);
  assign m_axi_araddr = {ar_head.line, OFFSET_W'(0)};
  assign m_axi_arlen = '0;
  assign m_axi_arsize = LineSize;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arcache = MemCache;
  assign m_axi_arprot = '0;

  // write address and data
  assign m_axi_awvalid = !aw_empty;
  assign m_axi_awid = MEM_ID_W'(aw_head.id);
  assign m_axi_awaddr = {aw_head.line, OFFSET_W'(0)};
  assign m_axi_awlen = '0;
  assign m_axi_awsize = LineSize;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = MemCache;
  assign m_axi_awprot = '0;
  assign m_axi_awuser = aw_head.poison;
  assign m_axi_wvalid = !w_empty && (w_credit != '0);
  assign m_axi_wdata = w_head.data;
  assign m_axi_wstrb = w_head.strobe;
  assign m_axi_wlast = 1'b1;

  // write response
  // B and R are registered on input, so the tracker frees from registers and no path runs from
  // the downstream ports into the allocation decision.
  assign m_axi_bready = running;
  assign b_free = b_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid && m_axi_bready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b_id_q   <= track_idx_t'(m_axi_bid);
      b_resp_q <= m_axi_bresp;
    end
  end

  // read data
  // A beat waits in the input queue until the fill register is free, reads its tracker entry as
  // it leaves, and frees the entry in the next cycle.
  assign m_axi_rready = running && !r_full;
  assign r_accept = m_axi_rvalid && m_axi_rready;
  assign r_push_data = '{id: track_idx_t'(m_axi_rid), resp: m_axi_rresp, data: m_axi_rdata};
  assign r_take = !r_empty && (!fill_valid || fill_take);

  idl_fifo #(
      .WIDTH($bits(r_entry_t)),
      .DEPTH(RDepth)
  ) u_r_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (r_accept),
      .push_data(r_push_data),
      .full     (r_full),
      .pop      (r_take),
      .pop_data (r_head),
      .empty    (r_empty),
      .count    (r_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_free <= 1'b0;
    end else begin
      r_free <= r_take;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      r_free_idx <= r_head.id;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
    end else if (r_take) begin
      fill_valid <= 1'b1;
    end else if (fill_take) begin
      fill_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      fill_line  <= r_line;
      fill_slice <= r_slice;
      fill_rsp   <= '{mshr: r_mshr, error: (r_head.resp != RESP_OKAY), data: r_head.data};
    end
  end

  // errors
  // a read error is reported as its fill leaves for the slice
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_error <= 1'b0;
      read_error  <= 1'b0;
    end else begin
      write_error <= b_free && (b_resp_q != RESP_OKAY);
      read_error  <= fill_take && fill_rsp.error;
    end
  end

  always_ff @(posedge clk) begin
    if (b_free) begin
      write_error_line  <= b_line;
      write_error_slice <= b_slice;
    end
    if (fill_take) begin
      read_error_line  <= fill_line;
      read_error_slice <= fill_slice;
    end
  end

endmodule
