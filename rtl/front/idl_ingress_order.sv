module idl_ingress_order
  import idl_pkg::*;
#(
    parameter int unsigned ENTRIES = 64,
    localparam int unsigned IdxW = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // allocation of a new transaction at the tail of its ID chain
    input  logic               alloc,
    input  axi_id_t            alloc_id,
    output logic               free_any,
    output logic    [IdxW-1:0] alloc_idx,

    // completion of a chain head
    input logic            retire,
    input logic [IdxW-1:0] retire_idx,

    output logic    [ENTRIES-1:0] head,
    output axi_id_t               entry_id[ENTRIES]
);

  logic [ENTRIES-1:0] live;
  logic [ENTRIES-1:0] tail;
  logic [ENTRIES-1:0] has_prev;
  logic [IdxW-1:0] prev_idx[ENTRIES];
  logic [IdxW-1:0] match_idx;
  logic [ENTRIES-1:0] match;
  logic pred_retiring;
  logic [ENTRIES-1:0] alloc_dec;
  logic [ENTRIES-1:0] retire_dec;
  logic [ENTRIES-1:0] successor_dec;

  // first free entry
  always_comb begin
    alloc_idx = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (!live[i]) begin
        alloc_idx = IdxW'(i);
      end
    end
  end

  assign free_any   = !(&live);
  assign alloc_dec  = alloc ? (ENTRIES'(1) << alloc_idx) : '0;
  assign retire_dec = retire ? (ENTRIES'(1) << retire_idx) : '0;

  // Each entry compares the retiring index with its own predecessor, so the retirement of a head
  // reaches its successor without a lookup by the retiring index.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      successor_dec[i] = retire && has_prev[i] && (prev_idx[i] == retire_idx);
    end
  end

  // Chain tail with the same ID. A tail retiring in this cycle is still matched, which keeps the
  // retirement off the match, and the new entry then starts as a head.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      match[i] = live[i] && tail[i] && (entry_id[i] == alloc_id);
    end
  end

  assign pred_retiring = |(match & retire_dec);

  // the match is one-hot, so its index is an OR of the set positions
  always_comb begin
    match_idx = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (match[i]) begin
        match_idx = match_idx | IdxW'(i);
      end
    end
  end

  // chain state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      head <= '0;
      tail <= '0;
      has_prev <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (alloc_dec[i]) begin
          live[i] <= 1'b1;
          tail[i] <= 1'b1;
          has_prev[i] <= (|match) && !pred_retiring;
          head[i] <= !(|match) || pred_retiring;
        end else begin
          if (retire_dec[i]) begin
            live[i] <= 1'b0;
            head[i] <= 1'b0;
            tail[i] <= 1'b0;
          end
          if (alloc && match[i]) begin
            tail[i] <= 1'b0;
          end
          if (successor_dec[i]) begin
            head[i] <= 1'b1;
            has_prev[i] <= 1'b0;
          end
        end
      end
    end
  end

  // chain payload
  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (alloc_dec[i]) begin
        entry_id[i] <= alloc_id;
      end
      if (alloc_dec[i]) begin
        prev_idx[i] <= match_idx;
      end
    end
  end

endmodule
