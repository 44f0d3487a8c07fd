module idl_place_formal
  import idl_pkg::*;
  import idl_rsv_store_pkg::*;
  import idl_place_formal_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 2,
    parameter int unsigned SETS = 4,
    parameter int unsigned INFLIGHT_W = 11,
    localparam int unsigned SetW = $clog2(SETS),
    localparam int unsigned TagW = LINE_ADDR_W - SetW
) (
    input logic clk,

    // memory, one in-order responder per downstream port
    input logic [NUM_MEM_PORTS-1:0]                 mem_arready,
    input logic [NUM_MEM_PORTS-1:0]                 mem_rvalid,
    input logic [NUM_MEM_PORTS-1:0][AXI_RESP_W-1:0] mem_rresp,
    input logic [NUM_MEM_PORTS-1:0]                 mem_awready,
    input logic [NUM_MEM_PORTS-1:0]                 mem_wready,
    input logic [NUM_MEM_PORTS-1:0]                 mem_bvalid,
    input logic [NUM_MEM_PORTS-1:0][AXI_RESP_W-1:0] mem_bresp,

    // hold queue tracers
    input logic [MAX_HOLD_QUEUES-1:0] trace_pick,

    // watched line, taken in the reset cycle
    input logic [LINE_BITS-1:0] watch_pick
);

  localparam int unsigned Groups = (SETS > GROUP_SETS) ? SETS / GROUP_SETS : 1;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned MemDepth = 2;
  localparam int unsigned Places = NUM_SLICES * (NUM_WAYS + RSV_ROW_ENTRIES);
  localparam int unsigned PlaceW = $clog2(Places + 1);

  // reset in the first cycle only
  logic rst_n;
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  assign rst_n = !first;

  // The top level as built, with the ingress ports and the registers replaced by free requests
  // and firmware moves (idl_ingress_cut.sv and idl_regs_cut.sv). The clock gate passes the clock.
  logic [NUM_MEM_PORTS-1:0] m_axi_awvalid;
  logic [NUM_MEM_PORTS-1:0][MEM_ID_W-1:0] m_axi_awid;
  logic [NUM_MEM_PORTS-1:0] m_axi_wvalid;
  logic [NUM_MEM_PORTS-1:0] m_axi_bready;
  logic [NUM_MEM_PORTS-1:0][MEM_ID_W-1:0] m_axi_bid;
  logic [NUM_MEM_PORTS-1:0] m_axi_arvalid;
  logic [NUM_MEM_PORTS-1:0][MEM_ID_W-1:0] m_axi_arid;
  logic [NUM_MEM_PORTS-1:0] m_axi_rready;
  logic [NUM_MEM_PORTS-1:0][MEM_ID_W-1:0] m_axi_rid;
  logic [NUM_MEM_PORTS-1:0] m_axi_arready;
  logic [NUM_MEM_PORTS-1:0] m_axi_rvalid;
  logic [NUM_MEM_PORTS-1:0] m_axi_awready;
  logic [NUM_MEM_PORTS-1:0] m_axi_bvalid;
  logic [NUM_SLICES-1:0] qreqn;

  idl_top #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS)
  ) u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid('0),
      .s_axi_awready(),
      .s_axi_awid   ('0),
      .s_axi_awaddr ('0),
      .s_axi_awlen  ('0),
      .s_axi_awsize ('0),
      .s_axi_awburst('0),
      .s_axi_awlock ('0),
      .s_axi_awcache('0),
      .s_axi_awprot ('0),
      .s_axi_awqos  ('0),
      .s_axi_awuser ('0),
      .s_axi_awatop ('0),
      .s_axi_wvalid ('0),
      .s_axi_wready (),
      .s_axi_wdata  ('0),
      .s_axi_wstrb  ('0),
      .s_axi_wlast  ('0),
      .s_axi_bvalid (),
      .s_axi_bready ('0),
      .s_axi_bid    (),
      .s_axi_bresp  (),
      .s_axi_arvalid('0),
      .s_axi_arready(),
      .s_axi_arid   ('0),
      .s_axi_araddr ('0),
      .s_axi_arlen  ('0),
      .s_axi_arsize ('0),
      .s_axi_arburst('0),
      .s_axi_arlock ('0),
      .s_axi_arcache('0),
      .s_axi_arprot ('0),
      .s_axi_arqos  ('0),
      .s_axi_aruser ('0),
      .s_axi_rvalid (),
      .s_axi_rready ('0),
      .s_axi_rid    (),
      .s_axi_rdata  (),
      .s_axi_rresp  (),
      .s_axi_rlast  (),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (),
      .m_axi_awlen  (),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awuser (),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (mem_wready),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (mem_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (),
      .m_axi_arlen  (),
      .m_axi_arsize (),
      .m_axi_arburst(),
      .m_axi_arcache(),
      .m_axi_arprot (),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  ('0),
      .m_axi_rresp  (mem_rresp),
      .m_axi_rlast  ({NUM_MEM_PORTS{1'b1}}),
      .qreqn        (qreqn),
      .qactive      (),
      .qacceptn     (qreqn),
      .qdeny        ('0),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        ('0),
      .pwdata       ('0),
      .pstrb        ('0),
      .pprot        ('0),
      .prdata       (),
      .pready       (),
      .pslverr      (),
      .irq          ()
  );

  // Each downstream port answers in order, with at most two reads and two writes outstanding. A
  // write is answered once its data has arrived. The read data are zero, because no property reads
  // them, and the response codes are free.
  for (genvar m = 0; m < NUM_MEM_PORTS; m++) begin : g_memory
    logic [MemDepth-1:0][MEM_ID_W-1:0] read_ids;
    logic [1:0] reads;
    logic [MemDepth-1:0][MEM_ID_W-1:0] write_ids;
    logic [1:0] writes;
    logic [1:0] beats;
    logic ar_take;
    logic r_take;
    logic aw_take;
    logic w_take;
    logic b_take;

    assign m_axi_arready[m] = mem_arready[m] && reads < 2'(MemDepth);
    assign m_axi_rvalid[m] = mem_rvalid[m] && reads != '0;
    assign m_axi_rid[m] = read_ids[0];
    assign m_axi_awready[m] = mem_awready[m] && writes < 2'(MemDepth);
    assign m_axi_bvalid[m] = mem_bvalid[m] && writes != '0 && beats != '0;
    assign m_axi_bid[m] = write_ids[0];

    assign ar_take = m_axi_arvalid[m] && m_axi_arready[m];
    assign r_take = m_axi_rvalid[m] && m_axi_rready[m];
    assign aw_take = m_axi_awvalid[m] && m_axi_awready[m];
    assign w_take = m_axi_wvalid[m] && mem_wready[m];
    assign b_take = m_axi_bvalid[m] && m_axi_bready[m];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        reads  <= '0;
        writes <= '0;
        beats  <= '0;
      end else begin
        reads  <= reads + 2'(ar_take) - 2'(r_take);
        writes <= writes + 2'(aw_take) - 2'(b_take);
        beats  <= beats + 2'(w_take) - 2'(b_take);
      end
    end

    always_ff @(posedge clk) begin
      if (r_take) begin
        read_ids[0] <= read_ids[1];
      end
      if (ar_take) begin
        read_ids[r_take ? reads - 1'b1 : reads] <= m_axi_arid[m];
      end
      if (b_take) begin
        write_ids[0] <= write_ids[1];
      end
      if (aw_take) begin
        write_ids[b_take ? writes - 1'b1 : writes] <= m_axi_awid[m];
      end
    end

    // a write's data never run more than the queue ahead of its address
    always_comb begin
      if (w_take) begin
        assume (beats < 2'(MemDepth) + 1'b1);
      end
    end
  end

  // The watched line is taken from a free input in the reset cycle and held in a register after, so
  // it is one line for the whole trace. The reader drops the anyconst attribute.
  logic [LINE_BITS-1:0] watch_held;
  logic [LINE_BITS-1:0] watch_bits;
  line_addr_t watch_line;
  bucket_t watch;
  logic [SetW-1:0] watch_set;
  logic [TagW-1:0] watch_tag;
  logic [GroupW-1:0] watch_group;
  logic [MEMBER_W-1:0] watch_member;

  always_ff @(posedge clk) begin
    if (first) begin
      watch_held <= watch_pick;
    end
  end

  assign watch_bits = first ? watch_pick : watch_held;

  assign watch_line = line_addr_t'(watch_bits);
  assign watch = bucket_of(watch_line);
  assign watch_set = watch_line[SetW-1:0];
  assign watch_tag = watch_line[LINE_ADDR_W-1:SetW];
  assign watch_group = (Groups > 1) ? GroupW'(watch_set) : '0;
  assign watch_member = watch_line[SetW-1-:MEMBER_W];

  // Stored tags, read from the rows of the RAM model. A line is stored where a row written since
  // power-up holds it valid.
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

  logic [NUM_SLICES-1:0][NUM_WAYS-1:0] in_normal;
  logic [NUM_SLICES-1:0][RSV_ROW_ENTRIES-1:0] in_reserve;
  logic [NUM_SLICES-1:0] in_slice;
  logic [NUM_SLICES-1:0] normal_fresh;
  logic [NUM_SLICES-1:0] reserve_fresh;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_place
    logic normal_live;
    logic reserve_live;
    tag_row_t normal_row;
    rsv_row_t reserve_row;

    assign normal_live = u_top.gen_slice[s].u_slice.u_tag_pipe.u_lookup.u_tag_ram.g_store.was_powered &&
        u_top.slice_powered[s];
    assign reserve_live =
        u_top.gen_slice[s].u_slice.u_tag_pipe.u_rsv.u_rsv.u_row_ram.g_store.was_powered &&
        u_top.slice_powered[s];
    assign normal_fresh[s] =
        u_top.gen_slice[s].u_slice.u_tag_pipe.u_lookup.u_tag_ram.g_store.fresh[watch_set];
    assign reserve_fresh[s] =
        u_top.gen_slice[s].u_slice.u_tag_pipe.u_rsv.u_rsv.u_row_ram.g_store.fresh[watch_group];
    assign normal_row =
        tag_row_t'(u_top.gen_slice[s].u_slice.u_tag_pipe.u_lookup.u_tag_ram.g_store.store[watch_set]);
    assign reserve_row = rsv_row_t'(
        u_top.gen_slice[s].u_slice.u_tag_pipe.u_rsv.u_rsv.u_row_ram.g_store.store[watch_group]);

    // The model's power tracking has no reset, as the RAMs have none. It starts as after a power-down,
    // so that no row counts as written before its first write.
    always_comb begin
      if (first) begin
        assume (!u_top.gen_slice[s].u_slice.u_tag_pipe.u_lookup.u_tag_ram.g_store.was_powered);
        assume (!u_top.gen_slice[s].u_slice.u_tag_pipe.u_rsv.u_rsv.u_row_ram.g_store.was_powered);
      end
    end

    for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
      assign in_normal[s][w] = normal_live && normal_fresh[s] &&
          normal_row.way[w].valid && normal_row.way[w].tag == watch_tag;
    end

    for (genvar e = 0; e < RSV_ROW_ENTRIES; e++) begin : g_entry
      assign in_reserve[s][e] = reserve_live && reserve_fresh[s] &&
          reserve_row.entry[e].valid && reserve_row.entry[e].member == watch_member &&
          reserve_row.entry[e].tag == watch_tag;
    end

    assign in_slice[s] = |in_normal[s] || |in_reserve[s];
  end

  logic [PlaceW-1:0] places;
  logic wrong_slice;

  always_comb begin
    places = '0;
    wrong_slice = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        places = places + PlaceW'(in_normal[s][w]);
      end
      for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
        places = places + PlaceW'(in_reserve[s][e]);
      end
      if (in_slice[s] && u_top.bucket_ctl.slice[watch] != slice_idx_t'(s)) begin
        wrong_slice = 1'b1;
      end
    end
  end

  // single placement
  one_place :
  assert property (@(posedge clk) !rst_n || places <= PlaceW'(1));

  only_in_mapped_slice :
  assert property (@(posedge clk) !rst_n || !wrong_slice);

  // nothing lost or duplicated through a hold queue
  logic [MAX_HOLD_QUEUES-1:0] push_take;
  bucket_t [MAX_HOLD_QUEUES-1:0] push_bucket;
  logic [MAX_HOLD_QUEUES-1:0] pop_take;
  bucket_t [MAX_HOLD_QUEUES-1:0] pop_bucket;

  for (genvar h = 0; h < MAX_HOLD_QUEUES; h++) begin : g_hold
    assign push_take[h] = u_top.hold_in[h].valid && u_top.hold_in[h].ready;
    assign push_bucket[h] = u_top.hold_in[h].req.bucket;
    assign pop_take[h] = u_top.hold_req[h].valid && u_top.hold_req[h].ready;
    assign pop_bucket[h] = u_top.hold_req[h].req.bucket;

    idl_hold_queue_prop u_hold_queue_prop (
        .clk      (clk),
        .rst_n    (rst_n),
        .pick     (trace_pick[h]),
        .push_take(push_take[h]),
        .push_req (u_top.hold_in[h].req),
        .pop_valid(u_top.hold_req[h].valid),
        .pop_take (pop_take[h]),
        .pop_req  (u_top.hold_req[h].req),
        .flipped  (u_top.hold_flipped[h]),
        .empty    (u_top.hold_empty[h])
    );
  end

  // hold before flip, counts and order of the watched bucket
  logic [NUM_SLICES-1:0] slice_take;
  bucket_t [NUM_SLICES-1:0] slice_bucket;
  logic [NUM_SLICES-1:0] slice_from_hold;
  logic [NUM_SLICES-1:0] retire_valid;
  retire_t [NUM_SLICES-1:0] retire;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_route
    assign slice_take[s] = u_top.slice_req[s].valid && u_top.slice_req[s].ready;
    assign slice_bucket[s] = u_top.slice_req[s].req.bucket;
    assign slice_from_hold[s] = |u_top.u_xbar_req.out_hold[s];
    assign retire_valid[s] = u_top.slice_retire[s].valid;
    assign retire[s] = u_top.slice_retire[s].retire;
  end

  idl_handoff_prop #(
      .NUM_SLICES(NUM_SLICES),
      .INFLIGHT_W(INFLIGHT_W)
  ) u_handoff_prop (
      .clk             (clk),
      .rst_n           (rst_n),
      .watch           (watch),
      .port_take       (u_top.inc_valid | u_top.bound_valid),
      .port_bucket     (u_top.inc_bucket),
      .hold_push       (push_take),
      .hold_push_bucket(push_bucket),
      .hold_pop        (pop_take),
      .hold_pop_bucket (pop_bucket),
      .slice_take      (slice_take),
      .slice_bucket    (slice_bucket),
      .slice_from_hold (slice_from_hold),
      .retire_valid    (retire_valid),
      .retire          (retire),
      .table_state     (u_top.bucket_ctl.state),
      .table_slice     (u_top.bucket_ctl.slice),
      .flip_valid      (u_top.bucket_ctl.flip_valid),
      .flip_bucket     (u_top.bucket_ctl.flip_bucket),
      .inflight        (u_top.u_bucket_map.inflight),
      .queue_busy      (u_top.u_bucket_map.queue_busy),
      .queue_bucket    (u_top.u_bucket_map.queue_bucket),
      .queue_bound     (u_top.u_bucket_map.queue_bound),
      .queue_bound_inc (u_top.u_bucket_map.bound_inc)
  );

  // steps of a move, to show how far a bounded run reaches
  logic watched_arrival;

  always_comb begin
    watched_arrival = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (slice_take[s] && slice_bucket[s] == watch) begin
        watched_arrival = 1'b1;
      end
    end
  end

  watched_arrives :
  cover property (@(posedge clk) rst_n && watched_arrival);

  line_stored :
  cover property (@(posedge clk) rst_n && |in_slice);

  watched_draining :
  cover property (@(posedge clk) rst_n && u_top.bucket_ctl.state[watch] == BKT_DRAINING);

  watched_held :
  cover property (@(posedge clk) rst_n && u_top.bucket_ctl.state[watch] == BKT_HELD);

  watched_flips :
  cover property (@(posedge clk) rst_n && u_top.bucket_ctl.flip_valid &&
      u_top.bucket_ctl.flip_bucket == watch);

  // A complete move from reset: the watched line is stored in its home slice, the bucket drains,
  // is walked, held and flipped, and a request of the bucket reaches the other slice.
  slice_idx_t home;
  logic stored_at_home;
  logic moved_arrival;

  assign home = slice_idx_t'(int'(watch) % NUM_SLICES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored_at_home <= 1'b0;
    end else if (in_slice[home]) begin
      stored_at_home <= 1'b1;
    end
  end

  always_comb begin
    moved_arrival = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (slice_take[s] && slice_bucket[s] == watch && slice_idx_t'(s) != home) begin
        moved_arrival = 1'b1;
      end
    end
  end

  move_complete :
  cover property (@(posedge clk) rst_n && stored_at_home && moved_arrival);

  // The cover engine did not reach the move in its time, so the same trace is also sought as the
  // failure of a bounded check with the cover point negated.
`ifdef PLACE_REACH
  move_not_complete :
  assert property (@(posedge clk) !rst_n || !(stored_at_home && moved_arrival));
`endif

endmodule
