module idl_ingress_rdb
  import idl_pkg::*;
#(
    parameter int unsigned ATOMIC_QUEUE_DEPTH = 4,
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

    // single-beat replies of atomics
    input  logic    atomic_push,
    input  axi_id_t atomic_id,
    output logic    atomic_full,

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
    SRC_BYPASS
  } beat_src_e;

  localparam int unsigned HalfW = LINE_W / 2;

  // per transaction beat state
  logic [WrapOffsW-1:0] beat_offset[RD_TXNS];
  logic [AXI_SIZE_W-1:0] beat_size[RD_TXNS];
  logic [WrapOffsW-1:0] wrap_mask[RD_TXNS];
  logic [AXI_LEN_W-1:0] beats_left[RD_TXNS];
  logic [2:0] first_line_bits[RD_TXNS];
  logic [RD_TXNS-1:0] error_only;
  logic [RD_TXNS-1:0] keep_first;
  rdb_slot_t cur_slot[RD_TXNS];
  rdb_slot_t last_slot[RD_TXNS];
  rdb_slot_t first_slot[RD_TXNS];
  logic [RD_TXNS-1:0] cur_valid;
  logic [RD_TXNS-1:0] cur_filled;

  // per slot state
  logic [RDB_SLOTS-1:0] slot_free;
  logic [RDB_SLOTS-1:0] slot_filled;
  logic [RDB_SLOTS-1:0] slot_error;
  rdb_slot_t slot_next[RDB_SLOTS];

  logic [RD_TXNS-1:0] fill_hit;
  logic [RD_TXNS-1:0] beat_ready;
  // the arbiter index is used, the one-hot grant is not
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RD_TXNS-1:0] grant_vec;
  logic [$clog2(ATOMIC_QUEUE_DEPTH+1)-1:0] atomic_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RD_TXN_W-1:0] grant_idx;
  logic grant_any;

  logic out_take;
  logic atomic_empty;
  logic atomic_pop;
  axi_id_t atomic_head;
  logic beat_fire;

  // granted transaction
  logic [WrapOffsW-1:0] g_offset;
  logic [WrapOffsW-1:0] g_step;
  logic [WrapOffsW-1:0] g_aligned;
  logic [WrapOffsW-1:0] g_next;
  logic g_error;
  logic g_last;
  logic g_line_change;
  logic g_revisit;
  logic g_park;
  logic g_has_next;
  logic g_filled;
  rdb_slot_t g_slot;
  rdb_slot_t g_next_slot;
  logic g_next_filled;
  logic g_slot_error;
  logic slot_release;
  rdb_slot_t split_slot;
  rdb_slot_t split_last;
  logic split_cur_valid;

  line_data_t ram_rdata;

  logic r_valid_q;
  axi_id_t r_id_q;
  logic [AXI_RESP_W-1:0] r_resp_q;
  logic r_last_q;
  logic r_half_q;
  beat_src_e r_src_q;
  logic [HalfW-1:0] r_bypass_q;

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

  // readiness of each chain head
  always_comb begin
    for (int t = 0; t < RD_TXNS; t++) begin
      fill_hit[t] = fill_valid && cur_valid[t] && (cur_slot[t] == fill_slot);
      beat_ready[t] = txn_head[t] && (error_only[t] || (cur_valid[t] && (cur_filled[t] || fill_hit[t])));
    end
  end

  assign out_take   = !r_valid_q || rready;
  assign atomic_pop = out_take && !atomic_empty;
  assign beat_fire  = out_take && atomic_empty && grant_any;

  idl_rr_arb #(
      .N(RD_TXNS)
  ) u_beat_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (beat_ready),
      .advance    (beat_fire),
      .grant      (grant_vec),
      .grant_idx  (grant_idx),
      .grant_valid(grant_any)
  );

  // next beat address of the granted transaction
  always_comb begin
    g_offset = beat_offset[grant_idx];
    g_step = WrapOffsW'(1) << beat_size[grant_idx];
    g_aligned = g_offset & ~(g_step - 1'b1);
    g_next = (g_offset & ~wrap_mask[grant_idx]) | ((g_aligned + g_step) & wrap_mask[grant_idx]);
    g_error = error_only[grant_idx];
    g_last = (beats_left[grant_idx] == '0);
    g_line_change = (g_next[WrapOffsW-1:OFFSET_W] != g_offset[WrapOffsW-1:OFFSET_W]);
    g_slot = cur_slot[grant_idx];
    g_filled = cur_filled[grant_idx];
    g_slot_error = g_filled ? slot_error[g_slot] : fill_error;
    g_has_next = (g_slot != last_slot[grant_idx]);
    g_next_slot = slot_next[g_slot];
    g_next_filled = slot_filled[g_next_slot] || (fill_valid && (fill_slot == g_next_slot));
    // a wrap that starts inside a line comes back to that line for its last beats
    g_revisit = keep_first[grant_idx] && (g_next[WrapOffsW-1:OFFSET_W] == first_line_bits[grant_idx]);
    g_park = keep_first[grant_idx] && (g_slot == first_slot[grant_idx]);
  end

  assign slot_release = beat_fire && !g_error && (g_last || (g_line_change && !g_park));
  assign txn_retire = beat_fire && g_last;
  assign txn_retire_idx = grant_idx;

  assign split_last = last_slot[split_txn];
  assign split_cur_valid = cur_valid[split_txn];

  // transaction state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid  <= '0;
      cur_filled <= '0;
    end else begin
      for (int t = 0; t < RD_TXNS; t++) begin
        if (init_valid && (init_txn == RD_TXN_W'(t))) begin
          cur_valid[t]  <= 1'b0;
          cur_filled[t] <= 1'b0;
        end else begin
          if (fill_hit[t]) begin
            cur_filled[t] <= 1'b1;
          end
          if (beat_fire && (grant_idx == RD_TXN_W'(t)) && !g_error && !g_last && g_line_change) begin
            if (g_revisit) begin
              cur_filled[t] <= 1'b1;
            end else if (g_has_next) begin
              cur_filled[t] <= g_next_filled;
            end else if (split_alloc && (split_txn == RD_TXN_W'(t))) begin
              cur_filled[t] <= 1'b0;
            end else begin
              cur_valid[t] <= 1'b0;
            end
          end
          if (split_alloc && (split_txn == RD_TXN_W'(t)) && !cur_valid[t]) begin
            cur_valid[t]  <= 1'b1;
            cur_filled[t] <= 1'b0;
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
        if (beat_fire && (grant_idx == RD_TXN_W'(t))) begin
          beat_offset[t] <= g_next;
          beats_left[t]  <= beats_left[t] - 1'b1;
          if (!g_error && !g_last && g_line_change) begin
            if (g_revisit) begin
              cur_slot[t] <= first_slot[t];
            end else if (g_has_next) begin
              cur_slot[t] <= g_next_slot;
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
          end
        end
      end
    end
  end

  // slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_free   <= '1;
      slot_filled <= '0;
    end else begin
      for (int s = 0; s < RDB_SLOTS; s++) begin
        if (split_alloc && (split_slot == RDB_SLOT_W'(s))) begin
          slot_free[s]   <= 1'b0;
          slot_filled[s] <= 1'b0;
        end else if (slot_release && (g_slot == RDB_SLOT_W'(s))) begin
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
      .ren    (beat_fire && !g_error && g_filled),
      .raddr  (g_slot),
      .rdata  (ram_rdata),
      .wen    (fill_valid),
      .waddr  (fill_slot),
      .wdata  (fill_data)
  );

  // atomic replies
  idl_fifo #(
      .WIDTH($bits(axi_id_t)),
      .DEPTH(ATOMIC_QUEUE_DEPTH)
  ) u_atomic_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (atomic_push),
      .push_data(atomic_id),
      .full     (atomic_full),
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
      r_id_q   <= atomic_head;
      r_resp_q <= RESP_SLVERR;
      r_last_q <= 1'b1;
      r_half_q <= 1'b0;
      r_src_q  <= SRC_ZERO;
    end else if (beat_fire) begin
      r_id_q   <= txn_id[grant_idx];
      r_resp_q <= (g_error || g_slot_error) ? RESP_SLVERR : RESP_OKAY;
      r_last_q <= g_last;
      r_half_q <= g_offset[OFFSET_W-1];
      if (g_error) begin
        r_src_q <= SRC_ZERO;
      end else if (g_filled) begin
        r_src_q <= SRC_RAM;
      end else begin
        r_src_q <= SRC_BYPASS;
      end
      r_bypass_q <= g_offset[OFFSET_W-1] ? fill_data[LINE_W-1:HalfW] : fill_data[HalfW-1:0];
    end
  end

  assign rvalid = r_valid_q;
  assign rid = r_id_q;
  assign rresp = r_resp_q;
  assign rlast = r_last_q;

  always_comb begin
    unique case (r_src_q)
      SRC_RAM:    rdata = r_half_q ? ram_rdata[LINE_W-1:HalfW] : ram_rdata[HalfW-1:0];
      SRC_BYPASS: rdata = r_bypass_q;
      default:    rdata = '0;
    endcase
  end

endmodule
