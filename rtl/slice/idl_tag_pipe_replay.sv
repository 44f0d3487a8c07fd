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
    // A new request at stage 4 is offered to the table whether or not it replays: its request is
    // written to the RAM word of the free entry, which the entry takes only on insert. The RAM
    // write thus waits for no stage 4 decision.
    input  logic                 insert_offer,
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
    // a request that may not allocate and replays on the miss entry of its line while the entry
    // takes no target joins that entry's batch
    input  logic                       batch_join,
    input  mshr_idx_t                  batch_join_idx,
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
  line_addr_t entry_line[ENTRIES];

  // older[i][j]: entry i was inserted before entry j
  // same[i][j]: entries i and j hold the same line
  logic [ENTRIES-1:0] older[ENTRIES];
  logic [ENTRIES-1:0] same[ENTRIES];

  logic [ENTRIES-1:0] search_match;
  logic [ENTRIES-1:0] insert_match;
  logic [ENTRIES-1:0] eligible;
  logic [IdxW-1:0] free_idx;
  logic free_any;

  // line compares
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      search_match[i] = valid[i] && (entry_line[i] == search_line);
      insert_match[i] = valid[i] && (entry_line[i] == insert_req.line);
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
  end

  // issue choice, one cycle ahead
  // The requests wait in a RAM, so the entry to issue is chosen a cycle early and its request read
  // then. The choice is made twice from the present state, once as if the entry issuing now stays
  // and once as if it leaves, and the pipe's take picks between the two at the end. An entry whose
  // cooldown ends next cycle counts as ready. The chosen entry issues only if it is still eligible
  // when its request is out of the RAM, so events of the cycle in between cost a cycle at most.
  logic [ENTRIES-1:0] ready_soon;
  logic [ENTRIES-1:0] blocked_stay;
  logic [ENTRIES-1:0] blocked_leave;
  logic [ENTRIES-1:0] choice_stay;
  logic [ENTRIES-1:0] choice_leave;
  logic [ENTRIES-1:0] leaving;
  logic [IdxW-1:0] stay_idx;
  logic [IdxW-1:0] leave_idx;
  logic next_valid;
  logic [IdxW-1:0] next_idx;
  logic issue_valid_q;
  logic [IdxW-1:0] issue_idx_q;

  assign leaving = issue_valid ? (ENTRIES'(1) << issue_idx) : '0;

  always_comb begin
    for (int j = 0; j < ENTRIES; j++) begin
      ready_soon[j] = valid[j] && pending[j] && (cooldown[j] <= DelayW'(1)) && !batch_held[j];
      blocked_stay[j] = 1'b0;
      blocked_leave[j] = 1'b0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (valid[i] && pending[i] && older[i][j] && same[i][j]) begin
          blocked_stay[j] = 1'b1;
          if (!leaving[i]) begin
            blocked_leave[j] = 1'b1;
          end
        end
      end
    end
    for (int j = 0; j < ENTRIES; j++) begin
      choice_stay[j]  = ready_soon[j] && !blocked_stay[j];
      choice_leave[j] = ready_soon[j] && !blocked_leave[j] && !leaving[j];
    end
  end

  // the oldest of each choice
  logic [ENTRIES-1:0] first_stay;
  logic [ENTRIES-1:0] first_leave;

  always_comb begin
    for (int j = 0; j < ENTRIES; j++) begin
      first_stay[j]  = choice_stay[j];
      first_leave[j] = choice_leave[j];
      for (int i = 0; i < ENTRIES; i++) begin
        if (choice_stay[i] && older[i][j]) begin
          first_stay[j] = 1'b0;
        end
        if (choice_leave[i] && older[i][j]) begin
          first_leave[j] = 1'b0;
        end
      end
    end
    stay_idx  = '0;
    leave_idx = '0;
    for (int j = ENTRIES - 1; j >= 0; j--) begin
      if (first_stay[j]) begin
        stay_idx = IdxW'(j);
      end
      if (first_leave[j]) begin
        leave_idx = IdxW'(j);
      end
    end
  end

  assign next_valid = (issue_take && issue_valid) ? (choice_leave != '0) : (choice_stay != '0);
  assign next_idx = (issue_take && issue_valid) ? leave_idx : stay_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      issue_idx_q   <= '0;
    end else begin
      issue_valid_q <= next_valid;
      issue_idx_q   <= next_idx;
    end
  end

  // request RAM; the line stays in flops for the searches
  // The table is held in reset while the slice is down, so its reset stands for the RAM's power.
  line_req_t ram_req;

  idl_ram_1r1w #(
      .WIDTH($bits(line_req_t)),
      .DEPTH(ENTRIES)
  ) u_req_ram (
      .clk    (clk),
      .powered(rst_n),
      .ren    (next_valid),
      .raddr  (next_idx),
      .rdata  (ram_req),
      .wen    (insert_offer && free_any),
      .waddr  (free_idx),
      .wdata  (insert_req)
  );

  assign issue_valid = issue_valid_q && eligible[issue_idx_q];
  assign issue_idx = issue_idx_q;

  always_comb begin
    issue_req = ram_req;
    issue_req.line = entry_line[issue_idx_q];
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
      entry_line[free_idx] <= insert_req.line;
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
  // The stage 4 match was taken from the miss entries a cycle earlier, so a join names an entry
  // that may have freed since. It is refused then, because that entry may never free again to
  // let its member go.
  logic [BatchSlots-1:0] drop_last;
  logic join_ok;
  logic [ENTRIES-1:0] join_sel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_last <= '0;
    end else begin
      drop_last <= batch_drop;
    end
  end

  assign join_ok = batch_join && !batch_drop[batch_join_idx] && !drop_last[batch_join_idx];

  always_comb begin
    join_sel = '0;
    if (insert && free_any) begin
      join_sel[free_idx] = join_ok;
    end
    if (requeue) begin
      join_sel[requeue_idx] = join_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      batch <= '0;
    end else begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (join_sel[j]) begin
          batch[j] <= 1'b1;
        end else if ((release_entry && (release_idx == IdxW'(j))) ||
                     (insert && free_any && (free_idx == IdxW'(j))) ||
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
      if (join_sel[j]) begin
        batch_idx[j] <= batch_join_idx;
      end else if (batch_mark && insert_match[j]) begin
        batch_idx[j] <= batch_mark_idx;
      end
    end
  end

endmodule
