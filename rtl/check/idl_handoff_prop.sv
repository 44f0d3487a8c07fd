module idl_handoff_prop
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = MAX_SLICES,
    parameter int unsigned NUM_HOLD = MAX_HOLD_QUEUES,
    parameter int unsigned INFLIGHT_W = 11,
    parameter int unsigned BOUND_W = 6,
    parameter int unsigned BOUND_INC_W = 4,
    parameter int unsigned FLIP_WAIT = 8,
    localparam int unsigned CountW = INFLIGHT_W + 2,
    localparam int unsigned WaitW = $clog2(FLIP_WAIT + 2)
) (
    input logic    clk,
    input logic    rst_n,
    input bucket_t watch,

    // requests taken from the ports
    input logic    [NUM_PORTS-1:0] port_take,
    input bucket_t [NUM_PORTS-1:0] port_bucket,

    // hold queue inputs and outputs
    input logic    [NUM_HOLD-1:0] hold_push,
    input bucket_t [NUM_HOLD-1:0] hold_push_bucket,
    input logic    [NUM_HOLD-1:0] hold_pop,
    input bucket_t [NUM_HOLD-1:0] hold_pop_bucket,

    // slice inputs, with the path each request took
    input logic    [NUM_SLICES-1:0] slice_take,
    input bucket_t [NUM_SLICES-1:0] slice_bucket,
    input logic    [NUM_SLICES-1:0] slice_from_hold,

    // retirement reports
    input logic    [NUM_SLICES-1:0] retire_valid,
    input retire_t [NUM_SLICES-1:0] retire,

    // bucket table and counters
    input bucket_state_e [NUM_BUCKETS-1:0]               table_state,
    input slice_idx_t    [NUM_BUCKETS-1:0]               table_slice,
    input logic                                          flip_valid,
    input bucket_t                                       flip_bucket,
    input logic          [NUM_BUCKETS-1:0][INFLIGHT_W-1:0] inflight,
    input logic          [   NUM_HOLD-1:0]               queue_busy,
    input bucket_t       [   NUM_HOLD-1:0]               queue_bucket,
    input logic          [   NUM_HOLD-1:0][   BOUND_W-1:0] queue_bound,
    // bound requests reported in the last cycle, which the map has not added to its count yet
    input logic [NUM_HOLD-1:0][BOUND_INC_W-1:0] queue_bound_inc
);

  typedef logic signed [CountW-1:0] count_t;

  // events of the watched bucket in this cycle
  logic held;
  count_t taken_direct;
  count_t taken_held;
  count_t pushed;
  count_t popped;
  count_t arrived_direct;
  count_t arrived_held;
  count_t retired;
  count_t [NUM_SLICES-1:0] arrived_at;
  count_t [NUM_SLICES-1:0] retired_at;

  // A route is taken in the cycle after its lookup and follows the table as the lookup saw it.
  logic seen_held;

  assign held = (table_state[watch] == BKT_HELD);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_held <= 1'b0;
    end else begin
      seen_held <= held;
    end
  end

  always_comb begin
    taken_direct = '0;
    taken_held = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_take[p] && port_bucket[p] == watch) begin
        if (seen_held) begin
          taken_held = taken_held + 1'b1;
        end else begin
          taken_direct = taken_direct + 1'b1;
        end
      end
    end
  end

  always_comb begin
    pushed = '0;
    popped = '0;
    for (int h = 0; h < NUM_HOLD; h++) begin
      if (hold_push[h] && hold_push_bucket[h] == watch) begin
        pushed = pushed + 1'b1;
      end
      if (hold_pop[h] && hold_pop_bucket[h] == watch) begin
        popped = popped + 1'b1;
      end
    end
  end

  always_comb begin
    arrived_direct = '0;
    arrived_held = '0;
    retired = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      arrived_at[s] = '0;
      retired_at[s] = '0;
      if (slice_take[s] && slice_bucket[s] == watch) begin
        arrived_at[s] = count_t'(1);
        if (slice_from_hold[s]) begin
          arrived_held = arrived_held + 1'b1;
        end else begin
          arrived_direct = arrived_direct + 1'b1;
        end
      end
      if (retire_valid[s] && retire[s].bucket == watch) begin
        retired_at[s] = count_t'(retire[s].count);
      end
      retired = retired + retired_at[s];
    end
  end

  // reference counts
  // direct: routed to a slice at lookup, not yet at the slice
  // bound: saw HELD at lookup, not yet at the new slice
  // queued: inside a hold queue
  // departed: left a hold queue, not yet at the new slice
  // routed: the in-flight count as the counting rules define it
  count_t direct;
  count_t bound;
  count_t queued;
  count_t departed;
  count_t staged;
  count_t routed;
  count_t routed_d1;
  count_t routed_d2;
  count_t [NUM_SLICES-1:0] in_slice;
  logic flipped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct <= '0;
      bound <= '0;
      queued <= '0;
      departed <= '0;
      routed <= '0;
      routed_d1 <= '0;
      routed_d2 <= '0;
      in_slice <= '0;
      flipped <= 1'b0;
    end else begin
      direct <= direct + taken_direct - arrived_direct;
      bound <= bound + taken_held - arrived_held;
      queued <= queued + pushed - popped;
      departed <= departed + popped - arrived_held;
      routed <= routed + taken_direct + popped - retired;
      routed_d1 <= routed;
      routed_d2 <= routed_d1;
      for (int s = 0; s < NUM_SLICES; s++) begin
        in_slice[s] <= in_slice[s] + arrived_at[s] - retired_at[s];
      end
      if (flip_valid && flip_bucket == watch) begin
        flipped <= 1'b1;
      end else if (!held) begin
        flipped <= 1'b0;
      end
    end
  end

  // cycles HELD and not yet flipped with nothing of the bucket in flight
  logic flip_now;
  logic idle_held;
  logic [WaitW-1:0] idle_cycles;

  assign idle_held = held && !flipped && routed == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_cycles <= '0;
    end else if (!idle_held || flip_now) begin
      idle_cycles <= '0;
    end else if (idle_cycles < WaitW'(FLIP_WAIT)) begin
      idle_cycles <= idle_cycles + 1'b1;
    end
  end

  // derived conditions
  logic counts_negative;
  logic other_slice_busy;
  logic wrong_slice;
  logic bound_mismatch;
  logic owned;

  assign flip_now = flip_valid && flip_bucket == watch;

  // held requests still in the crossbar input stages
  assign staged = bound - queued - departed;

  always_comb begin
    counts_negative = direct[CountW-1] || bound[CountW-1] || queued[CountW-1] ||
        departed[CountW-1] || staged[CountW-1] || routed[CountW-1];
    other_slice_busy = 1'b0;
    wrong_slice = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (in_slice[s][CountW-1]) begin
        counts_negative = 1'b1;
      end
      if (arrived_at[s] != '0) begin
        if (table_slice[watch] != slice_idx_t'(s)) begin
          wrong_slice = 1'b1;
        end
        for (int o = 0; o < NUM_SLICES; o++) begin
          if (o != s && in_slice[o] != '0) begin
            other_slice_busy = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    owned = 1'b0;
    bound_mismatch = 1'b0;
    for (int h = 0; h < NUM_HOLD; h++) begin
      if (queue_busy[h] && queue_bucket[h] == watch) begin
        owned = 1'b1;
        if (count_t'(queue_bound[h]) + count_t'(queue_bound_inc[h]) != bound) begin
          bound_mismatch = 1'b1;
        end
      end
    end
  end

  // The formal build takes a clocked property of one expression, so each check is written out
  // twice. Both forms say the same thing.
`ifdef FORMAL
  flip_only_when_empty :
  assert property (@(posedge clk) !rst_n || !flip_now || routed == '0);

  flip_only_when_counter_zero :
  assert property (@(posedge clk) !rst_n || !flip_now || inflight[watch] == '0);

  flip_once_while_held :
  assert property (@(posedge clk) !rst_n || !flip_now || (held && !flipped));

  counter_exact :
  assert property (@(posedge clk) !rst_n || count_t'(inflight[watch]) == routed_d2);

  counts_never_negative :
  assert property (@(posedge clk) !rst_n || !counts_negative);

  bound_count_exact :
  assert property (@(posedge clk) !rst_n || !bound_mismatch);

  bound_only_while_held :
  assert property (@(posedge clk) !rst_n || owned || (bound == '0 && queued == '0));

  held_owns_queue :
  assert property (@(posedge clk) !rst_n || owned == held);

  one_slice_at_a_time :
  assert property (@(posedge clk) !rst_n || !other_slice_busy);

  arrives_at_mapped_slice :
  assert property (@(posedge clk) !rst_n || !wrong_slice);

  hold_leaves_after_flip :
  assert property (@(posedge clk) !rst_n || popped == '0 || (held && flipped));

  direct_before_flip :
  assert property (@(posedge clk) !rst_n || !flipped || direct == '0);

  flip_within_bound :
  assert property (@(posedge clk) !rst_n ||
      !(idle_held && idle_cycles == WaitW'(FLIP_WAIT - 1)) || flip_now);
`else
  flip_only_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) flip_now |-> routed == '0);

  flip_only_when_counter_zero :
  assert property (@(posedge clk) disable iff (!rst_n) flip_now |-> inflight[watch] == '0);

  flip_once_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) flip_now |-> held && !flipped);

  counter_exact :
  assert property (@(posedge clk) disable iff (!rst_n) count_t'(inflight[watch]) == routed_d2);

  counts_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n) !counts_negative);

  bound_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) owned |-> !bound_mismatch);

  bound_only_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) !owned |-> bound == '0 && queued == '0);

  held_owns_queue :
  assert property (@(posedge clk) disable iff (!rst_n) owned == held);

  one_slice_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) !other_slice_busy);

  arrives_at_mapped_slice :
  assert property (@(posedge clk) disable iff (!rst_n) !wrong_slice);

  hold_leaves_after_flip :
  assert property (@(posedge clk) disable iff (!rst_n) popped != '0 |-> held && flipped);

  direct_before_flip :
  assert property (@(posedge clk) disable iff (!rst_n) flipped |-> direct == '0);

  flip_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle_held && idle_cycles == WaitW'(FLIP_WAIT - 1) |-> flip_now);
`endif

endmodule
