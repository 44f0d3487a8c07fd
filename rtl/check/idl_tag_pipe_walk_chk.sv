module idl_tag_pipe_walk_chk
  import idl_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input line_addr_t                      walk_base,
    input line_addr_t                      walk_limit,
    input logic         [ NUM_BUCKETS-1:0] walk_buckets,
    // the valid, merge and line fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_status_t [MSHR_ENTRIES-1:0] mshr_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [MSHR_ENTRIES-1:0] install_flag,
    input logic                            s4_walk
);

  // The walk filter of each miss entry is registered a cycle ahead, which is exact only while an
  // entry that can hold a slot back kept its line in the cycle before, and while the walk filter
  // did not change between the registering and stage 3.
  typedef struct packed {
    line_addr_t base;
    line_addr_t limit;
    logic [NUM_BUCKETS-1:0] buckets;
  } filter_t;

  line_addr_t [MSHR_ENTRIES-1:0] last_line;
  filter_t filter_now;
  filter_t filter_s3;
  filter_t filter_registered;
  logic line_moved;

  assign filter_now = '{base: walk_base, limit: walk_limit, buckets: walk_buckets};

  always_ff @(posedge clk) begin
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      last_line[i] <= mshr_status[i].line;
    end
    filter_s3 <= filter_now;
    filter_registered <= filter_s3;
  end

  always_comb begin
    line_moved = 1'b0;
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      if (mshr_status[i].valid && !mshr_status[i].read_merge_ok && install_flag[i] &&
          (mshr_status[i].line != last_line[i])) begin
        line_moved = 1'b1;
      end
    end
  end

  entry_line_settled :
  assert property (@(posedge clk) disable iff (!rst_n) !line_moved)
  else $error("tag pipe walk: a miss entry that holds slots back changed its line a cycle ago");

  // checked from the third cycle after reset, once both copies hold the filter
  logic [1:0] settle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle <= '0;
    end else if (settle != 2'd2) begin
      settle <= settle + 1'b1;
    end
  end

  filter_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s4_walk && (settle == 2'd2)) |-> (filter_s3 == filter_registered))
  else $error("tag pipe walk: the walk filter changed under a walk slot at stage 3");

endmodule

bind idl_tag_pipe_walk idl_tag_pipe_walk_chk u_tag_pipe_walk_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .walk_base   (walk_base),
    .walk_limit  (walk_limit),
    .walk_buckets(walk_buckets),
    .mshr_status (mshr_status),
    .install_flag(install_flag),
    .s4_walk     (s4_walk)
);
