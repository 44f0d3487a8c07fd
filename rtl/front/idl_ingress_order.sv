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
  logic [ENTRIES-1:0] has_next;
  logic [IdxW-1:0] next_idx[ENTRIES];
  logic [ENTRIES-1:0] match;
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

  assign free_any = !(&live);
  assign alloc_dec = alloc ? (ENTRIES'(1) << alloc_idx) : '0;
  assign retire_dec = retire ? (ENTRIES'(1) << retire_idx) : '0;
  assign successor_dec = (retire && has_next[retire_idx]) ? (ENTRIES'(1) << next_idx[retire_idx]) : '0;

  // chain tail with the same ID; an entry retiring in this cycle is no longer a predecessor
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      match[i] = live[i] && tail[i] && !retire_dec[i] && (entry_id[i] == alloc_id);
    end
  end

  // chain state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      head <= '0;
      tail <= '0;
      has_next <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (alloc_dec[i]) begin
          live[i] <= 1'b1;
          tail[i] <= 1'b1;
          has_next[i] <= 1'b0;
          head[i] <= !(|match);
        end else begin
          if (retire_dec[i]) begin
            live[i] <= 1'b0;
            head[i] <= 1'b0;
            tail[i] <= 1'b0;
          end
          if (alloc && match[i]) begin
            tail[i] <= 1'b0;
            has_next[i] <= 1'b1;
          end
          if (successor_dec[i]) begin
            head[i] <= 1'b1;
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
      if (alloc && match[i]) begin
        next_idx[i] <= alloc_idx;
      end
    end
  end

endmodule
