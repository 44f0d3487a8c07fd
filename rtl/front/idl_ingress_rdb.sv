module idl_ingress_rdb
  import idl_pkg::*;
#(
    parameter int unsigned ATOMIC_QUEUE_DEPTH = 8,
    localparam int unsigned WrapOffsW = 9
) (
    input logic clk,
    input logic rst_n,

    // beat state of a newly accepted read
    input logic                  init_valid,
    input logic [  RD_TXN_W-1:0] init_txn,
    input logic [ WrapOffsW-1:0] init_offset,
    input logic [AXI_SIZE_W-1:0] init_size,
    input logic [ WrapOffsW-1:0] init_wrap_mask,
    input logic [ AXI_LEN_W-1:0] init_len,
    input logic                  init_error,
    input logic                  init_keep_first,

    // ID chains of the read transactions
    input  logic    [ RD_TXNS-1:0] txn_head,
    input  axi_id_t                txn_id        [RD_TXNS],
    output logic                   txn_retire,
    output logic    [RD_TXN_W-1:0] txn_retire_idx,

    // slot allocation by the split
    output logic                     slot_free_any,
    output rdb_slot_t                slot_alloc_idx,
    input  logic                     split_alloc,
    input  logic      [RD_TXN_W-1:0] split_txn,
    input  logic                     split_first,

    // line data from the response crossbar
    input logic       fill_valid,
    input rdb_slot_t  fill_slot,
    input logic       fill_error,
    input line_data_t fill_data,

    // single-beat replies of atomics: refused ones from the write gather, performed ones from
    // their slice answers, each with a place reserved at its data beat
    input  logic    atomic_reserve,
    input  logic    atomic_push,
    input  axi_id_t atomic_id,
    output logic    atomic_full,
    input  logic                         atomic_done,
    input  axi_id_t                      atomic_done_id,
    input  logic                         atomic_done_error,
    input  logic           [UP_DATA_W-1:0] atomic_done_data,

    // read data channel
    output logic                     rvalid,
    input  logic                     rready,
    output axi_id_t                  rid,
    output logic    [ UP_DATA_W-1:0] rdata,
    output logic    [AXI_RESP_W-1:0] rresp,
    output logic                     rlast
);

  typedef enum logic [1:0] {
    SRC_ZERO,
    SRC_RAM,
    SRC_BYPASS,
    SRC_ATOMIC
  } beat_src_e;

  localparam int unsigned HalfW = LINE_W / 2;
  localparam int unsigned LineBitsW = WrapOffsW - OFFSET_W;
  localparam int unsigned AtomicCountW = $clog2(ATOMIC_QUEUE_DEPTH + 1);

  typedef struct packed {
    axi_id_t id;
    logic error;
    logic [UP_DATA_W-1:0] data;
  } atomic_beat_t;

  // per transaction beat state
  logic [WrapOffsW-1:0] beat_offset[RD_TXNS];
  logic [AXI_SIZE_W-1:0] beat_size[RD_TXNS];
  logic [WrapOffsW-1:0] wrap_mask[RD_TXNS];
  logic [AXI_LEN_W-1:0] beats_left[RD_TXNS];
  logic [LineBitsW-1:0] first_line_bits[RD_TXNS];
  logic [RD_TXNS-1:0] error_only;
  logic [RD_TXNS-1:0] keep_first;
  rdb_slot_t last_slot[RD_TXNS];
  rdb_slot_t first_slot[RD_TXNS];
  logic [RD_TXNS-1:0] park_error;

  // Each transaction keeps its current line and the line after it, with their fill state, so a
  // beat that changes line needs no lookup in the slot lists. The line after the next one is
  // looked up in the cycle after the change, before the transaction can change line again.
  rdb_slot_t cur_slot[RD_TXNS];
  logic [RD_TXNS-1:0] cur_valid;
  logic [RD_TXNS-1:0] cur_filled;
  logic [RD_TXNS-1:0] cur_error;
  rdb_slot_t next_slot[RD_TXNS];
  logic [RD_TXNS-1:0] next_valid;
  logic [RD_TXNS-1:0] next_filled;
  logic [RD_TXNS-1:0] next_error;

  // next beat of every transaction, formed from its own state
  logic [WrapOffsW-1:0] t_next[RD_TXNS];
  logic [RD_TXNS-1:0] t_last;
  logic [RD_TXNS-1:0] t_line_change;
  logic [RD_TXNS-1:0] t_revisit;
  logic [RD_TXNS-1:0] t_park;
  logic [RD_TXNS-1:0] t_tail;
  logic [RD_TXNS-1:0] t_next_fill;
  logic [RD_TXNS-1:0] t_beat_error;

  // per slot state
  logic [RDB_SLOTS-1:0] slot_free;
  logic [RDB_SLOTS-1:0] slot_filled;
  logic [RDB_SLOTS-1:0] slot_error;
  rdb_slot_t slot_next[RDB_SLOTS];

  logic [RD_TXNS-1:0] fill_hit;
  logic [RD_TXNS-1:0] beat_ready;
  logic [RD_TXNS-1:0] grant_vec;
  logic [RD_TXN_W-1:0] grant_idx;
  logic grant_any;

  // heads ready from their own state, and the head whose line arrives this cycle
  logic [RD_TXNS-1:0] stored_ready;
  logic [RD_TXNS-1:0] stored_grant;
  logic [RD_TXN_W-1:0] stored_idx;
  logic stored_any;
  logic [RD_TXNS-1:0] bypass_ready;
  logic [RD_TXN_W-1:0] bypass_idx;
  logic bypass_any;
  logic stored_error;
  rdb_slot_t stored_slot;
  // the reservations bound the queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AtomicCountW-1:0] atomic_count;
  logic atomic_queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  logic out_take;
  logic atomic_empty;
  logic atomic_pop;
  atomic_beat_t atomic_head;
  atomic_beat_t atomic_in;
  logic atomic_in_valid;
  logic [AtomicCountW-1:0] atomic_reserved;
  logic beat_fire;
  logic [RD_TXNS-1:0] beat_at;

  // granted transaction
  logic g_error;
  logic g_last;
  logic g_filled;
  logic g_half;
  logic g_beat_error;
  logic g_release;
  rdb_slot_t g_slot;
  rdb_slot_t g_next_slot;
  logic g_change;
  logic g_follow;
  rdb_slot_t split_slot;
  rdb_slot_t split_last;
  logic split_cur_valid;

  // slot release, one cycle after its last beat
  logic release_q;
  rdb_slot_t release_slot_q;

  // lookup of the line after next
  logic refill_q;
  logic [RD_TXN_W-1:0] refill_txn_q;
  rdb_slot_t refill_slot_q;
  logic refill_link;
  rdb_slot_t refill_next;
  logic refill_filled;
  logic refill_error;

  line_data_t ram_rdata;

  logic r_valid_q;
  axi_id_t r_id_q;
  logic [AXI_RESP_W-1:0] r_resp_q;
  logic [UP_DATA_W-1:0] r_atomic_q;
  logic r_last_q;
  logic r_half_q;
  beat_src_e r_src_q;
  line_data_t r_bypass_q;

  // slot free list
  always_comb begin
    slot_alloc_idx = '0;
    for (int i = RDB_SLOTS - 1; i >= 0; i--) begin
      if (slot_free[i]) begin
        slot_alloc_idx = RDB_SLOT_W'(i);
      end
    end
  end

  assign slot_free_any = |slot_free;
  assign split_slot = slot_alloc_idx;

  // next beat of each transaction
  always_comb begin
    for (int t = 0; t < RD_TXNS; t++) begin
      logic [WrapOffsW-1:0] step;
      logic [WrapOffsW-1:0] aligned;
      step = WrapOffsW'(1) << beat_size[t];
      aligned = beat_offset[t] & ~(step - 1'b1);
      t_next[t] = (beat_offset[t] & ~wrap_mask[t]) | ((aligned + step) & wrap_mask[t]);
      t_last[t] = (beats_left[t] == '0);
      t_line_change[t] = (t_next[t][WrapOffsW-1:OFFSET_W] != beat_offset[t][WrapOffsW-1:OFFSET_W]);
      // a wrap that starts inside a line comes back to that line for its last beats
      t_revisit[t] = keep_first[t] && (t_next[t][WrapOffsW-1:OFFSET_W] == first_line_bits[t]);
      t_park[t] = keep_first[t] && (cur_slot[t] == first_slot[t]);
      t_tail[t] = (cur_slot[t] == last_slot[t]);
      t_next_fill[t] = fill_valid && next_valid[t] && (next_slot[t] == fill_slot);
      t_beat_error[t] = cur_filled[t] ? cur_error[t] : fill_error;
    end
  end

  // readiness of each chain head
  // Every line after the first holds at least two beats, so a transaction never changes line in
  // two beats running and the lookup after a change is always done in time.
  always_comb begin
    for (int t = 0; t < RD_TXNS; t++) begin
      fill_hit[t] = fill_valid && cur_valid[t] && (cur_slot[t] == fill_slot);
      stored_ready[t] = txn_head[t] && (error_only[t] || (cur_valid[t] && cur_filled[t]));
      bypass_ready[t] = txn_head[t] && fill_hit[t];
    end
  end

  assign beat_ready = stored_ready | bypass_ready;

  assign out_take   = !r_valid_q || rready;
  assign atomic_pop = out_take && !atomic_empty;
  assign beat_fire  = out_take && atomic_empty && grant_any;

  // The round-robin arbitration sees only heads that are ready from their own state, so the
  // crossbar register and the slot compare stay out of it. A head whose line arrives now goes
  // straight to the output when no other head is ready, and otherwise joins the arbitration in
  // the next cycle.
  idl_rr_arb #(
      .N(RD_TXNS)
  ) u_beat_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (stored_ready),
      .advance    (beat_fire),
      .grant      (stored_grant),
      .grant_idx  (stored_idx),
      .grant_valid(stored_any)
  );

  // a slot belongs to one transaction, so at most one head matches the arriving line
  always_comb begin
    bypass_idx = '0;
    for (int t = 0; t < RD_TXNS; t++) begin
      if (bypass_ready[t]) begin
        bypass_idx = bypass_idx | RD_TXN_W'(t);
      end
    end
  end

  assign bypass_any = |bypass_ready;
  assign grant_any  = stored_any || bypass_any;
  assign grant_vec  = stored_any ? stored_grant : bypass_ready;
  assign grant_idx  = stored_any ? stored_idx : bypass_idx;

  // buffer read of a stored head, which needs nothing of the arriving line
  always_comb begin
    stored_error = 1'b0;
    stored_slot  = '0;
    for (int t = 0; t < RD_TXNS; t++) begin
      if (stored_grant[t]) begin
        stored_error = stored_error | error_only[t];
        stored_slot  = stored_slot | cur_slot[t];
      end
    end
  end

  assign beat_at = beat_fire ? grant_vec : '0;

  // the granted transaction, selected by its one-hot grant
  always_comb begin
    g_error = 1'b0;
    g_last = 1'b0;
    g_filled = 1'b0;
    g_half = 1'b0;
    g_beat_error = 1'b0;
    g_release = 1'b0;
    g_change = 1'b0;
    g_follow = 1'b0;
    g_slot = '0;
    g_next_slot = '0;
    for (int t = 0; t < RD_TXNS; t++) begin
      if (grant_vec[t]) begin
        g_error = g_error | error_only[t];
        g_last = g_last | t_last[t];
        g_filled = g_filled | cur_filled[t];
        g_half = g_half | beat_offset[t][OFFSET_W-1];
        g_beat_error = g_beat_error | t_beat_error[t];
        g_release = g_release | (!error_only[t] && (t_last[t] || (t_line_change[t] && !t_park[t])));
        g_change = g_change | (!error_only[t] && !t_last[t] && t_line_change[t] && !t_revisit[t]);
        g_follow = g_follow | next_valid[t];
        g_slot = g_slot | cur_slot[t];
        g_next_slot = g_next_slot | next_slot[t];
      end
    end
  end

  assign txn_retire = beat_fire && g_last;
  assign txn_retire_idx = grant_idx;

  assign split_last = last_slot[split_txn];
  assign split_cur_valid = cur_valid[split_txn];

  // a line change onto the next line starts the lookup of the line after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_q <= 1'b0;
    end else begin
      refill_q <= beat_fire && g_change && g_follow;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire) begin
      refill_txn_q  <= grant_idx;
      refill_slot_q <= g_next_slot;
    end
  end

  assign refill_link = refill_q && (refill_slot_q != last_slot[refill_txn_q]);
  assign refill_next = slot_next[refill_slot_q];
  assign refill_filled = slot_filled[refill_next] || (fill_valid && (fill_slot == refill_next));
  assign refill_error = (fill_valid && (fill_slot == refill_next)) ? fill_error : slot_error[refill_next];

  // transaction state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid   <= '0;
      cur_filled  <= '0;
      next_valid  <= '0;
      next_filled <= '0;
    end else begin
      for (int t = 0; t < RD_TXNS; t++) begin
        if (init_valid && (init_txn == RD_TXN_W'(t))) begin
          cur_valid[t]   <= 1'b0;
          cur_filled[t]  <= 1'b0;
          next_valid[t]  <= 1'b0;
          next_filled[t] <= 1'b0;
        end else begin
          if (fill_hit[t]) begin
            cur_filled[t] <= 1'b1;
          end
          if (t_next_fill[t]) begin
            next_filled[t] <= 1'b1;
          end
          if (beat_at[t] && !error_only[t] && !t_last[t] && t_line_change[t]) begin
            if (t_revisit[t]) begin
              cur_filled[t] <= 1'b1;
            end else if (next_valid[t]) begin
              cur_filled[t] <= next_filled[t] || t_next_fill[t];
              next_valid[t] <= 1'b0;
            end else if (split_alloc && (split_txn == RD_TXN_W'(t))) begin
              cur_filled[t] <= 1'b0;
            end else begin
              cur_valid[t] <= 1'b0;
            end
          end else if (split_alloc && (split_txn == RD_TXN_W'(t))) begin
            if (!cur_valid[t]) begin
              cur_valid[t]  <= 1'b1;
              cur_filled[t] <= 1'b0;
            end else if (t_tail[t]) begin
              next_valid[t]  <= 1'b1;
              next_filled[t] <= 1'b0;
            end
          end
          if (refill_link && (refill_txn_q == RD_TXN_W'(t))) begin
            next_valid[t]  <= 1'b1;
            next_filled[t] <= refill_filled;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < RD_TXNS; t++) begin
      if (init_valid && (init_txn == RD_TXN_W'(t))) begin
        beat_offset[t] <= init_offset;
        beat_size[t] <= init_size;
        wrap_mask[t] <= init_wrap_mask;
        beats_left[t] <= init_len;
        error_only[t] <= init_error;
        keep_first[t] <= init_keep_first;
        first_line_bits[t] <= init_offset[WrapOffsW-1:OFFSET_W];
      end else begin
        if (fill_hit[t]) begin
          cur_error[t] <= fill_error;
        end
        if (t_next_fill[t]) begin
          next_error[t] <= fill_error;
        end
        if (beat_at[t]) begin
          beat_offset[t] <= t_next[t];
          beats_left[t]  <= beats_left[t] - 1'b1;
          if (!error_only[t] && !t_last[t] && t_line_change[t]) begin
            if (t_park[t]) begin
              park_error[t] <= t_beat_error[t];
            end
            if (t_revisit[t]) begin
              cur_slot[t]  <= first_slot[t];
              cur_error[t] <= park_error[t];
            end else if (next_valid[t]) begin
              cur_slot[t]  <= next_slot[t];
              cur_error[t] <= t_next_fill[t] ? fill_error : next_error[t];
            end else begin
              cur_slot[t] <= split_slot;
            end
          end
        end
        if (split_alloc && (split_txn == RD_TXN_W'(t))) begin
          last_slot[t] <= split_slot;
          if (split_first) begin
            first_slot[t] <= split_slot;
          end
          if (!cur_valid[t]) begin
            cur_slot[t] <= split_slot;
          end else if (t_tail[t] && !(beat_at[t] && t_line_change[t])) begin
            next_slot[t] <= split_slot;
          end
        end
        if (refill_link && (refill_txn_q == RD_TXN_W'(t))) begin
          next_slot[t]  <= refill_next;
          next_error[t] <= refill_error;
        end
      end
    end
  end

  // slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= beat_fire && g_release;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire) begin
      release_slot_q <= g_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_free   <= '1;
      slot_filled <= '0;
    end else begin
      for (int s = 0; s < RDB_SLOTS; s++) begin
        if (split_alloc && (split_slot == RDB_SLOT_W'(s))) begin
          slot_free[s]   <= 1'b0;
          slot_filled[s] <= 1'b0;
        end else if (release_q && (release_slot_q == RDB_SLOT_W'(s))) begin
          slot_free[s]   <= 1'b1;
          slot_filled[s] <= 1'b0;
        end else if (fill_valid && (fill_slot == RDB_SLOT_W'(s))) begin
          slot_filled[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      slot_error[fill_slot] <= fill_error;
    end
    if (split_alloc && split_cur_valid) begin
      slot_next[split_last] <= split_slot;
    end
  end

  // line storage
  idl_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(RDB_SLOTS)
  ) u_lines (
      .clk    (clk),
      .powered(1'b1),
      .ren    (out_take && atomic_empty && stored_any && !stored_error),
      .raddr  (stored_slot),
      .rdata  (ram_rdata),
      .wen    (fill_valid),
      .waddr  (fill_slot),
      .wdata  (fill_data)
  );

  // atomic replies
  // A slice answer cannot wait, so a refused atomic's beat is held off in the cycle of one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      atomic_reserved <= '0;
    end else begin
      atomic_reserved <= atomic_reserved + AtomicCountW'(atomic_reserve) - AtomicCountW'(atomic_pop);
    end
  end

  assign atomic_full = (atomic_reserved == AtomicCountW'(ATOMIC_QUEUE_DEPTH)) || atomic_done;
  assign atomic_in_valid = atomic_push || atomic_done;

  always_comb begin
    if (atomic_done) begin
      atomic_in.id = atomic_done_id;
      atomic_in.error = atomic_done_error;
      atomic_in.data = atomic_done_error ? '0 : atomic_done_data;
    end else begin
      atomic_in.id = atomic_id;
      atomic_in.error = 1'b1;
      atomic_in.data = '0;
    end
  end

  idl_fifo #(
      .WIDTH($bits(atomic_beat_t)),
      .DEPTH(ATOMIC_QUEUE_DEPTH)
  ) u_atomic_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (atomic_in_valid),
      .push_data(atomic_in),
      .full     (atomic_queue_full),
      .pop      (atomic_pop),
      .pop_data (atomic_head),
      .empty    (atomic_empty),
      .count    (atomic_count)
  );

  // read data output stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (out_take) begin
      r_valid_q <= atomic_pop || beat_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (atomic_pop) begin
      r_id_q   <= atomic_head.id;
      r_resp_q <= atomic_head.error ? RESP_SLVERR : RESP_OKAY;
      r_last_q <= 1'b1;
      r_half_q <= 1'b0;
      r_src_q  <= SRC_ATOMIC;
    end else if (beat_fire) begin
      r_id_q   <= txn_id[grant_idx];
      r_resp_q <= (g_error || g_beat_error) ? RESP_SLVERR : RESP_OKAY;
      r_last_q <= g_last;
      r_half_q <= g_half;
      if (g_error) begin
        r_src_q <= SRC_ZERO;
      end else if (g_filled) begin
        r_src_q <= SRC_RAM;
      end else begin
        r_src_q <= SRC_BYPASS;
      end
    end
  end

  // The bypass copy takes every line that arrives while the output stage moves, so its load does
  // not wait for the beat arbitration. A beat served from it always fires in the cycle of its line.
  always_ff @(posedge clk) begin
    if (fill_valid && out_take) begin
      r_bypass_q <= fill_data;
    end
    if (atomic_pop) begin
      r_atomic_q <= atomic_head.data;
    end
  end

  assign rvalid = r_valid_q;
  assign rid = r_id_q;
  assign rresp = r_resp_q;
  assign rlast = r_last_q;

  always_comb begin
    unique case (r_src_q)
      SRC_RAM:    rdata = r_half_q ? ram_rdata[LINE_W-1:HalfW] : ram_rdata[HalfW-1:0];
      SRC_BYPASS: rdata = r_half_q ? r_bypass_q[LINE_W-1:HalfW] : r_bypass_q[HalfW-1:0];
      SRC_ATOMIC: rdata = r_atomic_q;
      default:    rdata = '0;
    endcase
  end

endmodule
