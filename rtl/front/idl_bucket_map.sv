module idl_bucket_map
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = MAX_SLICES,
    parameter int unsigned INFLIGHT_W = 11,
    localparam int unsigned NumInc = NUM_PORTS + MAX_HOLD_QUEUES
) (
    input logic clk,
    input logic rst_n,

    // route lookup, one per upstream port
    input  bucket_t    [NUM_PORTS-1:0] lookup_bucket,
    output slice_idx_t [NUM_PORTS-1:0] lookup_slice,

    // table update from the reconfiguration controller
    input logic          table_write,
    input bucket_t       table_write_bucket,
    input slice_idx_t    table_write_slice,
    input bucket_state_e table_write_state,

    // in-flight increments: routed requests and hold-queue departures
    input logic    [      NUM_PORTS-1:0] port_inc_valid,
    input bucket_t [      NUM_PORTS-1:0] port_inc_bucket,
    input logic    [MAX_HOLD_QUEUES-1:0] hold_inc_valid,
    input bucket_t [MAX_HOLD_QUEUES-1:0] hold_inc_bucket,

    // in-flight decrements, one report per slice per cycle
    idl_retire_if.dst slice_retire[NUM_SLICES],

    output logic [NUM_BUCKETS-1:0]                 draining,
    output logic [NUM_BUCKETS-1:0]                 inflight_zero,
    output logic [NUM_BUCKETS-1:0][INFLIGHT_W-1:0] inflight
);

  localparam int unsigned IncDeltaW = $clog2(NumInc + 1);
  localparam int unsigned MaxRetireCount = (1 << RETIRE_COUNT_W) - 1;
  localparam int unsigned DecDeltaW = $clog2(NUM_SLICES * MaxRetireCount + 1);
  localparam int unsigned GroupSize = 4;
  localparam int unsigned IncGroups = (NumInc + GroupSize - 1) / GroupSize;
  localparam int unsigned DecGroups = (NUM_SLICES + GroupSize - 1) / GroupSize;

  // bucket table
  slice_idx_t table_slice[NUM_BUCKETS];
  bucket_state_e table_state[NUM_BUCKETS];

  for (genvar b = 0; b < NUM_BUCKETS; b++) begin : g_table
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        table_slice[b] <= SLICE_W'(b % NUM_SLICES);
        table_state[b] <= BKT_NORMAL;
      end else if (table_write && table_write_bucket == bucket_t'(b)) begin
        table_slice[b] <= table_write_slice;
        table_state[b] <= table_write_state;
      end
    end

    assign draining[b] = (table_state[b] == BKT_DRAINING);
  end

  // route lookup
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_lookup
    assign lookup_slice[p] = table_slice[lookup_bucket[p]];
  end

  // An increment or retirement presented in cycle t shows in inflight from cycle t + 3, so a flip
  // decision must wait three cycles after the last increment that its bucket can take.

  // stage 1: register every source
  logic [NumInc-1:0] inc_valid;
  bucket_t [NumInc-1:0] inc_bucket;
  logic [NUM_SLICES-1:0] dec_valid;
  retire_t [NUM_SLICES-1:0] dec_retire;
  logic [NumInc-1:0] inc_valid_q;
  bucket_t [NumInc-1:0] inc_bucket_q;
  logic [NUM_SLICES-1:0] dec_valid_q;
  retire_t [NUM_SLICES-1:0] dec_retire_q;

  assign inc_valid  = {hold_inc_valid, port_inc_valid};
  assign inc_bucket = {hold_inc_bucket, port_inc_bucket};

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_retire
    assign dec_valid[s]  = slice_retire[s].valid;
    assign dec_retire[s] = slice_retire[s].retire;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_valid_q <= '0;
      dec_valid_q <= '0;
    end else begin
      inc_valid_q <= inc_valid;
      dec_valid_q <= dec_valid;
    end
  end

  always_ff @(posedge clk) begin
    inc_bucket_q <= inc_bucket;
    dec_retire_q <= dec_retire;
  end

  // stage 2: per-bucket sum of increments and decrements
  logic [NumInc-1:0][NUM_BUCKETS-1:0] inc_hit;
  logic [NUM_SLICES-1:0][NUM_BUCKETS-1:0] dec_hit;
  logic [NUM_BUCKETS-1:0][IncDeltaW-1:0] inc_delta;
  logic [NUM_BUCKETS-1:0][DecDeltaW-1:0] dec_delta;
  logic [NUM_BUCKETS-1:0][IncDeltaW-1:0] inc_delta_q;
  logic [NUM_BUCKETS-1:0][DecDeltaW-1:0] dec_delta_q;

  for (genvar i = 0; i < NumInc; i++) begin : g_inc_decode
    assign inc_hit[i] = inc_valid_q[i] ? (NUM_BUCKETS'(1) << inc_bucket_q[i]) : '0;
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_dec_decode
    assign dec_hit[s] = dec_valid_q[s] ? (NUM_BUCKETS'(1) << dec_retire_q[s].bucket) : '0;
  end

  // sums are formed in groups of four to keep the adder chains short
  for (genvar b = 0; b < NUM_BUCKETS; b++) begin : g_delta
    logic [IncGroups-1:0][IncDeltaW-1:0] inc_group;
    logic [DecGroups-1:0][DecDeltaW-1:0] dec_group;

    always_comb begin
      inc_group = '0;
      for (int i = 0; i < NumInc; i++) begin
        inc_group[i/GroupSize] = inc_group[i/GroupSize] + IncDeltaW'(inc_hit[i][b]);
      end
      inc_delta[b] = '0;
      for (int g = 0; g < IncGroups; g++) begin
        inc_delta[b] = inc_delta[b] + inc_group[g];
      end
    end

    always_comb begin
      dec_group = '0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (dec_hit[s][b]) begin
          dec_group[s/GroupSize] = dec_group[s/GroupSize] + DecDeltaW'(dec_retire_q[s].count);
        end
      end
      dec_delta[b] = '0;
      for (int g = 0; g < DecGroups; g++) begin
        dec_delta[b] = dec_delta[b] + dec_group[g];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_delta_q <= '0;
      dec_delta_q <= '0;
    end else begin
      inc_delta_q <= inc_delta;
      dec_delta_q <= dec_delta;
    end
  end

  // stage 3: one add per counter
  logic [NUM_BUCKETS-1:0][INFLIGHT_W-1:0] count_next;

  for (genvar b = 0; b < NUM_BUCKETS; b++) begin : g_count
    assign count_next[b] = inflight[b] + INFLIGHT_W'(inc_delta_q[b]) - INFLIGHT_W'(dec_delta_q[b]);
    assign inflight_zero[b] = (inflight[b] == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight <= '0;
    end else begin
      inflight <= count_next;
    end
  end

endmodule
