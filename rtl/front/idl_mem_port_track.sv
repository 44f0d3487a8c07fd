module idl_mem_port_track
  import idl_pkg::*;
#(
    parameter int unsigned TRACKERS = MEM_TRACKERS,
    localparam int unsigned TrackW = $clog2(TRACKERS),
    localparam int unsigned EntryW = TrackW + 1,
    localparam int unsigned CountW = $clog2(TRACKERS + 1)
) (
    input logic clk,
    input logic rst_n,

    // requests a cycle before their take, compared against the line store
    input logic       rd_look,
    input line_addr_t rd_look_line,
    input logic       wr_look,
    input line_addr_t wr_look_line,

    // allocation at take, reads and writes
    input  logic                      rd_take,
    input  line_addr_t                rd_take_line,
    output logic       [  TrackW-1:0] rd_alloc_idx,
    output logic       [TRACKERS-1:0] rd_alloc_onehot,
    output logic       [  EntryW-1:0] rd_take_run,
    output logic       [  CountW-1:0] rd_free_count,
    input  logic                      wr_take,
    input  line_addr_t                wr_take_line,
    output logic       [  TrackW-1:0] wr_alloc_idx,
    output logic       [TRACKERS-1:0] wr_alloc_onehot,
    output logic       [  EntryW-1:0] wr_take_run,
    output logic       [  CountW-1:0] wr_free_count,

    // entries whose line allows them downstream, one of each kind per cycle
    input  logic              rd_room,
    output logic              rd_pick,
    output logic [TrackW-1:0] rd_pick_idx,
    input  logic              wr_room,
    output logic              wr_pick,
    output logic [TrackW-1:0] wr_pick_idx,

    // responses free their entries; line, run and the run after it come from the port's own copy
    input logic                    rd_done,
    input logic       [TrackW-1:0] rd_done_idx,
    input line_addr_t              rd_done_line,
    input logic       [EntryW-1:0] rd_done_run,
    input logic       [EntryW-1:0] rd_done_next,
    input logic                    wr_done,
    input logic       [TrackW-1:0] wr_done_idx,
    input line_addr_t              wr_done_line,
    input logic       [EntryW-1:0] wr_done_run,
    input logic       [EntryW-1:0] wr_done_next
);

  // Reads sit at entries 0 to 255 and writes at 256 to 511. The live requests of a line form
  // runs of one kind in the order of take, and only the oldest run is downstream. Run numbers
  // count per line and are wide enough that no two live runs of a line share one.
  localparam int unsigned Entries = 2 * TRACKERS;
  localparam int unsigned RunW = EntryW;
  localparam int unsigned Group = 16;
  localparam int unsigned Groups = (Entries + Group - 1) / Group;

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

  // entries written at this edge, whose stored line is not yet the one compared
  logic [Entries-1:0] writing;

  // responses, registered with the entries of their line in their own run and in the next
  entry_t done_entry[2];
  logic [1:0] done_valid;
  run_t done_run[2];
  logic [Entries-1:0] done_same_run[2];
  logic [Entries-1:0] done_next_run[2];
  logic [1:0] done_same_wr;
  logic [1:0] done_same_rd;
  logic [Entries-1:0] done_onehot[2];
  logic [Entries-1:0] freeing;
  logic [Entries-1:0] done_run_live[2];
  logic [Entries-1:0] done_next_live[2];
  logic [Entries-1:0] done_rest[2];
  logic [1:0] done_last;

  // the takes of the previous cycle, whose runs the response compares could not see yet
  logic taken_wr;
  logic taken_rd;
  logic [TrackW-1:0] taken_wr_idx;
  logic [TrackW-1:0] taken_rd_idx;
  run_t taken_wr_run;
  run_t taken_rd_run;
  logic [1:0] done_taken_over;
  logic [Entries-1:0] wake;
  logic [Entries-1:0] tail_move;

  // takes
  logic [Entries-1:0] rd_same;
  logic [Entries-1:0] wr_same;
  logic rd_after_take;
  logic [Entries-1:0] wr_entry_onehot;
  logic [Entries-1:0] rd_entry_onehot;
  logic [Entries-1:0] wr_match;
  logic [Entries-1:0] rd_match;
  logic wr_found;
  logic rd_found;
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

  // picks
  logic [TRACKERS-1:0] rd_ready;
  logic [TRACKERS-1:0] wr_ready;
  logic [TRACKERS-1:0] rd_pick_onehot;
  logic [TRACKERS-1:0] wr_pick_onehot;

  // Lowest set bit as a one-hot vector, in groups of 16 so that no chain runs along the vector.
  function automatic logic [Entries-1:0] lowest(input logic [Entries-1:0] vector);
    logic [Groups*Group-1:0] padded;
    logic [Groups-1:0] group_any;
    logic [Groups*Group-1:0] result;
    padded = (Groups * Group)'(vector);
    for (int g = 0; g < Groups; g++) begin
      group_any[g] = |padded[g*Group+:Group];
    end
    for (int g = 0; g < Groups; g++) begin
      for (int b = 0; b < Group; b++) begin
        result[g*Group+b] = padded[g*Group+b] &&
            !(|(padded[g*Group+:Group] & ((Group'(1) << b) - Group'(1)))) &&
            !(|(group_any & ((Groups'(1) << g) - Groups'(1))));
      end
    end
    return Entries'(result);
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

  function automatic run_t run_of(input logic [Entries-1:0] vector, input run_t runs[Entries]);
    run_t value;
    value = '0;
    for (int i = 0; i < Entries; i++) begin
      value = value | (runs[i] & {RunW{vector[i]}});
    end
    return value;
  endfunction

  assign wr_entry_onehot = {wr_alloc_onehot, TRACKERS'(0)};
  assign rd_entry_onehot = {TRACKERS'(0), rd_alloc_onehot};
  assign writing = (wr_take ? wr_entry_onehot : '0) | (rd_take ? rd_entry_onehot : '0);

  // line compares
  // Each request and each response compares its line against the store a cycle ahead and keeps
  // the result. An entry written in that cycle still holds its old line, so its bit comes from a
  // compare with the line being taken instead.
  localparam int unsigned Keys = 4;
  localparam int unsigned KeyRdLook = 0;
  localparam int unsigned KeyWrLook = 1;
  localparam int unsigned KeyRdDone = 2;
  localparam int unsigned KeyWrDone = 3;

  line_addr_t key[Keys];
  logic [Entries-1:0] same[Keys];

  assign key[KeyRdLook] = rd_look_line;
  assign key[KeyWrLook] = wr_look_line;
  assign key[KeyRdDone] = rd_done_line;
  assign key[KeyWrDone] = wr_done_line;

  always_comb begin
    for (int c = 0; c < Keys; c++) begin
      for (int i = 0; i < Entries; i++) begin
        same[c][i] = (line[i] == key[c]) && !writing[i];
      end
      if (wr_take && (wr_take_line == key[c])) begin
        same[c] = same[c] | wr_entry_onehot;
      end
      if (rd_take && (rd_take_line == key[c])) begin
        same[c] = same[c] | rd_entry_onehot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_look) begin
      rd_same <= same[KeyRdLook];
      rd_after_take <= wr_look && (wr_look_line == rd_look_line);
    end
    if (wr_look) begin
      wr_same <= same[KeyWrLook];
    end
  end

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

  // An entry written at this edge gets its line compare from the take, and its run compare in the
  // next cycle from the registered run of that take.
  logic [Entries-1:0] rd_done_same_run;
  logic [Entries-1:0] rd_done_next_run;
  logic [Entries-1:0] wr_done_same_run;
  logic [Entries-1:0] wr_done_next_run;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      rd_done_same_run[i] = same[KeyRdDone][i] && !writing[i] && (run[i] == rd_done_run);
      rd_done_next_run[i] = same[KeyRdDone][i] && !writing[i] && (run[i] == rd_done_next);
      wr_done_same_run[i] = same[KeyWrDone][i] && !writing[i] && (run[i] == wr_done_run);
      wr_done_next_run[i] = same[KeyWrDone][i] && !writing[i] && (run[i] == wr_done_next);
    end
  end

  always_ff @(posedge clk) begin
    if (rd_done) begin
      done_entry[0]    <= {1'b0, rd_done_idx};
      done_run[0]      <= rd_done_run;
      done_same_run[0] <= rd_done_same_run;
      done_next_run[0] <= rd_done_next_run;
      done_same_wr[0]  <= wr_take && (wr_take_line == rd_done_line);
      done_same_rd[0]  <= rd_take && (rd_take_line == rd_done_line);
    end
    if (wr_done) begin
      done_entry[1]    <= {1'b1, wr_done_idx};
      done_run[1]      <= wr_done_run;
      done_same_run[1] <= wr_done_same_run;
      done_next_run[1] <= wr_done_next_run;
      done_same_wr[1]  <= wr_take && (wr_take_line == wr_done_line);
      done_same_rd[1]  <= rd_take && (rd_take_line == wr_done_line);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_wr <= 1'b0;
      taken_rd <= 1'b0;
    end else begin
      taken_wr <= wr_take;
      taken_rd <= rd_take;
    end
  end

  always_ff @(posedge clk) begin
    taken_wr_idx <= wr_alloc_idx;
    taken_rd_idx <= rd_alloc_idx;
    taken_wr_run <= wr_run;
    taken_rd_run <= rd_run;
  end

  always_comb begin
    freeing = '0;
    for (int k = 0; k < 2; k++) begin
      done_onehot[k] = Entries'(1) << done_entry[k];
      if (done_valid[k]) begin
        freeing = freeing | done_onehot[k];
      end
    end
  end

  // the live entries of each response's run and of the run after it
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      done_run_live[k] = done_same_run[k];
      done_next_live[k] = done_next_run[k];
      if (done_same_wr[k] && taken_wr) begin
        if (taken_wr_run == done_run[k]) begin
          done_run_live[k][{1'b1, taken_wr_idx}] = 1'b1;
        end
        if (taken_wr_run == done_run[k] + 1'b1) begin
          done_next_live[k][{1'b1, taken_wr_idx}] = 1'b1;
        end
      end
      if (done_same_rd[k] && taken_rd) begin
        if (taken_rd_run == done_run[k]) begin
          done_run_live[k][{1'b0, taken_rd_idx}] = 1'b1;
        end
        if (taken_rd_run == done_run[k] + 1'b1) begin
          done_next_live[k][{1'b0, taken_rd_idx}] = 1'b1;
        end
      end
      done_run_live[k] = done_run_live[k] & live;
      done_next_live[k] = done_next_live[k] & live;
      done_rest[k] = done_run_live[k] & ~freeing;
      done_last[k] = done_valid[k] && !(|done_rest[k]);
    end
  end

  always_comb begin
    wake = '0;
    tail_move = '0;
    for (int k = 0; k < 2; k++) begin
      if (done_last[k]) begin
        wake = wake | done_next_live[k];
      end else if (done_valid[k] && (|(tail & done_onehot[k])) && !done_taken_over[k]) begin
        tail_move = tail_move | lowest(done_rest[k]);
      end
    end
  end

  // A take in the cycle of a response still finds the leaving tail, whose kind, run and state it
  // needs, and then becomes the tail itself, so the tail is not handed on.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      done_taken_over[k] = (wr_take && (|(wr_match & done_onehot[k]))) ||
          (rd_take && (|(rd_match & done_onehot[k])));
    end
  end

  // The run after a response that ended its run goes in the same cycle. The entries of the ended
  // run are all leaving, so a take whose tail is one of them starts the next run with go set. The
  // take's own reductions run beside the last-response decision and meet it at the end.
  logic wr_tail_woken;
  logic rd_tail_woken;

  always_comb begin
    wr_tail_go = |(wr_match & go);
    rd_tail_go = |(rd_match & go);
    wr_tail_woken = 1'b0;
    rd_tail_woken = 1'b0;
    for (int k = 0; k < 2; k++) begin
      wr_tail_go = wr_tail_go || (done_last[k] && (|(wr_match & done_next_live[k])));
      rd_tail_go = rd_tail_go || (done_last[k] && (|(rd_match & done_next_live[k])));
      wr_tail_woken = wr_tail_woken || (done_last[k] && (|(wr_match & done_run_live[k])));
      rd_tail_woken = rd_tail_woken || (done_last[k] && (|(rd_match & done_run_live[k])));
    end
  end

  // write take
  // A write of a line that has live requests joins the run of the newest one when that is a
  // write, and starts a run after it otherwise. The live tail of its line is one-hot.
  assign wr_match = wr_same & live & tail;
  assign wr_found = |wr_match;
  assign wr_tail_write = |wr_match[Entries-1:TRACKERS];
  assign wr_tail_run = run_of(wr_match, run);
  assign wr_tail_sent = |(wr_match & sent);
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
        wr_go = wr_tail_woken;
      end
    end
  end

  // read take
  // A write taken in the same cycle is the older of the two.
  assign wr_take_run = wr_run;

  assign rd_match = rd_same & live & tail;
  assign rd_found = rd_after_take || (|rd_match);
  assign rd_tail_write = rd_after_take || (|rd_match[Entries-1:TRACKERS]);
  assign rd_tail_run = rd_after_take ? wr_run : run_of(rd_match, run);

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
        rd_go  = !rd_after_take && rd_tail_woken;
      end
    end
  end

  assign rd_take_run = rd_run;

  // entry state
  // The write behind a picked write may go from the cycle after the pick, so the pick's search
  // does not run on into the list of writes.
  logic wr_picked;
  logic [TrackW-1:0] wr_picked_idx;
  logic [TRACKERS-1:0] behind_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_picked <= 1'b0;
    end else begin
      wr_picked <= wr_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_pick) begin
      wr_picked_idx <= wr_pick_idx;
    end
  end

  assign behind_clear = (wr_picked && has_next[wr_picked_idx]) ?
      (TRACKERS'(1) << next_write[wr_picked_idx]) : '0;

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
        sent[TRACKERS-1:0] <= sent[TRACKERS-1:0] | rd_pick_onehot;
      end
      if (wr_pick) begin
        sent[Entries-1:TRACKERS] <= sent[Entries-1:TRACKERS] | wr_pick_onehot;
      end
      behind[Entries-1:TRACKERS] <= behind[Entries-1:TRACKERS] & ~behind_clear;
      for (int i = 0; i < Entries; i++) begin
        if (wr_take && wr_entry_onehot[i]) begin
          live[i] <= 1'b1;
          go[i] <= wr_go;
          sent[i] <= 1'b0;
          behind[i] <= wr_behind;
          tail[i] <= 1'b1;
        end
        if (wr_take && wr_match[i]) begin
          tail[i] <= 1'b0;
        end
        if (rd_take && rd_entry_onehot[i]) begin
          live[i] <= 1'b1;
          go[i] <= rd_go;
          sent[i] <= 1'b0;
          behind[i] <= 1'b0;
          tail[i] <= 1'b1;
        end
        if (rd_take && (rd_after_take ? wr_entry_onehot[i] : rd_match[i])) begin
          tail[i] <= 1'b0;
        end
      end
      for (int i = 0; i < TRACKERS; i++) begin
        if (wr_take && wr_alloc_onehot[i]) begin
          has_next[i] <= 1'b0;
        end
        if (wr_take && wr_after_write && wr_match[TRACKERS+i]) begin
          has_next[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Entries; i++) begin
      if (wr_take && wr_entry_onehot[i]) begin
        line[i] <= wr_take_line;
        run[i]  <= wr_run;
      end
      if (rd_take && rd_entry_onehot[i]) begin
        line[i] <= rd_take_line;
        run[i]  <= rd_run;
      end
    end
    for (int i = 0; i < TRACKERS; i++) begin
      if (wr_take && wr_after_write && wr_match[TRACKERS+i]) begin
        next_write[i] <= wr_alloc_idx;
      end
    end
  end

  // allocation
  // The next free entry of each kind is picked a cycle ahead from registered state and kept both
  // one-hot, for the entry state, and as an index, for the stores. A response counts its entry
  // free a cycle before the entry leaves, because a request granted on that count is taken two
  // cycles after its grant, when the entry is free. The candidates with and without this cycle's
  // take are found side by side, and the take only chooses.
  logic [TRACKERS-1:0] rd_free_kept;
  logic [TRACKERS-1:0] wr_free_kept;
  logic [TRACKERS-1:0] rd_free_taken;
  logic [TRACKERS-1:0] wr_free_taken;
  logic [TrackW-1:0] rd_free_kept_idx;
  logic [TrackW-1:0] wr_free_kept_idx;
  logic [TrackW-1:0] rd_free_taken_idx;
  logic [TrackW-1:0] wr_free_taken_idx;
  logic [TRACKERS-1:0] rd_free_onehot;
  logic [TRACKERS-1:0] wr_free_onehot;
  logic [TrackW-1:0] rd_free_idx;
  logic [TrackW-1:0] wr_free_idx;

  logic [TRACKERS-1:0] rd_idle;
  logic [TRACKERS-1:0] wr_idle;
  logic [TRACKERS-1:0] rd_idle_after;
  logic [TRACKERS-1:0] wr_idle_after;

  assign rd_idle = ~live[TRACKERS-1:0];
  assign wr_idle = ~live[Entries-1:TRACKERS];
  assign rd_idle_after = rd_idle & ~rd_alloc_onehot;
  assign wr_idle_after = wr_idle & ~wr_alloc_onehot;
  assign rd_free_kept = TRACKERS'(lowest(Entries'(rd_idle)));
  assign wr_free_kept = TRACKERS'(lowest(Entries'(wr_idle)));
  assign rd_free_taken = TRACKERS'(lowest(Entries'(rd_idle_after)));
  assign wr_free_taken = TRACKERS'(lowest(Entries'(wr_idle_after)));
  assign rd_free_kept_idx = TrackW'(onehot_index(Entries'(rd_free_kept)));
  assign wr_free_kept_idx = TrackW'(onehot_index(Entries'(wr_free_kept)));
  assign rd_free_taken_idx = TrackW'(onehot_index(Entries'(rd_free_taken)));
  assign wr_free_taken_idx = TrackW'(onehot_index(Entries'(wr_free_taken)));
  assign rd_free_onehot = rd_take ? rd_free_taken : rd_free_kept;
  assign wr_free_onehot = wr_take ? wr_free_taken : wr_free_kept;
  assign rd_free_idx = rd_take ? rd_free_taken_idx : rd_free_kept_idx;
  assign wr_free_idx = wr_take ? wr_free_taken_idx : wr_free_kept_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_alloc_idx    <= '0;
      wr_alloc_idx    <= '0;
      rd_alloc_onehot <= TRACKERS'(1);
      wr_alloc_onehot <= TRACKERS'(1);
      rd_free_count   <= CountW'(TRACKERS);
      wr_free_count   <= CountW'(TRACKERS);
    end else begin
      rd_alloc_idx    <= rd_free_idx;
      wr_alloc_idx    <= wr_free_idx;
      rd_alloc_onehot <= rd_free_onehot;
      wr_alloc_onehot <= wr_free_onehot;
      rd_free_count   <= rd_free_count + CountW'(rd_done) - CountW'(rd_take);
      wr_free_count   <= wr_free_count + CountW'(wr_done) - CountW'(wr_take);
    end
  end

  // picks
  // Reads go in any order. A write waits for the write of its line ahead of it to be picked, so
  // the writes of a line leave in the order of take.
  logic [TrackW-1:0] rd_last;
  logic [TrackW-1:0] wr_last;
  logic [TRACKERS-1:0] rd_above;
  logic [TRACKERS-1:0] wr_above;

  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      rd_ready[i] = live[i] && go[i] && !sent[i];
      wr_ready[i] = live[TRACKERS+i] && go[TRACKERS+i] && !sent[TRACKERS+i] &&
          !behind[TRACKERS+i];
      rd_above[i] = TrackW'(i) > rd_last;
      wr_above[i] = TrackW'(i) > wr_last;
    end
  end

  // Lowest ready entry above the last pick, else the lowest. Both are encoded before the choice,
  // so the choice selects an index and not the whole vector.
  logic [TRACKERS-1:0] rd_first_above;
  logic [TRACKERS-1:0] rd_first_any;
  logic [TRACKERS-1:0] wr_first_above;
  logic [TRACKERS-1:0] wr_first_any;
  logic rd_any_above;
  logic wr_any_above;

  assign rd_first_above = TRACKERS'(lowest(Entries'(rd_ready & rd_above)));
  assign rd_first_any = TRACKERS'(lowest(Entries'(rd_ready)));
  assign wr_first_above = TRACKERS'(lowest(Entries'(wr_ready & wr_above)));
  assign wr_first_any = TRACKERS'(lowest(Entries'(wr_ready)));
  assign rd_any_above = |(rd_ready & rd_above);
  assign wr_any_above = |(wr_ready & wr_above);

  assign rd_pick_onehot = rd_any_above ? rd_first_above : rd_first_any;
  assign wr_pick_onehot = wr_any_above ? wr_first_above : wr_first_any;
  assign rd_pick = rd_room && (|rd_ready);
  assign wr_pick = wr_room && (|wr_ready);
  assign rd_pick_idx = rd_any_above ? TrackW'(onehot_index(Entries'(rd_first_above))) :
      TrackW'(onehot_index(Entries'(rd_first_any)));
  assign wr_pick_idx = wr_any_above ? TrackW'(onehot_index(Entries'(wr_first_above))) :
      TrackW'(onehot_index(Entries'(wr_first_any)));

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

endmodule
