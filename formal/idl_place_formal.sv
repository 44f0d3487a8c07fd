module idl_place_formal
  import idl_pkg::*;
  import idl_rsv_store_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 2,
    parameter int unsigned SETS = 4,
    parameter int unsigned ACTIVE_PORTS = 2,
    parameter int unsigned LINE_BITS = 4,
    parameter int unsigned INFLIGHT_W = 11,
    localparam int unsigned SetW = $clog2(SETS),
    localparam int unsigned TagW = LINE_ADDR_W - SetW
) (
    input logic clk,

    // upstream requests on the active ports
    input logic     [ACTIVE_PORTS-1:0]                port_valid,
    input logic     [ACTIVE_PORTS-1:0]                port_write,
    input logic     [ACTIVE_PORTS-1:0]                port_full,
    input logic     [ACTIVE_PORTS-1:0][LINE_BITS-1:0] port_line,
    input logic     [   NUM_PORTS-1:0]                port_rsp_ready,

    // firmware moves
    input logic       move_valid,
    input bucket_t    move_bucket,
    input slice_idx_t move_slice,

    // memory, one in-order responder per downstream port
    input logic [NUM_MEM_PORTS-1:0]                 mem_arready,
    input logic [NUM_MEM_PORTS-1:0]                 mem_rvalid,
    input logic [NUM_MEM_PORTS-1:0][AXI_RESP_W-1:0] mem_rresp,
    input logic [NUM_MEM_PORTS-1:0]                 mem_awready,
    input logic [NUM_MEM_PORTS-1:0]                 mem_wready,
    input logic [NUM_MEM_PORTS-1:0]                 mem_bvalid,
    input logic [NUM_MEM_PORTS-1:0][AXI_RESP_W-1:0] mem_bresp,

    // hold queue tracers
    input logic [MAX_HOLD_QUEUES-1:0] trace_pick
);

  localparam int unsigned MemReqs = NUM_SLICES * NUM_MEM_PORTS;
  localparam int unsigned HoldIdxW = $clog2(MAX_HOLD_QUEUES);
  localparam int unsigned Groups = (SETS > GROUP_SETS) ? SETS / GROUP_SETS : 1;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned RsvDepth = (Groups > 1) ? Groups : 2;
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

  // unit connections, as at the top level without the ingress and the registers
  idl_cfg_if cfg ();
  idl_line_req_if port_req[NUM_PORTS] ();
  idl_line_rsp_if port_rsp[NUM_PORTS] ();
  idl_line_req_if hold_in[MAX_HOLD_QUEUES] ();
  idl_line_req_if hold_req[MAX_HOLD_QUEUES] ();
  idl_bucket_ctl_if bucket_ctl ();
  idl_line_req_if slice_req[NUM_SLICES] ();
  idl_line_rsp_if slice_rsp[NUM_SLICES] ();
  idl_retire_if slice_retire[NUM_SLICES] ();
  idl_mem_req_if mem_req[MemReqs] ();
  idl_mem_rsp_if mem_rsp[NUM_SLICES] ();
  idl_event_if slice_events[NUM_SLICES] ();
  idl_slice_ctl_if slice_ctl[NUM_SLICES] ();
  idl_reconfig_regs_if reconfig_regs ();

  bucket_t [NUM_PORTS-1:0] lookup_bucket;
  slice_idx_t [NUM_PORTS-1:0] lookup_slice;
  logic [NUM_PORTS-1:0] lookup_held;
  logic [NUM_PORTS-1:0][HoldIdxW-1:0] lookup_queue;
  logic [NUM_PORTS-1:0] lookup_wait;
  logic [NUM_PORTS-1:0] inc_valid;
  bucket_t [NUM_PORTS-1:0] inc_bucket;
  logic [NUM_PORTS-1:0] bound_valid;
  logic [NUM_PORTS-1:0][HoldIdxW-1:0] bound_queue;
  logic [MAX_HOLD_QUEUES-1:0] hold_depart;
  logic [MAX_HOLD_QUEUES-1:0] hold_arrive;
  logic [MAX_HOLD_QUEUES-1:0] hold_empty;
  logic [MAX_HOLD_QUEUES-1:0] hold_flipped;
  slice_idx_t [MAX_HOLD_QUEUES-1:0] hold_slice;
  logic [NUM_SLICES-1:0] slice_powered;
  logic [NUM_SLICES-1:0] slice_usage_access;
  logic [NUM_SLICES-1:0] slice_draining;
  logic [NUM_SLICES-1:0] qreqn;

  // Upstream requests carry a line from a small range, so that lines meet in a set and in a bucket,
  // and either a full-line or a one-byte write mask. Data are held at zero, because neither
  // property reads them. A request is held until it is taken.
  line_req_t [ACTIVE_PORTS-1:0] active_req;
  line_req_t [ACTIVE_PORTS-1:0] held_req;
  logic [ACTIVE_PORTS-1:0] held_valid;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    if (p < ACTIVE_PORTS) begin : g_active
      always_comb begin
        active_req[p] = '0;
        active_req[p].op = port_write[p] ? LREQ_WRITE : LREQ_READ;
        active_req[p].line = line_addr_t'(port_line[p]);
        active_req[p].port = port_idx_t'(p);
        active_req[p].bucket = bucket_of(line_addr_t'(port_line[p]));
        active_req[p].mask = port_full[p] ? '1 : line_mask_t'(1);
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          held_valid[p] <= 1'b0;
        end else begin
          held_valid[p] <= port_req[p].valid && !port_req[p].ready;
        end
        held_req[p] <= port_req[p].req;
      end

      assign port_req[p].valid = port_valid[p] || held_valid[p];
      assign port_req[p].req = held_valid[p] ? held_req[p] : active_req[p];
    end else begin : g_idle
      assign port_req[p].valid = 1'b0;
      assign port_req[p].req = '0;
    end

    assign port_rsp[p].ready = port_rsp_ready[p];
  end

  // bucket map, hold queues and crossbars
  idl_bucket_map #(
      .NUM_SLICES(NUM_SLICES),
      .INFLIGHT_W(INFLIGHT_W)
  ) u_bucket_map (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl            (bucket_ctl),
      .lookup_bucket  (lookup_bucket),
      .lookup_slice   (lookup_slice),
      .lookup_held    (lookup_held),
      .lookup_queue   (lookup_queue),
      .lookup_wait    (lookup_wait),
      .port_inc_valid (inc_valid),
      .port_inc_bucket(inc_bucket),
      .bound_valid    (bound_valid),
      .bound_queue    (bound_queue),
      .hold_depart    (hold_depart),
      .hold_arrive    (hold_arrive),
      .hold_empty     (hold_empty),
      .hold_flipped   (hold_flipped),
      .hold_slice     (hold_slice),
      .slice_retire   (slice_retire)
  );

  logic [MAX_HOLD_QUEUES-1:0] push_take;
  bucket_t [MAX_HOLD_QUEUES-1:0] push_bucket;
  logic [MAX_HOLD_QUEUES-1:0] pop_take;
  bucket_t [MAX_HOLD_QUEUES-1:0] pop_bucket;

  for (genvar h = 0; h < MAX_HOLD_QUEUES; h++) begin : g_hold
    idl_hold_queue u_hold_queue (
        .clk    (clk),
        .rst_n  (rst_n),
        .push   (hold_in[h]),
        .pop    (hold_req[h]),
        .flipped(hold_flipped[h]),
        .empty  (hold_empty[h])
    );

    assign push_take[h] = hold_in[h].valid && hold_in[h].ready;
    assign push_bucket[h] = hold_in[h].req.bucket;
    assign pop_take[h] = hold_req[h].valid && hold_req[h].ready;
    assign pop_bucket[h] = hold_req[h].req.bucket;

    // nothing lost or duplicated through the queue
    idl_hold_queue_prop u_hold_queue_prop (
        .clk      (clk),
        .rst_n    (rst_n),
        .pick     (trace_pick[h]),
        .push_take(push_take[h]),
        .push_req (hold_in[h].req),
        .pop_valid(hold_req[h].valid),
        .pop_take (pop_take[h]),
        .pop_req  (hold_req[h].req),
        .flipped  (hold_flipped[h]),
        .empty    (hold_empty[h])
    );
  end

  idl_xbar_req #(
      .NUM_SLICES(NUM_SLICES)
  ) u_xbar_req (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_req     (port_req),
      .lookup_bucket(lookup_bucket),
      .lookup_slice (lookup_slice),
      .lookup_held  (lookup_held),
      .lookup_queue (lookup_queue),
      .lookup_wait  (lookup_wait),
      .inc_valid    (inc_valid),
      .inc_bucket   (inc_bucket),
      .bound_valid  (bound_valid),
      .bound_queue  (bound_queue),
      .hold_in      (hold_in),
      .hold_req     (hold_req),
      .hold_slice   (hold_slice),
      .hold_depart  (hold_depart),
      .hold_arrive  (hold_arrive),
      .slice_req    (slice_req)
  );

  idl_xbar_rsp #(
      .NUM_SLICES(NUM_SLICES)
  ) u_xbar_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .slice_rsp(slice_rsp),
      .port_rsp (port_rsp)
  );

  // configuration: every way allocatable, reserve storage on, no drain share
  for (genvar part = 0; part < NUM_PARTITIONS; part++) begin : g_part
    assign cfg.alloc_mask[part] = '1;
  end

  assign cfg.draining = bucket_ctl.draining;
  assign cfg.rsv_enable = '1;
  assign cfg.drain_share_enable = 1'b0;
  assign cfg.drain_share = '0;
  assign cfg.slice_draining = MAX_SLICES'(slice_draining);

  // The real controller runs each move: drain, walk, hold and flip. Firmware issues moves only,
  // with the policy off and walks at full rate. The power controller accepts at once.
  assign reconfig_regs.policy_enable = 1'b0;
  assign reconfig_regs.policy_low_pct = '0;
  assign reconfig_regs.policy_high_pct = '0;
  assign reconfig_regs.policy_hysteresis = '0;
  assign reconfig_regs.policy_min_live = '0;
  assign reconfig_regs.remap_period = '1;
  assign reconfig_regs.seq_steal = '0;
  assign reconfig_regs.cmd_valid = move_valid;
  assign reconfig_regs.cmd_op = RCMD_MOVE;
  assign reconfig_regs.cmd_slice = move_slice;
  assign reconfig_regs.cmd_bucket = move_bucket;
  assign reconfig_regs.walk_valid = 1'b0;
  assign reconfig_regs.walk_op = WALK_CLEAN;
  assign reconfig_regs.walk_filter = WFILT_ALL;
  assign reconfig_regs.walk_slice = '0;
  assign reconfig_regs.walk_steal = '0;
  assign reconfig_regs.walk_base = '0;
  assign reconfig_regs.walk_limit = '0;
  assign reconfig_regs.walk_buckets = '0;

  idl_reconfig #(
      .NUM_SLICES(NUM_SLICES)
  ) u_reconfig (
      .clk           (clk),
      .rst_n         (rst_n),
      .bucket_ctl    (bucket_ctl),
      .slice_ctl     (slice_ctl),
      .regs          (reconfig_regs),
      .usage_access  (slice_usage_access),
      .powered       (slice_powered),
      .slice_draining(slice_draining),
      .qreqn         (qreqn),
      .qactive       (),
      .qacceptn      (qreqn),
      .qdeny         ('0)
  );

  always_comb begin
    if (move_valid) begin
      assume (int'(move_slice) < int'(NUM_SLICES));
    end
  end

  // slices
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    idl_mem_req_if slice_mem_req[NUM_MEM_PORTS] ();

    idl_slice #(
        .SETS (SETS),
        .SLICE(s)
    ) u_slice (
        .clk          (clk),
        .rst_n        (rst_n),
        .powered      (slice_powered[s]),
        .line_req     (slice_req[s]),
        .line_rsp     (slice_rsp[s]),
        .retire_report(slice_retire[s]),
        .mem_req      (slice_mem_req),
        .mem_rsp      (mem_rsp[s]),
        .cfg          (cfg),
        .events       (slice_events[s]),
        .ctl          (slice_ctl[s]),
        .usage_access (slice_usage_access[s])
    );

    for (genvar m = 0; m < NUM_MEM_PORTS; m++) begin : g_mem_req
      assign mem_req[s*NUM_MEM_PORTS+m].valid = slice_mem_req[m].valid;
      assign mem_req[s*NUM_MEM_PORTS+m].req = slice_mem_req[m].req;
      assign slice_mem_req[m].ready = mem_req[s*NUM_MEM_PORTS+m].ready;
    end
  end

  // memory port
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

  idl_mem_port #(
      .NUM_SLICES(NUM_SLICES)
  ) u_mem_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_in         (mem_req),
      .rsp_out        (mem_rsp),
      .cfg            (cfg),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (),
      .m_axi_awlen    (),
      .m_axi_awsize   (),
      .m_axi_awburst  (),
      .m_axi_awcache  (),
      .m_axi_awprot   (),
      .m_axi_awuser   (),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (mem_wready),
      .m_axi_wdata    (),
      .m_axi_wstrb    (),
      .m_axi_wlast    (),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (mem_bresp),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (),
      .m_axi_arlen    (),
      .m_axi_arsize   (),
      .m_axi_arburst  (),
      .m_axi_arcache  (),
      .m_axi_arprot   (),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    ('0),
      .m_axi_rresp    (mem_rresp),
      .m_axi_rlast    ({NUM_MEM_PORTS{1'b1}}),
      .mem_write_error(),
      .mem_read_error (),
      .mem_error_valid(),
      .mem_error_read (),
      .mem_error_line (),
      .mem_error_slice(),
      .mem_error_port ()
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

  // watched line and its bucket
  (* anyconst *) logic [LINE_BITS-1:0] watch_bits;
  line_addr_t watch_line;
  bucket_t watch;
  logic [SetW-1:0] watch_set;
  logic [TagW-1:0] watch_tag;
  logic [GroupW-1:0] watch_group;
  logic [MEMBER_W-1:0] watch_member;

  assign watch_line = line_addr_t'(watch_bits);
  assign watch = bucket_of(watch_line);
  assign watch_set = watch_line[SetW-1:0];
  assign watch_tag = watch_line[LINE_ADDR_W-1:SetW];
  assign watch_group = (Groups > 1) ? GroupW'(watch_set) : '0;
  assign watch_member = watch_line[SetW-1-:MEMBER_W];

  // Stored tags, read from the registers of the RAM model. A line is stored where a row written
  // since power-up holds it valid.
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

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_place
    logic [SETS-1:0][$bits(tag_row_t)-1:0] normal_rows;
    logic [SETS-1:0] normal_fresh;
    logic normal_live;
    logic [RsvDepth-1:0][$bits(rsv_row_t)-1:0] reserve_rows;
    logic [RsvDepth-1:0] reserve_fresh;
    logic reserve_live;
    tag_row_t normal_row;
    rsv_row_t reserve_row;

    assign normal_rows = g_slice[s].u_slice.u_tag_pipe.u_lookup.u_tag_ram.rows;
    assign normal_fresh = g_slice[s].u_slice.u_tag_pipe.u_lookup.u_tag_ram.fresh;
    assign normal_live = g_slice[s].u_slice.u_tag_pipe.u_lookup.u_tag_ram.was_powered &&
        slice_powered[s];
    assign reserve_rows = g_slice[s].u_slice.u_tag_pipe.u_rsv.u_rsv.u_row_ram.rows;
    assign reserve_fresh = g_slice[s].u_slice.u_tag_pipe.u_rsv.u_rsv.u_row_ram.fresh;
    assign reserve_live = g_slice[s].u_slice.u_tag_pipe.u_rsv.u_rsv.u_row_ram.was_powered &&
        slice_powered[s];

    assign normal_row = tag_row_t'(normal_rows[watch_set]);
    assign reserve_row = rsv_row_t'(reserve_rows[watch_group]);

    for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
      assign in_normal[s][w] = normal_live && normal_fresh[watch_set] &&
          normal_row.way[w].valid && normal_row.way[w].tag == watch_tag;
    end

    for (genvar e = 0; e < RSV_ROW_ENTRIES; e++) begin : g_entry
      assign in_reserve[s][e] = reserve_live && reserve_fresh[watch_group] &&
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
      if (in_slice[s] && bucket_ctl.slice[watch] != slice_idx_t'(s)) begin
        wrong_slice = 1'b1;
      end
    end
  end

  // single placement
  one_place :
  assert property (@(posedge clk) !rst_n || places <= PlaceW'(1));

  only_in_mapped_slice :
  assert property (@(posedge clk) !rst_n || !wrong_slice);

  // hold before flip, counts and order of the watched bucket
  logic [NUM_SLICES-1:0] slice_take;
  bucket_t [NUM_SLICES-1:0] slice_bucket;
  logic [NUM_SLICES-1:0] slice_from_hold;
  logic [NUM_SLICES-1:0] retire_valid;
  retire_t [NUM_SLICES-1:0] retire;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_route
    assign slice_take[s] = slice_req[s].valid && slice_req[s].ready;
    assign slice_bucket[s] = slice_req[s].req.bucket;
    assign slice_from_hold[s] = |u_xbar_req.out_hold[s];
    assign retire_valid[s] = slice_retire[s].valid;
    assign retire[s] = slice_retire[s].retire;
  end

  idl_handoff_prop #(
      .NUM_SLICES(NUM_SLICES),
      .INFLIGHT_W(INFLIGHT_W)
  ) u_handoff_prop (
      .clk             (clk),
      .rst_n           (rst_n),
      .watch           (watch),
      .port_take       (inc_valid | bound_valid),
      .port_bucket     (inc_bucket),
      .hold_push       (push_take),
      .hold_push_bucket(push_bucket),
      .hold_pop        (pop_take),
      .hold_pop_bucket (pop_bucket),
      .slice_take      (slice_take),
      .slice_bucket    (slice_bucket),
      .slice_from_hold (slice_from_hold),
      .retire_valid    (retire_valid),
      .retire          (retire),
      .table_state     (bucket_ctl.state),
      .table_slice     (bucket_ctl.slice),
      .flip_valid      (bucket_ctl.flip_valid),
      .flip_bucket     (bucket_ctl.flip_bucket),
      .inflight        (u_bucket_map.inflight),
      .queue_busy      (u_bucket_map.queue_busy),
      .queue_bucket    (u_bucket_map.queue_bucket),
      .queue_bound     (u_bucket_map.queue_bound),
      .queue_bound_inc (u_bucket_map.bound_inc)
  );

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
