module idl_slice_retire
  import idl_pkg::*;
#(
    parameter int unsigned SOURCES = 7,
    parameter int unsigned PENDING_W = 10,
    parameter int unsigned GROUPS = 16,
    localparam int unsigned GroupSize = NUM_BUCKETS / GROUPS
) (
    input logic clk,
    input logic rst_n,

    // retirements of this cycle, any number of them to one bucket
    input logic    [SOURCES-1:0]                     event_valid,
    input bucket_t [SOURCES-1:0]                     event_bucket,
    input logic    [SOURCES-1:0][RETIRE_COUNT_W-1:0] event_count,

    idl_retire_if.src out,

    // nothing counted and not yet reported
    output logic idle
);

  localparam int unsigned IncW = $clog2(SOURCES * ((1 << RETIRE_COUNT_W) - 1) + 1);
  localparam int unsigned MaxReport = (1 << RETIRE_COUNT_W) - 1;
  localparam int unsigned GroupW = $clog2(GROUPS);
  localparam int unsigned MemberW = $clog2(GroupSize);

  typedef logic [RETIRE_COUNT_W-1:0] report_count_t;

  // event register
  logic [SOURCES-1:0] event_valid_q;
  bucket_t [SOURCES-1:0] event_bucket_q;
  report_count_t [SOURCES-1:0] event_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid_q <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        event_valid_q[s] <= event_valid[s] && (event_count[s] != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    event_bucket_q <= event_bucket;
    event_count_q  <= event_count;
  end

  // pending count per bucket, with its share of the next report kept beside it
  logic [NUM_BUCKETS-1:0][PENDING_W-1:0] count;
  report_count_t [NUM_BUCKETS-1:0] share;
  logic [NUM_BUCKETS-1:0] nonzero;
  logic [NUM_BUCKETS-1:0][IncW-1:0] increment;
  logic pick_valid;
  bucket_t pick_bucket;

  for (genvar b = 0; b < NUM_BUCKETS; b++) begin : g_bucket
    logic [PENDING_W-1:0] next_count;
    logic taken;

    always_comb begin
      increment[b] = '0;
      for (int s = 0; s < SOURCES; s++) begin
        if (event_valid_q[s] && (event_bucket_q[s] == bucket_t'(b))) begin
          increment[b] += IncW'(event_count_q[s]);
        end
      end
    end

    assign taken = pick_valid && (pick_bucket == bucket_t'(b));
    assign next_count = count[b] + PENDING_W'(increment[b]) -
        (taken ? PENDING_W'(share[b]) : PENDING_W'(0));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count[b] <= '0;
        share[b] <= '0;
      end else begin
        count[b] <= next_count;
        share[b] <= (next_count > PENDING_W'(MaxReport)) ?
            report_count_t'(MaxReport) : report_count_t'(next_count);
      end
    end

    assign nonzero[b] = (share[b] != '0);
  end

  assign idle = (nonzero == '0) && (event_valid_q == '0);

  // two-level round-robin: a pointer over the groups, and one inside each group
  logic [GROUPS-1:0] group_request;
  logic [GROUPS-1:0] group_grant;
  logic [GroupW-1:0] group_idx;
  logic group_valid;
  logic [MemberW-1:0] member_idx[GROUPS];

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    // the one-hot grant is not needed beside the index
    /* verilator lint_off UNUSEDSIGNAL */
    logic [GroupSize-1:0] member_grant;
    logic member_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    assign group_request[g] = |nonzero[g*GroupSize+:GroupSize];

    idl_rr_arb #(
        .N(GroupSize)
    ) u_member_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (nonzero[g*GroupSize+:GroupSize]),
        .advance    (group_grant[g]),
        .grant      (member_grant),
        .grant_idx  (member_idx[g]),
        .grant_valid(member_valid)
    );
  end

  idl_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (group_request),
      .advance    (1'b1),
      .grant      (group_grant),
      .grant_idx  (group_idx),
      .grant_valid(group_valid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= group_valid;
    end
  end

  always_ff @(posedge clk) begin
    pick_bucket <= {group_idx, member_idx[group_idx]};
  end

  // report
  // A bucket picked twice in a row may have been emptied by the first report, in
  // which case the second one finds a share of zero and reports nothing.
  report_count_t report_count;

  assign report_count = share[pick_bucket];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid <= 1'b0;
    end else begin
      out.valid <= pick_valid && (report_count != '0);
    end
  end

  always_ff @(posedge clk) begin
    out.retire.bucket <= pick_bucket;
    out.retire.count  <= report_count;
  end

endmodule
