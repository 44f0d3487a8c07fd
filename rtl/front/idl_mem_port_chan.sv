module idl_mem_port_chan
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned OUT_DEPTH = 6,
    parameter int unsigned TRACKERS = MEM_TRACKERS,
    // write IDs that can occur, all of them unless a proof limits the lines
    parameter int unsigned WRITE_IDS = 1 << MEM_ID_W,
    localparam int unsigned SliceW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1,
    localparam int unsigned ShareW = 4,
    localparam int unsigned AxiCacheW = 4,
    localparam int unsigned AxiProtW = 3,
    localparam int unsigned CountW = $clog2(TRACKERS + 1)
) (
    input logic clk,
    input logic rst_n,

    // slice reads and writes for this port
    input  logic     [NUM_SLICES-1:0] rd_valid,
    input  mem_req_t                  rd_data [NUM_SLICES],
    output logic     [NUM_SLICES-1:0] rd_ready,
    input  logic     [NUM_SLICES-1:0] wr_valid,
    input  mem_req_t                  wr_data [NUM_SLICES],
    output logic     [NUM_SLICES-1:0] wr_ready,

    // drain share and reservation
    input logic                  reserve_active,
    input logic [    ShareW-1:0] share_limit,
    input logic [NUM_SLICES-1:0] slice_draining,
    input logic [    CountW-1:0] reserve_level,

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

  localparam int unsigned TrackW = $clog2(TRACKERS);
  localparam int unsigned IdW = (WRITE_IDS > 1) ? $clog2(WRITE_IDS) : 1;
  localparam logic [AXI_SIZE_W-1:0] LineSize = AXI_SIZE_W'(OFFSET_W);
  localparam logic [AxiCacheW-1:0] MemCache = AxiCacheW'('b0011);
  localparam int unsigned OutCountW = $clog2(OUT_DEPTH + 1);

  typedef logic [TrackW-1:0] track_idx_t;
  typedef logic [MEM_ID_W-1:0] mem_id_t;

  typedef struct packed {
    track_idx_t id;
    line_addr_t line;
  } ar_entry_t;

  typedef struct packed {
    track_idx_t idx;
    mem_id_t id;
    line_addr_t line;
    logic poison;
  } aw_entry_t;

  typedef struct packed {
    line_mask_t strobe;
    line_data_t data;
  } w_entry_t;

  typedef struct packed {
    line_addr_t line;
    logic poison;
    line_mask_t strobe;
    line_data_t data;
  } wr_store_t;

  typedef struct packed {
    track_idx_t id;
    logic [AXI_RESP_W-1:0] resp;
    line_data_t data;
  } r_entry_t;

  // line and run of a tracker, read when its response frees it
  typedef logic [TrackW:0] run_t;

  // the run after the tracker's own is stored beside it, so no add lies behind the store read
  typedef struct packed {
    run_t next_run;
    run_t run;
    line_addr_t line;
  } done_store_t;

  localparam int unsigned RDepth = 2;
  localparam int unsigned RCountW = $clog2(RDepth + 1);

  logic running;

  // requests registered after their handshake, compared against the line store
  logic rd_look;
  logic wr_look;
  // a read uses its line and miss entry, a write all but its miss entry and kind, and synthesis
  // trims the bits left over
  /* verilator lint_off UNUSEDSIGNAL */
  mem_req_t rd_look_req;
  logic [SliceW-1:0] rd_look_slice;
  mem_req_t wr_look_req;
  mem_req_t rd_take_req;
  mem_req_t wr_take_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SliceW-1:0] wr_look_slice;
  logic wr_look_drain;
  // reads have no drain share
  /* verilator lint_off UNUSEDSIGNAL */
  logic rd_look_drain;
  /* verilator lint_on UNUSEDSIGNAL */

  // requests taken into a tracker in the cycle after
  logic rd_take;
  logic [SliceW-1:0] rd_take_slice;
  logic wr_take;
  logic [SliceW-1:0] wr_take_slice;
  logic wr_take_drain;
  logic [CountW-1:0] normal_used;
  logic [CountW-1:0] normal_limit;
  logic [TRACKERS-1:0] wr_drain;

  // trackers
  track_idx_t rd_alloc_idx;
  track_idx_t wr_alloc_idx;
  logic [TRACKERS-1:0] rd_alloc_onehot;
  logic [TRACKERS-1:0] wr_alloc_onehot;
  logic [CountW-1:0] rd_free_count;
  logic [CountW-1:0] wr_free_count;
  logic rd_room;
  logic wr_room;
  logic rd_pick;
  track_idx_t rd_pick_idx;
  logic rd_sel_valid;
  track_idx_t rd_sel_idx;
  logic rd_out_valid;
  track_idx_t rd_out_idx;
  line_addr_t rd_out_line;
  logic wr_pick;
  track_idx_t wr_pick_idx;
  logic rd_done;
  track_idx_t rd_done_idx;
  line_addr_t rd_done_line;
  logic wr_done;
  track_idx_t wr_done_idx;
  line_addr_t wr_done_line;
  run_t rd_take_run;
  run_t wr_take_run;
  done_store_t rd_done_out;
  done_store_t wr_done_out;
  slice_idx_t rd_slice[TRACKERS];
  mshr_idx_t rd_mshr[TRACKERS];
  slice_idx_t wr_slice[TRACKERS];

  // write data store
  wr_store_t wr_store_in;
  wr_store_t wr_store_out;
  logic wr_sel_valid;
  track_idx_t wr_sel_idx;
  logic wr_out_valid;
  track_idx_t wr_out_idx;

  // output queues
  ar_entry_t ar_push_data;
  ar_entry_t ar_head;
  // room is counted from count and from the selected write; full feeds the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic ar_full;
  logic aw_full;
  logic w_full;
  logic [OutCountW-1:0] aw_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ar_empty;
  logic [OutCountW-1:0] ar_count;
  aw_entry_t aw_push_data;
  aw_entry_t aw_head;
  logic aw_empty;
  w_entry_t w_push_data;
  w_entry_t w_head;
  logic w_empty;
  logic [OutCountW-1:0] w_count;
  logic [OutCountW-1:0] w_credit;
  logic aw_push;
  logic aw_fire;
  logic w_fire;
  logic ar_fire;

  // writes in flight per ID, oldest first
  logic [WRITE_IDS-1:0] id_busy;
  track_idx_t id_head[WRITE_IDS];
  track_idx_t id_tail[WRITE_IDS];
  track_idx_t id_next[TRACKERS];
  logic aw_sent;
  logic [IdW-1:0] aw_slot;
  track_idx_t aw_sent_idx;
  logic [IdW-1:0] b_lookup_slot;
  logic b_follows;
  track_idx_t b_head;
  logic [IdW-1:0] b_slot;
  logic b_last;

  // responses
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
  logic b_valid_q;
  mem_id_t b_id_q;
  logic [AXI_RESP_W-1:0] b_resp_q;
  // the ID bits past the list index feed the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  mem_id_t wr_done_id;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AXI_RESP_W-1:0] wr_done_resp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // handshakes
  logic [NUM_SLICES-1:0] rd_offer;
  logic [NUM_SLICES-1:0] wr_offer;

  assign rd_offer = running ? rd_valid : '0;
  assign wr_offer = running ? wr_valid : '0;

  idl_mem_port_take #(
      .NUM_SLICES(NUM_SLICES),
      .TRACKERS  (TRACKERS)
  ) u_rd_take (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (rd_offer),
      .req_data      (rd_data),
      .req_ready     (rd_ready),
      .share_enable  (1'b0),
      .share_limit   ('0),
      .slice_draining('0),
      .free_count    (rd_free_count),
      .normal_used   ('0),
      .normal_limit  (CountW'(TRACKERS)),
      .taking        (rd_take),
      .take_valid    (rd_look),
      .take_req      (rd_look_req),
      .take_slice    (rd_look_slice),
      .take_drain    (rd_look_drain)
  );

  idl_mem_port_take #(
      .NUM_SLICES(NUM_SLICES),
      .TRACKERS  (TRACKERS)
  ) u_wr_take (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (wr_offer),
      .req_data      (wr_data),
      .req_ready     (wr_ready),
      .share_enable  (reserve_active),
      .share_limit   (share_limit),
      .slice_draining(slice_draining),
      .free_count    (wr_free_count),
      .normal_used   (normal_used),
      .normal_limit  (normal_limit),
      .taking        (wr_take),
      .take_valid    (wr_look),
      .take_req      (wr_look_req),
      .take_slice    (wr_look_slice),
      .take_drain    (wr_look_drain)
  );

  // take stage
  // A request waits one cycle while its line is compared against the line store, and is taken
  // into its tracker in the next.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_take <= 1'b0;
      wr_take <= 1'b0;
    end else begin
      rd_take <= rd_look;
      wr_take <= wr_look;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_look) begin
      rd_take_req   <= rd_look_req;
      rd_take_slice <= rd_look_slice;
    end
    if (wr_look) begin
      wr_take_req   <= wr_look_req;
      wr_take_slice <= wr_look_slice;
      wr_take_drain <= wr_look_drain;
    end
  end

  // Writes of draining slices are counted apart, so the others stop short of the reserved
  // trackers however many of them the drain uses.
  assign normal_limit = reserve_active ? CountW'(TRACKERS) - reserve_level :
      CountW'(TRACKERS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      normal_used <= '0;
    end else begin
      normal_used <= normal_used + CountW'(wr_take && !wr_take_drain) -
          CountW'(wr_done && !wr_drain[wr_done_idx]);
    end
  end

  // trackers and same-line order
  idl_mem_port_track #(
      .TRACKERS(TRACKERS)
  ) u_track (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_look        (rd_look),
      .rd_look_line   (rd_look_req.line),
      .wr_look        (wr_look),
      .wr_look_line   (wr_look_req.line),
      .rd_take        (rd_take),
      .rd_take_line   (rd_take_req.line),
      .rd_alloc_idx   (rd_alloc_idx),
      .rd_alloc_onehot(rd_alloc_onehot),
      .rd_take_run    (rd_take_run),
      .rd_free_count  (rd_free_count),
      .wr_take        (wr_take),
      .wr_take_line   (wr_take_req.line),
      .wr_alloc_idx   (wr_alloc_idx),
      .wr_alloc_onehot(wr_alloc_onehot),
      .wr_take_run    (wr_take_run),
      .wr_free_count  (wr_free_count),
      .rd_room        (rd_room),
      .rd_pick        (rd_pick),
      .rd_pick_idx    (rd_pick_idx),
      .wr_room        (wr_room),
      .wr_pick        (wr_pick),
      .wr_pick_idx    (wr_pick_idx),
      .rd_done        (rd_done),
      .rd_done_idx    (rd_done_idx),
      .rd_done_line   (rd_done_line),
      .rd_done_run    (rd_done_out.run),
      .rd_done_next   (rd_done_out.next_run),
      .wr_done        (wr_done),
      .wr_done_idx    (wr_done_idx),
      .wr_done_line   (wr_done_line),
      .wr_done_run    (wr_done_out.run),
      .wr_done_next   (wr_done_out.next_run)
  );

  always_ff @(posedge clk) begin
    for (int i = 0; i < TRACKERS; i++) begin
      if (rd_take && rd_alloc_onehot[i]) begin
        rd_slice[i] <= slice_idx_t'(rd_take_slice);
        rd_mshr[i]  <= rd_take_req.mshr;
      end
      if (wr_take && wr_alloc_onehot[i]) begin
        wr_slice[i] <= slice_idx_t'(wr_take_slice);
        wr_drain[i] <= wr_take_drain;
      end
    end
  end

  // picks
  // A pick is registered before it reads its line or its data from the stores, so AR, and AW
  // with W, are pushed two cycles after the pick.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_sel_valid <= 1'b0;
      rd_out_valid <= 1'b0;
      wr_sel_valid <= 1'b0;
      wr_out_valid <= 1'b0;
    end else begin
      rd_sel_valid <= rd_pick;
      rd_out_valid <= rd_sel_valid;
      wr_sel_valid <= wr_pick;
      wr_out_valid <= wr_sel_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_pick) begin
      rd_sel_idx <= rd_pick_idx;
    end
    if (rd_sel_valid) begin
      rd_out_idx <= rd_sel_idx;
    end
    if (wr_pick) begin
      wr_sel_idx <= wr_pick_idx;
    end
    if (wr_sel_valid) begin
      wr_out_idx <= wr_sel_idx;
    end
  end

  // line and data stores
  // Each is written at take and read by one of the later steps, so the line store of the trackers
  // is only compared and never read.
  assign wr_store_in = '{
          line: wr_take_req.line,
          poison: wr_take_req.poison,
          strobe: wr_take_req.strobe,
          data: wr_take_req.data
      };

  idl_ram_1r1w #(
      .WIDTH($bits(wr_store_t)),
      .DEPTH(TRACKERS)
  ) u_wr_store (
      .clk    (clk),
      .powered(1'b1),
      .ren    (wr_sel_valid),
      .raddr  (wr_sel_idx),
      .rdata  (wr_store_out),
      .wen    (wr_take),
      .waddr  (wr_alloc_idx),
      .wdata  (wr_store_in)
  );

  idl_ram_1r1w #(
      .WIDTH($bits(line_addr_t)),
      .DEPTH(TRACKERS)
  ) u_rd_issue_line (
      .clk    (clk),
      .powered(1'b1),
      .ren    (rd_sel_valid),
      .raddr  (rd_sel_idx),
      .rdata  (rd_out_line),
      .wen    (rd_take),
      .waddr  (rd_alloc_idx),
      .wdata  (rd_take_req.line)
  );

  // read at the response, whose line the output holds until the next response
  idl_ram_1r1w #(
      .WIDTH($bits(done_store_t)),
      .DEPTH(TRACKERS)
  ) u_rd_done_store (
      .clk    (clk),
      .powered(1'b1),
      .ren    (r_take),
      .raddr  (r_head.id),
      .rdata  (rd_done_out),
      .wen    (rd_take),
      .waddr  (rd_alloc_idx),
      .wdata  ({run_t'(rd_take_run + 1'b1), rd_take_run, rd_take_req.line})
  );

  idl_ram_1r1w #(
      .WIDTH($bits(done_store_t)),
      .DEPTH(TRACKERS)
  ) u_wr_done_store (
      .clk    (clk),
      .powered(1'b1),
      .ren    (b_valid_q),
      .raddr  (b_head),
      .rdata  (wr_done_out),
      .wen    (wr_take),
      .waddr  (wr_alloc_idx),
      .wdata  ({run_t'(wr_take_run + 1'b1), wr_take_run, wr_take_req.line})
  );

  assign rd_done_line = rd_done_out.line;
  assign wr_done_line = wr_done_out.line;

  // output queues
  // picks on their way count against the room of the queues, so a push never finds one full
  assign rd_room = (ar_count + OutCountW'(rd_sel_valid) + OutCountW'(rd_out_valid)) <
      OutCountW'(OUT_DEPTH);
  assign wr_room = (w_count + OutCountW'(wr_sel_valid) + OutCountW'(wr_out_valid)) <
      OutCountW'(OUT_DEPTH);
  assign ar_push_data = '{id: rd_out_idx, line: rd_out_line};
  assign aw_push = wr_out_valid;
  assign aw_push_data = '{
          idx: wr_out_idx,
          id: mem_write_id(wr_store_out.line),
          line: wr_store_out.line,
          poison: wr_store_out.poison
      };
  assign w_push_data = '{strobe: wr_store_out.strobe, data: wr_store_out.data};
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;

  idl_fifo #(
      .WIDTH($bits(ar_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rd_out_valid),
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
  assign m_axi_awid = aw_head.id;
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

  // writes in flight per ID
  // Memory answers the writes of one ID in the order of their addresses, so a B belongs to the
  // oldest write of its ID. A sent AW joins its ID's list in the cycle after its handshake, which
  // is before its B can be seen, and may meet the B of another write of the ID there.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_sent <= 1'b0;
    end else begin
      aw_sent <= aw_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_slot     <= IdW'(aw_head.id);
      aw_sent_idx <= aw_head.idx;
    end
  end

  // The head of a B's ID is looked up in the cycle after the B, and the write leaves its list in
  // the cycle after that, with wr_done. A B of the same ID in the cycle between finds the list not
  // yet advanced, so it takes the next write of the leaving one instead.
  assign b_lookup_slot = IdW'(b_id_q);
  assign b_follows = wr_done && (b_slot == b_lookup_slot);
  assign b_head = b_follows ? id_next[wr_done_idx] : id_head[b_lookup_slot];

  // an ID whose head is its tail has one write in flight
  assign b_slot = IdW'(wr_done_id);
  assign b_last = (wr_done_idx == id_tail[b_slot]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_busy <= '0;
    end else begin
      if (wr_done && b_last) begin
        id_busy[b_slot] <= 1'b0;
      end
      if (aw_sent) begin
        id_busy[aw_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_done) begin
      id_head[b_slot] <= id_next[wr_done_idx];
    end
    if (aw_sent) begin
      if (!id_busy[aw_slot] || (wr_done && b_last && (b_slot == aw_slot))) begin
        id_head[aw_slot] <= aw_sent_idx;
      end else begin
        id_next[id_tail[aw_slot]] <= aw_sent_idx;
      end
      id_tail[aw_slot] <= aw_sent_idx;
    end
  end

  // write response
  // B and R are registered on input, so the tracker frees from registers and no path runs from
  // the downstream ports into the allocation decision.
  assign m_axi_bready = running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      wr_done   <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid && m_axi_bready;
      wr_done   <= b_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b_id_q   <= m_axi_bid;
      b_resp_q <= m_axi_bresp;
    end
    if (b_valid_q) begin
      wr_done_idx  <= b_head;
      wr_done_id   <= b_id_q;
      wr_done_resp <= b_resp_q;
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
      rd_done <= 1'b0;
    end else begin
      rd_done <= r_take;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      rd_done_idx <= r_head.id;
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
      fill_slice <= rd_slice[r_head.id];
      fill_rsp   <= '{mshr: rd_mshr[r_head.id], error: (r_head.resp != RESP_OKAY), data: r_head.data};
    end
  end

  // errors
  // A read error is reported as its fill leaves for the slice. The fill's line is still on the
  // output of its store then, because the next read of it waits for the fill to leave.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_error <= 1'b0;
      read_error  <= 1'b0;
    end else begin
      write_error <= wr_done && (wr_done_resp != RESP_OKAY);
      read_error  <= fill_take && fill_rsp.error;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_done) begin
      write_error_line  <= wr_done_line;
      write_error_slice <= wr_slice[wr_done_idx];
    end
    if (fill_take) begin
      read_error_line  <= rd_done_line;
      read_error_slice <= fill_slice;
    end
  end

endmodule
