module idl_tag_pipe_replay
  import idl_pkg::*;
  import idl_tag_pipe_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned DELAY = 4,
    localparam int unsigned IdxW = REPLAY_IDX_W,
    localparam int unsigned CountW = $clog2(ENTRIES + 1),
    localparam int unsigned BatchSlots = 1 << MSHR_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // stage 3 search
    input  line_addr_t            search_line,
    input  logic                  search_from_table,
    input  logic       [IdxW-1:0] search_idx,
    output logic                  search_hit,

    // age of the entry in stage 5 against those in stages 3 and 4
    input  logic [IdxW-1:0] ahead_idx,
    input  logic [IdxW-1:0] s3_idx,
    input  logic [IdxW-1:0] s4_idx,
    output logic            s3_before_ahead,
    output logic            s4_before_ahead,

    // stage 4 outcome
    input  logic                 insert,
    input  line_req_t            insert_req,
    input  logic                 requeue,
    input  logic      [IdxW-1:0] requeue_idx,
    input  logic                 requeue_now,
    input  logic                 release_entry,
    input  logic      [IdxW-1:0] release_idx,
    output logic                 requeue_member,
    output mshr_idx_t            requeue_batch,

    // entries that replayed for want of a write-back buffer entry, and whether the one in
    // stage 4 is the oldest of them
    input  logic insert_wbb_wait,
    input  logic requeue_wbb_wait,
    output logic wbb_waiting,
    output logic s4_wbb_first,

    // batches: the entries of a line that wait when a fill leaves the line out, named by
    // the fill's miss entry, which takes them as further targets once it reopens
    input  logic                       batch_mark,
    input  mshr_idx_t                  batch_mark_idx,
    input  logic      [BatchSlots-1:0] batch_drop,
    input  logic      [BatchSlots-1:0] batch_ready,
    output logic      [BatchSlots-1:0] batch_open,

    // stage 1 issue
    output logic                   issue_valid,
    output line_req_t              issue_req,
    output logic      [  IdxW-1:0] issue_idx,
    input  logic                   issue_take,
    output logic      [CountW-1:0] count,
    output logic                   empty
);

  localparam int unsigned DelayW = $clog2(DELAY + 1);

  logic [ENTRIES-1:0] valid;
  logic [ENTRIES-1:0] pending;
  logic [ENTRIES-1:0] batch;
  mshr_idx_t batch_idx[ENTRIES];
  logic [ENTRIES-1:0] batch_held;
  logic [ENTRIES-1:0] wbb_wait;
  logic [ENTRIES-1:0] wbb_first;
  logic [DelayW-1:0] cooldown[ENTRIES];
  line_req_t entry_req[ENTRIES];

  // older[i][j]: entry i was inserted before entry j
  // same[i][j]: entries i and j hold the same line
  logic [ENTRIES-1:0] older[ENTRIES];
  logic [ENTRIES-1:0] same[ENTRIES];

  logic [ENTRIES-1:0] search_match;
  logic [ENTRIES-1:0] insert_match;
  logic [ENTRIES-1:0] eligible;
  logic [ENTRIES-1:0] oldest;
  logic [IdxW-1:0] free_idx;
  logic free_any;

  // line compares
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      search_match[i] = valid[i] && (entry_req[i].line == search_line);
      insert_match[i] = valid[i] && (entry_req[i].line == insert_req.line);
    end
  end

  assign s3_before_ahead = older[s3_idx][ahead_idx];
  assign s4_before_ahead = older[s4_idx][ahead_idx];

  assign requeue_member  = batch[requeue_idx];
  assign requeue_batch   = batch_idx[requeue_idx];

  // The last round of a miss entry counts as older than any request.
  always_comb begin
    for (int j = 0; j < ENTRIES; j++) begin
      wbb_first[j] = wbb_wait[j];
      for (int i = 0; i < ENTRIES; i++) begin
        if (wbb_wait[i] && ((batch[i] && !batch[j]) || ((batch[i] == batch[j]) && older[i][j]))) begin
          wbb_first[j] = 1'b0;
        end
      end
    end
  end

  assign wbb_waiting  = |wbb_wait;
  assign s4_wbb_first = wbb_first[s4_idx];

  // a batch member waits until its entry is open for it, so it is not refused by an entry
  // that is still answering
  always_comb begin
    batch_open = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      batch_held[i] = batch[i] && !batch_ready[batch_idx[i]];
      if (valid[i] && batch[i]) begin
        batch_open[batch_idx[i]] = 1'b1;
      end
    end
  end

  // An entry from the table is held back only by older entries of its line that still wait
  // here. One that was issued ahead of it is in the pipe, and stages 4 and 5 order the two.
  always_comb begin
    search_hit = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (search_match[i] && (!search_from_table || (older[i][search_idx] && pending[i]))) begin
        search_hit = 1'b1;
      end
    end
  end

  // an entry issues only when every older entry of its line has issued before it
  always_comb begin
    for (int j = 0; j < ENTRIES; j++) begin
      eligible[j] = valid[j] && pending[j] && (cooldown[j] == '0) && !batch_held[j];
      for (int i = 0; i < ENTRIES; i++) begin
        if (valid[i] && pending[i] && older[i][j] && same[i][j]) begin
          eligible[j] = 1'b0;
        end
      end
    end
    for (int j = 0; j < ENTRIES; j++) begin
      oldest[j] = eligible[j];
      for (int i = 0; i < ENTRIES; i++) begin
        if (eligible[i] && older[i][j]) begin
          oldest[j] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    issue_idx = '0;
    for (int j = ENTRIES - 1; j >= 0; j--) begin
      if (oldest[j]) begin
        issue_idx = IdxW'(j);
      end
    end
    issue_valid = |oldest;
    issue_req   = entry_req[issue_idx];
  end

  always_comb begin
    free_idx = '0;
    free_any = 1'b0;
    for (int j = ENTRIES - 1; j >= 0; j--) begin
      if (!valid[j]) begin
        free_idx = IdxW'(j);
        free_any = 1'b1;
      end
    end
  end

  always_comb begin
    count = '0;
    for (int j = 0; j < ENTRIES; j++) begin
      count += CountW'(valid[j]);
    end
  end

  assign empty = ~|valid;

  // entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid   <= '0;
      pending <= '0;
      for (int j = 0; j < ENTRIES; j++) begin
        cooldown[j] <= '0;
        older[j] <= '0;
        same[j] <= '0;
      end
    end else begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (cooldown[j] != '0) begin
          cooldown[j] <= cooldown[j] - 1'b1;
        end
      end

      if (issue_take && issue_valid) begin
        pending[issue_idx] <= 1'b0;
      end

      if (requeue) begin
        pending[requeue_idx]  <= 1'b1;
        cooldown[requeue_idx] <= requeue_now ? DelayW'(1) : DelayW'(DELAY);
      end

      if (release_entry) begin
        valid[release_idx]   <= 1'b0;
        pending[release_idx] <= 1'b0;
        for (int i = 0; i < ENTRIES; i++) begin
          older[i][release_idx] <= 1'b0;
          same[i][release_idx]  <= 1'b0;
        end
        older[release_idx] <= '0;
        same[release_idx]  <= '0;
      end

      if (insert && free_any) begin
        valid[free_idx] <= 1'b1;
        pending[free_idx] <= 1'b1;
        cooldown[free_idx] <= DelayW'(DELAY);
        for (int i = 0; i < ENTRIES; i++) begin
          older[i][free_idx] <= valid[i];
          same[i][free_idx]  <= insert_match[i];
        end
        older[free_idx] <= '0;
        same[free_idx]  <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert && free_any) begin
      entry_req[free_idx] <= insert_req;
    end
  end

  // write-back waits, kept from the entry's last replay
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wbb_wait <= '0;
    end else begin
      if (requeue) begin
        wbb_wait[requeue_idx] <= requeue_wbb_wait;
      end
      if (release_entry) begin
        wbb_wait[release_idx] <= 1'b0;
      end
      if (insert && free_any) begin
        wbb_wait[free_idx] <= insert_wbb_wait;
      end
    end
  end

  // batch membership, left when the entry passes stage 4 or its miss entry frees
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      batch <= '0;
    end else begin
      for (int j = 0; j < ENTRIES; j++) begin
        if ((release_entry && (release_idx == IdxW'(j))) || (insert && free_any && (free_idx == IdxW'(j))) ||
            (batch[j] && batch_drop[batch_idx[j]])) begin
          batch[j] <= 1'b0;
        end else if (batch_mark && insert_match[j]) begin
          batch[j] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < ENTRIES; j++) begin
      if (batch_mark && insert_match[j]) begin
        batch_idx[j] <= batch_mark_idx;
      end
    end
  end

endmodule
