module idl_mem_port_track
  import idl_pkg::*;
#(
    localparam int unsigned TrackW = $clog2(MEM_TRACKERS),
    localparam int unsigned CountW = $clog2(MEM_TRACKERS + 1)
) (
    input logic clk,
    input logic rst_n,

    // same-line probe of the candidate in the check stage
    input  line_addr_t              probe_line,
    output logic                    probe_match,
    output logic       [TrackW-1:0] probe_idx,

    // allocation
    input  logic                    alloc_valid,
    input  line_addr_t              alloc_line,
    input  slice_idx_t              alloc_slice,
    input  mshr_idx_t               alloc_mshr,
    output logic                    alloc_ready,
    output logic       [TrackW-1:0] alloc_idx,
    output logic       [CountW-1:0] free_count,

    // read data looks its entry up, then frees it one cycle later
    input  logic       [TrackW-1:0] r_look_idx,
    input  logic                    r_free,
    input  logic       [TrackW-1:0] r_idx,
    output line_addr_t              r_line,
    output slice_idx_t              r_slice,
    output mshr_idx_t               r_mshr,

    // write response frees its entry
    input  logic                    b_free,
    input  logic       [TrackW-1:0] b_idx,
    output line_addr_t              b_line,
    output slice_idx_t              b_slice
);

  line_addr_t entry_line[MEM_TRACKERS];
  slice_idx_t entry_slice[MEM_TRACKERS];
  mshr_idx_t entry_mshr[MEM_TRACKERS];
  logic [MEM_TRACKERS-1:0] live;

  logic [MEM_TRACKERS-1:0] freeing;
  logic [MEM_TRACKERS-1:0] line_match;
  logic bypass_match;

  // entries leaving this cycle
  always_comb begin
    freeing = '0;
    if (r_free) begin
      freeing[r_idx] = 1'b1;
    end
    if (b_free) begin
      freeing[b_idx] = 1'b1;
    end
  end

  // The entry for the next allocation is picked a cycle ahead, from the entries that stay live,
  // so the allocation writes through a registered index. An entry freed in this cycle can be
  // picked from the next cycle on.
  logic [MEM_TRACKERS-1:0] taken;
  logic [TrackW-1:0] pick_idx;
  logic pick_any;

  assign taken = live | ((alloc_valid ? (MEM_TRACKERS'(1) << alloc_idx) : '0));

  always_comb begin
    pick_idx = '0;
    for (int i = MEM_TRACKERS - 1; i >= 0; i--) begin
      if (!taken[i]) begin
        pick_idx = TrackW'(i);
      end
    end
  end

  assign pick_any = !(&taken);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ready <= 1'b1;
      alloc_idx   <= '0;
    end else begin
      alloc_ready <= pick_any;
      alloc_idx   <= pick_idx;
    end
  end

  // Live lines are unique, because a line is allocated only while no live
  // entry holds it, so the match vector is one-hot and encodes without priority.
  // An entry freed in this cycle no longer orders anything.
  always_comb begin
    for (int i = 0; i < MEM_TRACKERS; i++) begin
      line_match[i] = live[i] && !freeing[i] && (entry_line[i] == probe_line);
    end
  end

  assign bypass_match = alloc_valid && (alloc_line == probe_line);

  always_comb begin
    probe_idx = '0;
    for (int i = 0; i < MEM_TRACKERS; i++) begin
      if (line_match[i]) begin
        probe_idx = probe_idx | TrackW'(i);
      end
    end
    if (bypass_match) begin
      probe_idx = alloc_idx;
    end
  end

  assign probe_match = (|line_match) || bypass_match;

  // entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      free_count <= CountW'(MEM_TRACKERS);
    end else begin
      live <= (live & ~freeing) | (alloc_valid ? (MEM_TRACKERS'(1) << alloc_idx) : '0);
      free_count <= free_count + CountW'(r_free) + CountW'(b_free) - CountW'(alloc_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      entry_line[alloc_idx]  <= alloc_line;
      entry_slice[alloc_idx] <= alloc_slice;
      entry_mshr[alloc_idx]  <= alloc_mshr;
    end
  end

  // response lookups
  assign r_line  = entry_line[r_look_idx];
  assign r_slice = entry_slice[r_look_idx];
  assign r_mshr  = entry_mshr[r_look_idx];
  assign b_line  = entry_line[b_idx];
  assign b_slice = entry_slice[b_idx];

endmodule
