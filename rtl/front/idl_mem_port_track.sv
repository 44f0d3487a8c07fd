module idl_mem_port_track
  import idl_pkg::*;
#(
    parameter int unsigned TRACKERS = MEM_TRACKERS,
    localparam int unsigned TrackW = $clog2(TRACKERS),
    localparam int unsigned CountW = $clog2(TRACKERS + 1)
) (
    input logic clk,
    input logic rst_n,

    // allocation at take, reads and writes
    input  logic                    rd_take,
    input  line_addr_t              rd_take_line,
    output logic       [TrackW-1:0] rd_alloc_idx,
    output logic       [CountW-1:0] rd_free_count,
    input  logic                    wr_take,
    input  line_addr_t              wr_take_line,
    output logic       [TrackW-1:0] wr_alloc_idx,
    output logic       [CountW-1:0] wr_free_count,

    // entries whose line allows them downstream, one of each kind per cycle
    input  logic                    rd_room,
    output logic                    rd_pick,
    output logic       [TrackW-1:0] rd_pick_idx,
    input  logic       [TrackW-1:0] rd_sel_idx,
    output line_addr_t              rd_sel_line,
    input  logic                    wr_room,
    output logic                    wr_pick,
    output logic       [TrackW-1:0] wr_pick_idx,
    input  logic       [TrackW-1:0] wr_sel_idx,
    output line_addr_t              wr_sel_line,

    // responses free their entries
    input  logic                    rd_done,
    input  logic       [TrackW-1:0] rd_done_idx,
    input  logic                    wr_done,
    input  logic       [TrackW-1:0] wr_done_idx,
    input  logic       [TrackW-1:0] rd_look_idx,
    output line_addr_t              rd_look_line,
    output line_addr_t              wr_done_line
);

  // Reads sit at entries 0 to 255 and writes at 256 to 511. The live requests of a line form
  // runs of one kind in the order of take, and only the oldest run is downstream. Run numbers
  // count per line and are wide enough that no two live runs of a line share one.
  localparam int unsigned Entries = 2 * TRACKERS;
  localparam int unsigned EntryW = TrackW + 1;
  localparam int unsigned RunW = EntryW;

  typedef logic [RunW-1:0] run_t;
  typedef logic [EntryW-1:0] entry_t;

  line_addr_t line[Entries];
  run_t run[Entries];
  logic [Entries-1:0] live;
  logic [Entries-1:0] tail;
  logic [Entries-1:0] go;
  logic [Entries-1:0] sent;
  logic [Entries-1:0] behind;
  logic [TRACKERS-1:0] has_next;
  logic [TrackW-1:0] next_write[TRACKERS];

  // responses, registered with their line and run before the search
  entry_t done_entry[2];
  logic [1:0] done_valid;
  line_addr_t done_line[2];
  run_t done_run[2];
  logic [Entries-1:0] freeing;
  logic [Entries-1:0] done_rest[2];
  logic [Entries-1:0] done_wake[2];
  logic [1:0] done_last;
  logic [1:0] done_taken_over;
  logic [Entries-1:0] wake;
  logic [Entries-1:0] tail_move;

  // takes
  entry_t wr_entry;
  entry_t rd_entry;
  logic [Entries-1:0] wr_match;
  logic [Entries-1:0] rd_match;
  logic wr_found;
  logic rd_found;
  entry_t wr_tail;
  entry_t rd_tail;
  logic wr_tail_write;
  logic rd_tail_write;
  run_t wr_tail_run;
  run_t rd_tail_run;
  logic wr_tail_go;
  logic rd_tail_go;
  logic wr_tail_sent;
  run_t wr_run;
  run_t rd_run;
  logic wr_go;
  logic rd_go;
  logic wr_behind;
  logic wr_after_write;
  logic rd_after_take;

  // picks
  logic [TRACKERS-1:0] rd_ready;
  logic [TRACKERS-1:0] wr_ready;
  logic [TrackW-1:0] rd_first;
  logic [TrackW-1:0] wr_first;

  function automatic entry_t first_of(input logic [Entries-1:0] vector);
    entry_t index;
    index = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (vector[i]) begin
        index = entry_t'(i);
      end
    end
    return index;
  endfunction

  function automatic entry_t onehot_index(input logic [Entries-1:0] vector);
    entry_t index;
    index = '0;
    for (int i = 0; i < Entries; i++) begin
      if (vector[i]) begin
        index = index | entry_t'(i);
      end
    end
    return index;
  endfunction

  // responses
  // The last response of the oldest run lets the next run of its line go. A tail that leaves
  // before the rest of its run hands the tail to one of them, which has the same kind and run.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= '0;
    end else begin
      done_valid <= {wr_done, rd_done};
    end
  end

  always_ff @(posedge clk) begin
    if (rd_done) begin
      done_entry[0] <= {1'b0, rd_done_idx};
      done_line[0]  <= line[{1'b0, rd_done_idx}];
      done_run[0]   <= run[{1'b0, rd_done_idx}];
    end
    if (wr_done) begin
      done_entry[1] <= {1'b1, wr_done_idx};
      done_line[1]  <= line[{1'b1, wr_done_idx}];
      done_run[1]   <= run[{1'b1, wr_done_idx}];
    end
  end

  always_comb begin
    freeing = '0;
    for (int k = 0; k < 2; k++) begin
      if (done_valid[k]) begin
        freeing[done_entry[k]] = 1'b1;
      end
    end
  end

  always_comb begin
    wake = '0;
    tail_move = '0;
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < Entries; i++) begin
        done_rest[k][i] = live[i] && !freeing[i] && (line[i] == done_line[k]) &&
            (run[i] == done_run[k]);
        done_wake[k][i] = live[i] && (line[i] == done_line[k]) && (run[i] == done_run[k] + 1'b1);
      end
      done_last[k] = done_valid[k] && !(|done_rest[k]);
      if (done_last[k]) begin
        wake = wake | done_wake[k];
      end else if (done_valid[k] && tail[done_entry[k]] && !done_taken_over[k]) begin
        tail_move[first_of(done_rest[k])] = 1'b1;
      end
    end
  end

  // A take in the cycle of a response still finds the leaving tail, whose kind, run and state it
  // needs, and then becomes the tail itself, so the tail is not handed on.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      done_taken_over[k] = (wr_take && wr_match[done_entry[k]]) ||
          (rd_take && rd_match[done_entry[k]]);
    end
  end

  // the run after a response that ended its run goes in the same cycle
  function automatic logic woken(input line_addr_t take_line, input run_t take_run);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (done_last[k] && (done_line[k] == take_line) && (done_run[k] + 1'b1 == take_run)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // write take
  // A write of a line that has live requests joins the run of the newest one when that is a
  // write, and starts a run after it otherwise.
  assign wr_entry = {1'b1, wr_alloc_idx};

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      wr_match[i] = live[i] && tail[i] && (line[i] == wr_take_line);
    end
  end

  assign wr_found = |wr_match;
  assign wr_tail = onehot_index(wr_match);
  assign wr_tail_write = wr_tail[TrackW];
  assign wr_tail_run = run[wr_tail];
  assign wr_tail_go = go[wr_tail] || wake[wr_tail];
  assign wr_tail_sent = sent[wr_tail] || (wr_pick && (wr_pick_idx == wr_tail[TrackW-1:0]));
  assign wr_after_write = wr_found && wr_tail_write;

  always_comb begin
    wr_run = '0;
    wr_go = 1'b1;
    wr_behind = 1'b0;
    if (wr_found) begin
      if (wr_tail_write) begin
        wr_run = wr_tail_run;
        wr_go = wr_tail_go;
        wr_behind = !wr_tail_sent;
      end else begin
        wr_run = wr_tail_run + 1'b1;
        wr_go = woken(wr_take_line, wr_tail_run + 1'b1);
      end
    end
  end

  // read take
  // A write taken in the same cycle is the older of the two.
  assign rd_entry = {1'b0, rd_alloc_idx};
  assign rd_after_take = wr_take && (wr_take_line == rd_take_line);

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      rd_match[i] = live[i] && tail[i] && (line[i] == rd_take_line);
    end
  end

  assign rd_found = rd_after_take || (|rd_match);
  assign rd_tail = rd_after_take ? wr_entry : onehot_index(rd_match);
  assign rd_tail_write = rd_tail[TrackW];
  assign rd_tail_run = rd_after_take ? wr_run : run[rd_tail];
  assign rd_tail_go = go[rd_tail] || wake[rd_tail];

  // A read behind the write taken with it waits for that write's B, even when the write joins a
  // run whose last response leaves in this cycle.
  always_comb begin
    rd_run = '0;
    rd_go  = 1'b1;
    if (rd_found) begin
      if (!rd_tail_write) begin
        rd_run = rd_tail_run;
        rd_go  = rd_tail_go;
      end else begin
        rd_run = rd_tail_run + 1'b1;
        rd_go  = !rd_after_take && woken(rd_take_line, rd_tail_run + 1'b1);
      end
    end
  end

  // entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      tail <= '0;
      go <= '0;
      sent <= '0;
      behind <= '0;
      has_next <= '0;
    end else begin
      live <= live & ~freeing;
      tail <= (tail & ~freeing) | tail_move;
      go <= go | wake;
      if (rd_pick) begin
        sent[{1'b0, rd_pick_idx}] <= 1'b1;
      end
      if (wr_pick) begin
        sent[{1'b1, wr_pick_idx}] <= 1'b1;
        if (has_next[wr_pick_idx]) begin
          behind[{1'b1, next_write[wr_pick_idx]}] <= 1'b0;
        end
      end
      if (wr_take) begin
        live[wr_entry] <= 1'b1;
        go[wr_entry] <= wr_go;
        sent[wr_entry] <= 1'b0;
        behind[wr_entry] <= wr_behind;
        has_next[wr_alloc_idx] <= 1'b0;
        if (wr_found) begin
          tail[wr_tail] <= 1'b0;
        end
        if (wr_after_write) begin
          has_next[wr_tail[TrackW-1:0]] <= 1'b1;
        end
        tail[wr_entry] <= 1'b1;
      end
      if (rd_take) begin
        live[rd_entry] <= 1'b1;
        go[rd_entry] <= rd_go;
        sent[rd_entry] <= 1'b0;
        behind[rd_entry] <= 1'b0;
        if (rd_found) begin
          tail[rd_tail] <= 1'b0;
        end
        tail[rd_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_take) begin
      line[wr_entry] <= wr_take_line;
      run[wr_entry]  <= wr_run;
    end
    if (rd_take) begin
      line[rd_entry] <= rd_take_line;
      run[rd_entry]  <= rd_run;
    end
    if (wr_take && wr_after_write) begin
      next_write[wr_tail[TrackW-1:0]] <= wr_alloc_idx;
    end
  end

  // allocation
  // The next free entry of each kind is picked a cycle ahead from registered state, so a take
  // writes through a registered index.
  logic [TRACKERS-1:0] rd_taken;
  logic [TRACKERS-1:0] wr_taken;
  logic [TrackW-1:0] rd_free_pick;
  logic [TrackW-1:0] wr_free_pick;

  always_comb begin
    rd_taken = live[0+:TRACKERS];
    wr_taken = live[TRACKERS+:TRACKERS];
    if (rd_take) begin
      rd_taken[rd_alloc_idx] = 1'b1;
    end
    if (wr_take) begin
      wr_taken[wr_alloc_idx] = 1'b1;
    end
    rd_free_pick = '0;
    wr_free_pick = '0;
    for (int i = TRACKERS - 1; i >= 0; i--) begin
      if (!rd_taken[i]) begin
        rd_free_pick = TrackW'(i);
      end
      if (!wr_taken[i]) begin
        wr_free_pick = TrackW'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_alloc_idx  <= '0;
      wr_alloc_idx  <= '0;
      rd_free_count <= CountW'(TRACKERS);
      wr_free_count <= CountW'(TRACKERS);
    end else begin
      rd_alloc_idx  <= rd_free_pick;
      wr_alloc_idx  <= wr_free_pick;
      rd_free_count <= rd_free_count + CountW'(done_valid[0]) - CountW'(rd_take);
      wr_free_count <= wr_free_count + CountW'(done_valid[1]) - CountW'(wr_take);
    end
  end

  // picks
  // Reads go in any order. A write waits for the write of its line ahead of it to be picked, so
  // the writes of a line leave in the order of take.
  logic [TrackW-1:0] rd_last;
  logic [TrackW-1:0] wr_last;

  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      rd_ready[i] = live[i] && go[i] && !sent[i];
      wr_ready[i] = live[TRACKERS+i] && go[TRACKERS+i] && !sent[TRACKERS+i] &&
          !behind[TRACKERS+i];
    end
  end

  // lowest ready entry above the last pick, else the lowest
  always_comb begin
    logic rd_above;
    logic wr_above;
    rd_first = '0;
    wr_first = '0;
    rd_above = 1'b0;
    wr_above = 1'b0;
    for (int i = TRACKERS - 1; i >= 0; i--) begin
      if (rd_ready[i] && (TrackW'(i) > rd_last)) begin
        rd_first = TrackW'(i);
        rd_above = 1'b1;
      end
      if (wr_ready[i] && (TrackW'(i) > wr_last)) begin
        wr_first = TrackW'(i);
        wr_above = 1'b1;
      end
    end
    if (!rd_above) begin
      for (int i = TRACKERS - 1; i >= 0; i--) begin
        if (rd_ready[i]) begin
          rd_first = TrackW'(i);
        end
      end
    end
    if (!wr_above) begin
      for (int i = TRACKERS - 1; i >= 0; i--) begin
        if (wr_ready[i]) begin
          wr_first = TrackW'(i);
        end
      end
    end
  end

  assign rd_pick = rd_room && (|rd_ready);
  assign wr_pick = wr_room && (|wr_ready);
  assign rd_pick_idx = rd_first;
  assign wr_pick_idx = wr_first;
  assign rd_sel_line = line[{1'b0, rd_sel_idx}];
  assign wr_sel_line = line[{1'b1, wr_sel_idx}];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_last <= '0;
      wr_last <= '0;
    end else begin
      if (rd_pick) begin
        rd_last <= rd_pick_idx;
      end
      if (wr_pick) begin
        wr_last <= wr_pick_idx;
      end
    end
  end

  // lookups for the responses
  assign rd_look_line = line[{1'b0, rd_look_idx}];
  assign wr_done_line = line[{1'b1, wr_done_idx}];

endmodule
