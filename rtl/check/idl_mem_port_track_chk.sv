module idl_mem_port_track_chk
  import idl_pkg::*;
#(
    parameter int unsigned TRACKERS = MEM_TRACKERS,
    localparam int unsigned TrackW = $clog2(TRACKERS),
    localparam int unsigned Entries = 2 * TRACKERS,
    localparam int unsigned EntryW = TrackW + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                    rd_take,
    input logic       [TrackW-1:0] rd_alloc_idx,
    input logic                    wr_take,
    input logic       [TrackW-1:0] wr_alloc_idx,
    input line_addr_t              line          [Entries],
    input logic       [Entries-1:0] live,
    input logic       [Entries-1:0] tail,
    input logic       [Entries-1:0] go,
    input logic       [Entries-1:0] sent,
    input logic       [Entries-1:0] behind,
    input logic                     wr_picked,
    input logic       [ TrackW-1:0] wr_picked_idx
);

  // Take order of the live entries, a write before a read of the same cycle. An entry may go
  // exactly when no older live entry of its line is of the other kind, so a request waits only
  // for its line and for nothing else. A write may be picked only once every older write of its
  // line has been. A write picked in the previous cycle still holds back the write behind it.
  // wide enough that no live entry is a wrap older than the newest
  localparam int unsigned SeqW = 32;

  typedef logic [EntryW-1:0] entry_t;

  logic [SeqW-1:0] seq[Entries];
  logic [SeqW-1:0] next_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq <= '0;
    end else begin
      next_seq <= next_seq + SeqW'(wr_take) + SeqW'(rd_take);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_take) begin
      seq[{1'b1, wr_alloc_idx}] <= next_seq;
    end
    if (rd_take) begin
      seq[{1'b0, rd_alloc_idx}] <= next_seq + SeqW'(wr_take);
    end
  end

  function automatic logic older(input entry_t first, input entry_t second);
    logic [SeqW-1:0] gap;
    gap = seq[second] - seq[first];
    return (gap != '0) && !gap[SeqW-1];
  endfunction

  function automatic logic may_go(input entry_t e);
    logic blocked;
    blocked = 1'b0;
    for (int unsigned f = 0; f < Entries; f++) begin
      if (live[f] && (entry_t'(f) >= entry_t'(TRACKERS)) != e[EntryW-1] && line[f] == line[e] &&
          older(entry_t'(f), e)) begin
        blocked = 1'b1;
      end
    end
    return !blocked;
  endfunction

  function automatic logic held_behind(input entry_t e);
    logic found;
    found = 1'b0;
    for (int unsigned f = TRACKERS; f < Entries; f++) begin
      if (live[f] && (!sent[f] || (wr_picked && entry_t'(f) == {1'b1, wr_picked_idx})) &&
          line[f] == line[e] && older(entry_t'(f), e)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic int unsigned tails_of(input entry_t e);
    int unsigned count;
    count = 0;
    for (int unsigned f = 0; f < Entries; f++) begin
      if (live[f] && tail[f] && line[f] == line[e]) begin
        count++;
      end
    end
    return count;
  endfunction

  // Every entry is checked in a small build, and in a full one the two entries taken last, so
  // that a simulation does not search all pairs in every cycle.
  localparam bit Every = (Entries <= 32);

  logic rd_taken_last;
  logic wr_taken_last;
  logic [TrackW-1:0] rd_last_idx;
  logic [TrackW-1:0] wr_last_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_taken_last <= 1'b0;
      wr_taken_last <= 1'b0;
    end else begin
      rd_taken_last <= rd_take;
      wr_taken_last <= wr_take;
    end
    rd_last_idx <= rd_alloc_idx;
    wr_last_idx <= wr_alloc_idx;
  end

  // The searches run in plain logic, so the assertions sample their results with the state of the
  // same cycle; a function called from an assertion would read the state after the edge.
  logic [Entries-1:0] line_allows;
  logic [Entries-1:0] older_write_unsent;
  logic [Entries-1:0] single_tail;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (Every || entry_t'(e) == {1'b0, rd_last_idx} || entry_t'(e) == {1'b1, wr_last_idx}) begin
        line_allows[e] = may_go(entry_t'(e));
        older_write_unsent[e] = held_behind(entry_t'(e));
        single_tail[e] = (tails_of(entry_t'(e)) == 1);
      end else begin
        line_allows[e] = 1'b0;
        older_write_unsent[e] = 1'b0;
        single_tail[e] = 1'b0;
      end
    end
  end

  if (Every) begin : g_every
    for (genvar e = 0; e < Entries; e++) begin : g_entry
`ifdef FORMAL
      always_comb begin
        if (rst_n && live[e]) begin
          goes_exactly_when_line_allows : assert (go[e] == line_allows[e]);
          one_tail_per_line : assert (single_tail[e]);
          sent_after_go : assert (!sent[e] || go[e]);
        end
        if (rst_n && live[e] && e >= TRACKERS && !sent[e]) begin
          write_after_older_writes :
          assert ((go[e] && !behind[e]) == (line_allows[e] && !older_write_unsent[e]));
        end
      end
`else
      goes_exactly_when_line_allows :
      assert property (@(posedge clk) disable iff (!rst_n) live[e] |-> go[e] == line_allows[e]);

      one_tail_per_line :
      assert property (@(posedge clk) disable iff (!rst_n) live[e] |-> single_tail[e]);

      sent_after_go :
      assert property (@(posedge clk) disable iff (!rst_n) live[e] && sent[e] |-> go[e]);

      if (e >= TRACKERS) begin : g_write
        write_after_older_writes :
        assert property (@(posedge clk) disable iff (!rst_n)
            live[e] && !sent[e] |->
            (go[e] && !behind[e]) == (line_allows[e] && !older_write_unsent[e]));
      end
`endif
    end
  end else begin : g_taken
    logic [EntryW-1:0] rd_entry;
    logic [EntryW-1:0] wr_entry;

    assign rd_entry = {1'b0, rd_last_idx};
    assign wr_entry = {1'b1, wr_last_idx};

    read_goes_when_line_allows :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_taken_last |-> go[rd_entry] == line_allows[rd_entry] && single_tail[rd_entry]);

    write_goes_when_line_allows :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_taken_last |-> go[wr_entry] == line_allows[wr_entry] && single_tail[wr_entry] &&
        (!go[wr_entry] || behind[wr_entry] == older_write_unsent[wr_entry]));
  end

endmodule

bind idl_mem_port_track idl_mem_port_track_chk #(
    .TRACKERS(TRACKERS)
) u_mem_port_track_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rd_take     (rd_take),
    .rd_alloc_idx(rd_alloc_idx),
    .wr_take     (wr_take),
    .wr_alloc_idx(wr_alloc_idx),
    .line        (line),
    .live        (live),
    .tail        (tail),
    .go          (go),
    .sent        (sent),
    .behind      (behind),
    .wr_picked   (wr_picked),
    .wr_picked_idx(wr_picked_idx)
);
