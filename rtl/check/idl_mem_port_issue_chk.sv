module idl_mem_port_issue_chk
  import idl_pkg::*;
#(
    parameter int unsigned TRACKERS = MEM_TRACKERS,
    parameter int unsigned WRITE_IDS = 1 << MEM_ID_W,
    parameter int unsigned OUT_DEPTH = 4,
    localparam int unsigned TrackW = $clog2(TRACKERS),
    localparam int unsigned IdW = (WRITE_IDS > 1) ? $clog2(WRITE_IDS) : 1,
    localparam int unsigned CountW = $clog2(TRACKERS + 1),
    localparam int unsigned OutCountW = $clog2(OUT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // takes
    input logic                    rd_take,
    input logic       [TrackW-1:0] rd_alloc_idx,
    input line_addr_t              rd_take_line,
    input logic                    wr_take,
    input logic       [TrackW-1:0] wr_alloc_idx,
    input line_addr_t              wr_take_line,

    // picks and the requests between pick and queue
    input logic                    rd_room,
    input logic                    rd_pick,
    input logic       [TrackW-1:0] rd_pick_idx,
    input logic                    wr_room,
    input logic                    wr_pick,
    input logic       [TrackW-1:0] wr_pick_idx,
    input logic                    rd_sel_valid,
    input logic                    rd_out_valid,
    input logic                    wr_sel_valid,
    input logic                    wr_out_valid,
    input logic    [OutCountW-1:0] ar_count,
    input logic    [OutCountW-1:0] aw_count,

    // downstream issue
    input logic                    ar_fire,
    input logic       [TrackW-1:0] ar_idx,
    input line_addr_t              ar_line,
    input logic                    aw_fire,
    input logic       [TrackW-1:0] aw_idx,
    input line_addr_t              aw_line,
    input logic     [MEM_ID_W-1:0] aw_id,
    // a sent write that has not yet joined its ID's list, and a B leaving its list
    input logic                    aw_counting,
    input logic       [   IdW-1:0] aw_slot,
    input logic                    b_valid,
    input logic       [   IdW-1:0] b_slot,

    // responses
    input logic                    rd_done,
    input logic       [TrackW-1:0] rd_done_idx,
    input logic                    wr_done,
    input logic       [TrackW-1:0] wr_done_idx,
    input logic     [MEM_ID_W-1:0] b_id,

    // tracker counts
    input logic [CountW-1:0] rd_free_count,
    input logic [CountW-1:0] wr_free_count,
    input logic [WRITE_IDS-1:0] id_busy
);

  // A model of the trackers kept from the port's own events: every taken request is picked once
  // its line allows it, is issued exactly once after its pick, and is answered only after its
  // issue. Reads sit at entries 0 to TRACKERS-1 and writes above, a write older than a read of
  // the same cycle.
  localparam int unsigned Entries = 2 * TRACKERS;
  localparam int unsigned EntryW = TrackW + 1;
  localparam int unsigned SeqW = 32;
  localparam int unsigned WaitW = CountW + 1;
  // cycles with room in which a request its line allows is passed over, for the round-robin pick
  // and the two cycles the port takes to see a response
  localparam int unsigned PassLimit = TRACKERS + 4;
  localparam int unsigned PassW = $clog2(PassLimit + 2);

  typedef logic [EntryW-1:0] entry_t;

  logic [Entries-1:0] live;
  logic [Entries-1:0] picked;
  logic [Entries-1:0] issued;
  line_addr_t line[Entries];
  logic [WaitW-1:0] waits[Entries];
  logic [WaitW-1:0] ahead[Entries];
  logic [PassW-1:0] passed[Entries];
  logic [SeqW-1:0] aw_seq[TRACKERS];
  logic [SeqW-1:0] next_aw_seq;
  logic [MEM_ID_W-1:0] sent_id[TRACKERS];

  entry_t rd_entry;
  entry_t wr_entry;
  entry_t rd_pick_entry;
  entry_t wr_pick_entry;
  entry_t rd_done_entry;
  entry_t wr_done_entry;
  logic [Entries-1:0] leaving;

  assign rd_entry = {1'b0, rd_alloc_idx};
  assign wr_entry = {1'b1, wr_alloc_idx};
  assign rd_pick_entry = {1'b0, rd_pick_idx};
  assign wr_pick_entry = {1'b1, wr_pick_idx};
  assign rd_done_entry = {1'b0, rd_done_idx};
  assign wr_done_entry = {1'b1, wr_done_idx};

  always_comb begin
    leaving = '0;
    if (rd_done) begin
      leaving[rd_done_entry] = 1'b1;
    end
    if (wr_done) begin
      leaving[wr_done_entry] = 1'b1;
    end
  end

  function automatic logic is_write(input int unsigned e);
    return e >= TRACKERS;
  endfunction

  function automatic logic allowed(input entry_t e);
    return live[e] && !picked[e] && (waits[e] == '0) && (ahead[e] == '0);
  endfunction

  // counts of a new entry against the entries that stay
  logic [WaitW-1:0] rd_take_waits;
  logic [WaitW-1:0] wr_take_waits;
  logic [WaitW-1:0] wr_take_ahead;

  always_comb begin
    rd_take_waits = '0;
    wr_take_waits = '0;
    wr_take_ahead = '0;
    for (int unsigned f = 0; f < Entries; f++) begin
      if (live[f] && !leaving[f]) begin
        if (is_write(f) && (line[f] == rd_take_line)) begin
          rd_take_waits = rd_take_waits + 1'b1;
        end
        if (!is_write(f) && (line[f] == wr_take_line)) begin
          wr_take_waits = wr_take_waits + 1'b1;
        end
        if (is_write(f) && (line[f] == wr_take_line) && !picked[f] &&
            !(wr_pick && (entry_t'(f) == wr_pick_entry))) begin
          wr_take_ahead = wr_take_ahead + 1'b1;
        end
      end
    end
    if (wr_take && (wr_take_line == rd_take_line)) begin
      rd_take_waits = rd_take_waits + 1'b1;
    end
  end

  // model state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      picked <= '0;
      issued <= '0;
      next_aw_seq <= '0;
    end else begin
      next_aw_seq <= next_aw_seq + SeqW'(aw_fire);

      // a response frees its entry and releases the younger entries of the other kind
      for (int unsigned f = 0; f < Entries; f++) begin
        if (live[f] && !leaving[f]) begin
          if (rd_done && is_write(f) && (line[f] == line[rd_done_entry])) begin
            waits[f] <= waits[f] - 1'b1;
          end
          if (wr_done && !is_write(f) && (line[f] == line[wr_done_entry])) begin
            waits[f] <= waits[f] - 1'b1;
          end
          if (wr_pick && is_write(f) && (entry_t'(f) != wr_pick_entry) && !picked[f] &&
              (line[f] == line[wr_pick_entry])) begin
            ahead[f] <= ahead[f] - 1'b1;
          end
        end
      end
      live <= live & ~leaving;

      // passes over a request that may go
      for (int unsigned f = 0; f < Entries; f++) begin
        if (allowed(entry_t'(f)) && (is_write(f) ? wr_room : rd_room) &&
            !(is_write(f) ? (wr_pick && entry_t'(f) == wr_pick_entry) :
                            (rd_pick && entry_t'(f) == rd_pick_entry)) &&
            (passed[f] != '1)) begin
          passed[f] <= passed[f] + 1'b1;
        end
      end

      if (rd_pick) begin
        picked[rd_pick_entry] <= 1'b1;
      end
      if (wr_pick) begin
        picked[wr_pick_entry] <= 1'b1;
      end
      if (ar_fire) begin
        issued[{1'b0, ar_idx}] <= 1'b1;
      end
      if (aw_fire) begin
        issued[{1'b1, aw_idx}] <= 1'b1;
        aw_seq[aw_idx] <= next_aw_seq;
        sent_id[aw_idx] <= aw_id;
      end

      if (wr_take) begin
        live[wr_entry] <= 1'b1;
        picked[wr_entry] <= 1'b0;
        issued[wr_entry] <= 1'b0;
        line[wr_entry] <= wr_take_line;
        waits[wr_entry] <= wr_take_waits;
        ahead[wr_entry] <= wr_take_ahead;
        passed[wr_entry] <= '0;
      end
      if (rd_take) begin
        live[rd_entry] <= 1'b1;
        picked[rd_entry] <= 1'b0;
        issued[rd_entry] <= 1'b0;
        line[rd_entry] <= rd_take_line;
        waits[rd_entry] <= rd_take_waits;
        ahead[rd_entry] <= '0;
        passed[rd_entry] <= '0;
      end
    end
  end

  // writes in each ID's list, from the events that join and leave them
  logic [CountW-1:0] id_count[WRITE_IDS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < WRITE_IDS; i++) begin
        id_count[i] <= '0;
      end
    end else begin
      for (int i = 0; i < WRITE_IDS; i++) begin
        id_count[i] <= id_count[i] + CountW'(aw_counting && (aw_slot == IdW'(i))) -
            CountW'(b_valid && (b_slot == IdW'(i)));
      end
    end
  end

  // the oldest write of its ID is the one a B answers
  logic b_oldest;

  always_comb begin
    logic [SeqW-1:0] gap;
    b_oldest = 1'b1;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      gap = aw_seq[wr_done_idx] - aw_seq[i];
      if (live[TRACKERS+i] && issued[TRACKERS+i] && (sent_id[i] == b_id) &&
          (gap != '0) && !gap[SeqW-1]) begin
        b_oldest = 1'b0;
      end
    end
  end

  // counts against the model
  logic [CountW-1:0] rd_live_count;
  logic [CountW-1:0] wr_live_count;
  logic [CountW-1:0] wr_issued_count;
  logic [CountW-1:0] rd_waiting_count;
  logic [CountW-1:0] wr_waiting_count;
  logic [CountW+MEM_ID_W-1:0] id_total;
  logic busy_match;
  logic over_passed;

  always_comb begin
    rd_live_count = '0;
    wr_live_count = '0;
    wr_issued_count = '0;
    rd_waiting_count = '0;
    wr_waiting_count = '0;
    over_passed = 1'b0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      rd_live_count = rd_live_count + CountW'(live[i]);
      wr_live_count = wr_live_count + CountW'(live[TRACKERS+i]);
      wr_issued_count = wr_issued_count + CountW'(live[TRACKERS+i] && issued[TRACKERS+i]);
      rd_waiting_count = rd_waiting_count + CountW'(live[i] && picked[i] && !issued[i]);
      wr_waiting_count = wr_waiting_count +
          CountW'(live[TRACKERS+i] && picked[TRACKERS+i] && !issued[TRACKERS+i]);
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      if (live[e] && !picked[e] && (32'(passed[e]) > PassLimit)) begin
        over_passed = 1'b1;
      end
    end
    id_total = '0;
    busy_match = 1'b1;
    for (int unsigned i = 0; i < WRITE_IDS; i++) begin
      id_total = id_total + (CountW + MEM_ID_W)'(id_count[i]);
      if (id_busy[i] != (id_count[i] != '0)) begin
        busy_match = 1'b0;
      end
    end
  end

  logic rd_take_free;
  logic wr_take_free;
  logic rd_pick_legal;
  logic wr_pick_legal;
  logic ar_once;
  logic aw_once;
  logic rd_done_issued;
  logic wr_done_issued;
  logic counts_match;

  assign rd_take_free = !live[rd_entry];
  assign wr_take_free = !live[wr_entry];
  assign rd_pick_legal = allowed(rd_pick_entry);
  assign wr_pick_legal = allowed(wr_pick_entry);
  assign ar_once = live[{1'b0, ar_idx}] && picked[{1'b0, ar_idx}] && !issued[{1'b0, ar_idx}] &&
      (line[{1'b0, ar_idx}] == ar_line);
  assign aw_once = live[{1'b1, aw_idx}] && picked[{1'b1, aw_idx}] && !issued[{1'b1, aw_idx}] &&
      (line[{1'b1, aw_idx}] == aw_line);
  assign rd_done_issued = live[rd_done_entry] && issued[rd_done_entry];
  assign wr_done_issued = live[wr_done_entry] && issued[wr_done_entry] &&
      (sent_id[wr_done_idx] == b_id) && b_oldest;
  assign counts_match =
      (32'(rd_free_count) + 32'(rd_live_count) == TRACKERS) &&
      (32'(wr_free_count) + 32'(wr_live_count) == TRACKERS) &&
      (32'(id_total) + 32'(aw_counting) == 32'(wr_issued_count)) &&
      (32'(rd_waiting_count) == 32'(ar_count) + 32'(rd_sel_valid) + 32'(rd_out_valid)) &&
      (32'(wr_waiting_count) == 32'(aw_count) + 32'(wr_sel_valid) + 32'(wr_out_valid)) &&
      busy_match;

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      if (rd_take) take_into_free_read_tracker : assert (rd_take_free);
      if (wr_take) take_into_free_write_tracker : assert (wr_take_free);
      if (rd_pick) read_picked_when_line_allows : assert (rd_pick_legal);
      if (wr_pick) write_picked_when_line_allows : assert (wr_pick_legal);
      if (ar_fire) read_issued_once : assert (ar_once);
      if (aw_fire) write_issued_once : assert (aw_once);
      if (rd_done) read_answered_after_issue : assert (rd_done_issued);
      if (wr_done) write_answered_after_issue : assert (wr_done_issued);
      request_issued_within_bound : assert (!over_passed);
      tracker_counts_match : assert (counts_match);
    end
  end
`else
  take_into_free_read_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) rd_take |-> rd_take_free);

  take_into_free_write_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) wr_take |-> wr_take_free);

  read_picked_when_line_allows :
  assert property (@(posedge clk) disable iff (!rst_n) rd_pick |-> rd_pick_legal);

  write_picked_when_line_allows :
  assert property (@(posedge clk) disable iff (!rst_n) wr_pick |-> wr_pick_legal);

  read_issued_once :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> ar_once);

  write_issued_once :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> aw_once);

  read_answered_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) rd_done |-> rd_done_issued);

  write_answered_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done |-> wr_done_issued);

  // a request whose line allows it is picked before the round-robin pick has passed it by once
  request_issued_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !over_passed);

  tracker_counts_match :
  assert property (@(posedge clk) disable iff (!rst_n) counts_match);
`endif

endmodule

bind idl_mem_port_chan idl_mem_port_issue_chk #(
    .TRACKERS (TRACKERS),
    .WRITE_IDS(WRITE_IDS),
    .OUT_DEPTH(OUT_DEPTH)
) u_mem_port_issue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_take      (rd_take),
    .rd_alloc_idx (rd_alloc_idx),
    .rd_take_line (rd_take_req.line),
    .wr_take      (wr_take),
    .wr_alloc_idx (wr_alloc_idx),
    .wr_take_line (wr_take_req.line),
    .rd_room      (rd_room),
    .rd_pick      (rd_pick),
    .rd_pick_idx  (rd_pick_idx),
    .wr_room      (wr_room),
    .wr_pick      (wr_pick),
    .wr_pick_idx  (wr_pick_idx),
    .rd_sel_valid (rd_sel_valid),
    .rd_out_valid (rd_out_valid),
    .wr_sel_valid (wr_sel_valid),
    .wr_out_valid (wr_out_valid),
    .ar_count     (ar_count),
    .aw_count     (aw_count),
    .ar_fire      (ar_fire),
    .ar_idx       (ar_head.id),
    .ar_line      (ar_head.line),
    .aw_fire      (aw_fire),
    .aw_idx       (aw_head.idx),
    .aw_line      (aw_head.line),
    .aw_id        (m_axi_awid),
    .aw_counting  (aw_sent),
    .aw_slot      (aw_slot),
    .b_valid      (wr_done),
    .b_slot       (b_slot),
    .rd_done      (rd_done),
    .rd_done_idx  (rd_done_idx),
    .wr_done      (wr_done),
    .wr_done_idx  (wr_done_idx),
    .b_id         (wr_done_id),
    .rd_free_count(rd_free_count),
    .wr_free_count(wr_free_count),
    .id_busy      (id_busy)
);
