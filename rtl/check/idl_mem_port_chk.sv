module idl_mem_port_chk
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned QUEUE_DEPTH = 2,
    localparam int unsigned NumSlots = NUM_SLICES * QUEUE_DEPTH,
    localparam int unsigned SlotW = (NumSlots > 1) ? $clog2(NumSlots) : 1,
    localparam int unsigned SliceW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1,
    localparam int unsigned TrackW = $clog2(MEM_TRACKERS),
    localparam int unsigned CountW = $clog2(MEM_TRACKERS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    input logic     [NUM_SLICES-1:0] req_valid,
    input mem_req_t                  req_data  [NUM_SLICES],
    input logic     [NUM_SLICES-1:0] req_ready,
    input logic     [NUM_SLICES-1:0] cand_valid,
    input logic     [     SlotW-1:0] cand_slot [NUM_SLICES],
    input logic     [  NumSlots-1:0] pop_slot,
    input logic     [  NumSlots-1:0] waiting,
    input logic     [  NumSlots-1:0] wait_track,
    input logic     [  NumSlots-1:0] wait_queue,
    input logic     [  NumSlots-1:0] in_pipe,
    input logic     [    TrackW-1:0] wait_idx  [NumSlots],
    input logic     [     SlotW-1:0] wait_slot [NumSlots],
    input logic     [NUM_SLICES-1:0] arb_grant,
    input logic                      arb_valid,
    input logic     [    SliceW-1:0] arb_idx,
    input logic     [     SlotW-1:0] decide_slot,
    input logic     [  NumSlots-1:0] decide_hot,
    input logic                      check_valid,
    input logic     [     SlotW-1:0] check_slot,
    input logic     [  NumSlots-1:0] check_hot,
    input logic     [    SliceW-1:0] decide_slice,

    input logic                    alloc_valid,
    input logic       [TrackW-1:0] alloc_idx,
    input line_addr_t              alloc_line,
    input mem_req_t                alloc_req,
    input logic                    alloc_write,
    input logic                    alloc_drain,
    input logic                    decide_valid,
    input logic                    decide_write,
    input logic                    ar_full,
    input logic                    aw_full,
    input logic                    w_full,
    input logic       [CountW-1:0] free_count,
    input logic       [CountW-1:0] reserve_level,

    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [  MEM_ID_W-1:0] m_axi_awid,
    input logic [    ADDR_W-1:0] m_axi_awaddr,
    input logic                  m_axi_awuser,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [MEM_DATA_W-1:0] m_axi_wdata,
    input logic [MEM_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [  MEM_ID_W-1:0] m_axi_bid,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  MEM_ID_W-1:0] m_axi_arid,
    input logic [    ADDR_W-1:0] m_axi_araddr,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic [  MEM_ID_W-1:0] m_axi_rid,
    input logic                  track_r_free,
    input logic [    TrackW-1:0] track_r_idx,
    input logic                  track_b_free,
    input logic [    TrackW-1:0] track_b_idx,
    input logic                  m_axi_rlast,

    input logic fill_valid,
    input logic fill_take
);

  // shadow of the tracker
  logic [MEM_TRACKERS-1:0] shadow_live;
  logic [MEM_TRACKERS-1:0] shadow_write;
  logic [MEM_TRACKERS-1:0] shadow_answered;
  line_addr_t shadow_line[MEM_TRACKERS];
  int unsigned aw_ahead;
  logic r_fire;
  logic b_fire;

  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign b_fire = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_live <= '0;
      aw_ahead <= 0;
    end else begin
      if (r_fire) begin
        shadow_answered[TrackW'(m_axi_rid)] <= 1'b1;
      end
      if (b_fire) begin
        shadow_answered[TrackW'(m_axi_bid)] <= 1'b1;
      end
      if (alloc_valid) begin
        shadow_answered[alloc_idx] <= 1'b0;
        shadow_live[alloc_idx] <= 1'b1;
        shadow_write[alloc_idx] <= alloc_write;
        shadow_line[alloc_idx] <= alloc_line;
      end
      if (track_r_free) begin
        shadow_live[track_r_idx] <= 1'b0;
      end
      if (track_b_free) begin
        shadow_live[track_b_idx] <= 1'b0;
      end
      aw_ahead <= aw_ahead + ((m_axi_awvalid && m_axi_awready) ? 1 : 0) -
          ((m_axi_wvalid && m_axi_wready) ? 1 : 0);
    end
  end

  // derived once per cycle, so the assertions see sampled values
  // an entry whose response is taken in this cycle no longer holds its line
  logic alloc_line_live;
  int unsigned live_count;

  always_comb begin
    alloc_line_live = 1'b0;
    live_count = 0;
    for (int i = 0; i < MEM_TRACKERS; i++) begin
      alloc_line_live |= shadow_live[i] && (shadow_line[i] == alloc_line) &&
          !(track_r_free && (track_r_idx == TrackW'(i))) &&
          !(track_b_free && (track_b_idx == TrackW'(i)));
      live_count += 32'(shadow_live[i]);
    end
  end

  // shadow of the queued requests in acceptance order, lower slices first within a cycle
  mem_req_t queued_req[NumSlots];
  longint unsigned queued_seq[NumSlots];
  logic [NumSlots-1:0] queued;
  longint unsigned next_seq;
  logic alloc_found;
  logic alloc_oldest_of_line;
  logic [SlotW-1:0] alloc_entry;
  int unsigned push_count;
  int unsigned free_entries;

  always_comb begin
    longint unsigned oldest;
    alloc_found = 1'b0;
    alloc_entry = '0;
    oldest = '1;
    for (int unsigned e = 0; e < NumSlots; e++) begin
      if (queued[e] && (queued_req[e].line == alloc_line) && (queued_seq[e] < oldest)) begin
        oldest = queued_seq[e];
        alloc_entry = SlotW'(e);
        alloc_found = 1'b1;
      end
    end
    alloc_oldest_of_line = alloc_found && (queued_req[alloc_entry] == alloc_req);
    push_count = 0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      push_count += 32'(req_valid[s] && req_ready[s]);
    end
    free_entries = 0;
    for (int unsigned e = 0; e < NumSlots; e++) begin
      free_entries += 32'(!queued[e]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued   <= '0;
      next_seq <= 0;
    end else begin
      logic [NumSlots-1:0] taken;
      longint unsigned number;
      taken  = queued;
      number = next_seq;
      if (alloc_valid && alloc_found) begin
        taken[alloc_entry] = 1'b0;
      end
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (req_valid[s] && req_ready[s]) begin
          logic placed;
          placed = 1'b0;
          for (int unsigned e = 0; e < NumSlots; e++) begin
            if (!placed && !queued[e] && !taken[e]) begin
              queued_req[e] <= req_data[s];
              queued_seq[e] <= number;
              taken[e] = 1'b1;
              placed = 1'b1;
            end
          end
          number++;
        end
      end
      queued   <= taken;
      next_seq <= number;
    end
  end

  // Same-line order: a request takes its tracker entry only as the oldest queued request
  // of its line, and only while no entry of its line is live (alloc_line_unique).
  alloc_in_line_order :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_oldest_of_line);

  shadow_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_count <= free_entries);

  // slice handshakes
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    mem_req_t req_now;
    mem_req_t req_last;

    assign req_now = req_data[s];

    // the previous request is kept in this scope, because under Verilator $stable of a name declared
    // in a generate block samples only the first scope
    always_ff @(posedge clk) begin
      req_last <= req_now;
    end

    req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[s] && !req_ready[s] |=> req_valid[s] && req_now === req_last);

    grant_eligible :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_grant[s] |-> cand_valid[s] && !waiting[cand_slot[s]] && !in_pipe[cand_slot[s]]);
  end

  for (genvar k = 0; k < NumSlots; k++) begin : g_slot
    waits_on_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        wait_track[k] |-> shadow_live[wait_idx[k]]);

    // the slot waited on is never the waiting slot itself
    waits_on_other :
    assert property (@(posedge clk) disable iff (!rst_n)
        wait_queue[k] |-> wait_slot[k] != SlotW'(k));

    waits_once :
    assert property (@(posedge clk) disable iff (!rst_n) !(wait_track[k] && wait_queue[k]));

    // a slot that waits holds no tracker and takes no place in the pipeline
    waiting_out_of_pipe :
    assert property (@(posedge clk) disable iff (!rst_n) waiting[k] |-> !in_pipe[k]);
  end

  grant_is_pick :
  assert property (@(posedge clk) disable iff (!rst_n) arb_valid |-> arb_grant[arb_idx]);

  decide_slot_of_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_valid |-> 32'(decide_slot) / QUEUE_DEPTH == 32'(decide_slice));

  // the one-hot slot flags follow the slot numbers of the stages
  check_hot_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_hot == (check_valid ? (NumSlots'(1) << check_slot) : '0));

  decide_hot_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_hot == (decide_valid ? (NumSlots'(1) << decide_slot) : '0));

  pop_from_decide :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pop_slot != '0) |-> alloc_valid && pop_slot == (NumSlots'(1) << decide_slot));

  no_ready_in_reset :
  assert property (@(posedge clk) !running |-> req_ready == '0 && !m_axi_rready && !m_axi_bready);

  // tracker
  alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !shadow_live[alloc_idx]);

  alloc_line_unique :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !alloc_line_live);

  decide_has_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_valid |-> (decide_write ? !aw_full && !w_full : !ar_full));

  alloc_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_drain |-> free_count > reserve_level);

  free_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(free_count) == MEM_TRACKERS - live_count);

  r_id_live_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> shadow_live[TrackW'(m_axi_rid)] && !shadow_write[TrackW'(m_axi_rid)]);

  b_id_live_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_fire |-> shadow_live[TrackW'(m_axi_bid)] && shadow_write[TrackW'(m_axi_bid)]);

  // a tracker entry is freed once, after its own response
  free_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (track_r_free |-> shadow_live[track_r_idx] && shadow_answered[track_r_idx]) and
      (track_b_free |-> shadow_live[track_b_idx] && shadow_answered[track_b_idx]));

  one_answer_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (r_fire |-> !shadow_answered[TrackW'(m_axi_rid)]) and
      (b_fire |-> !shadow_answered[TrackW'(m_axi_bid)]));

  r_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> m_axi_rlast);

  // downstream handshakes
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ));

  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awuser
  ));

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ));

  w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> aw_ahead > 0);

  ar_id_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> shadow_live[TrackW'(m_axi_arid)] && !shadow_write[TrackW'(m_axi_arid)]);

  aw_id_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> shadow_live[TrackW'(m_axi_awid)] && shadow_write[TrackW'(m_axi_awid)]);

  fill_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |-> fill_valid);

endmodule

bind idl_mem_port_chan idl_mem_port_chk #(
    .NUM_SLICES (NUM_SLICES),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_mem_port_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .running      (running),
    .req_valid    (req_valid),
    .req_data     (req_data),
    .req_ready    (req_ready),
    .cand_valid   (cand_valid),
    .cand_slot    (cand_slot),
    .pop_slot     (pop_slot),
    .waiting      (waiting),
    .wait_track   (wait_track),
    .wait_queue   (wait_queue),
    .in_pipe      (in_pipe),
    .wait_idx     (wait_idx),
    .wait_slot    (wait_slot),
    .arb_grant    (arb_grant),
    .arb_valid    (arb_valid),
    .arb_idx      (arb_idx),
    .decide_slot  (s2_slot),
    .decide_hot   (s2_hot),
    .check_valid  (s1_valid),
    .check_slot   (s1_slot),
    .check_hot    (s1_hot),
    .decide_slice (s2_slice),
    .alloc_valid  (alloc_valid),
    .alloc_idx    (alloc_idx),
    .alloc_line   (s2_req.line),
    .alloc_req    (s2_req),
    .alloc_write  (s2_write),
    .alloc_drain  (s2_drain),
    .decide_valid (s2_valid),
    .decide_write (s2_write),
    .ar_full      (ar_full),
    .aw_full      (aw_full),
    .w_full       (w_full),
    .free_count   (free_count),
    .reserve_level(reserve_level),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awuser (m_axi_awuser),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .track_r_free (r_free),
    .track_r_idx  (r_free_idx),
    .track_b_free (b_free),
    .track_b_idx  (b_id_q),
    .m_axi_rlast  (m_axi_rlast),
    .fill_valid   (fill_valid),
    .fill_take    (fill_take)
);
