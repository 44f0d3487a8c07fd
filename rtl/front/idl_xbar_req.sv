module idl_xbar_req
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = MAX_SLICES,
    parameter int unsigned QUEUE_DEPTH = 2,
    parameter int unsigned NUM_HOLD = MAX_HOLD_QUEUES,
    localparam int unsigned NumSources = NUM_PORTS + NUM_HOLD,
    localparam int unsigned HoldIdxW = (NUM_HOLD > 1) ? $clog2(NUM_HOLD) : 1
) (
    input logic clk,
    input logic rst_n,

    // line requests from the ingress ports
    idl_line_req_if.dst port_req[NUM_PORTS],

    // route lookup in the bucket map
    output bucket_t    [NUM_PORTS-1:0]               lookup_bucket,
    input  slice_idx_t [NUM_PORTS-1:0]               lookup_slice,
    input  logic       [NUM_PORTS-1:0]               lookup_held,
    input  logic       [NUM_PORTS-1:0][HoldIdxW-1:0] lookup_queue,

    // in-flight increment per request accepted toward a slice
    output logic    [NUM_PORTS-1:0] inc_valid,
    output bucket_t [NUM_PORTS-1:0] inc_bucket,

    // hold-bound increment per request accepted toward a hold queue
    output logic [NUM_PORTS-1:0]               bound_valid,
    output logic [NUM_PORTS-1:0][HoldIdxW-1:0] bound_queue,

    // requests of held buckets into their hold queues
    idl_line_req_if.src hold_in[NUM_HOLD],

    // Hold queues leave toward one slice each, so they need no queue here and join the slice
    // arbiters directly after the ports.
           idl_line_req_if.dst                hold_req   [NUM_HOLD],
    input  slice_idx_t         [NUM_HOLD-1:0] hold_slice,
    output logic               [NUM_HOLD-1:0] hold_depart,
    output logic               [NUM_HOLD-1:0] hold_arrive,

    // one line request per slice
    idl_line_req_if.src slice_req[NUM_SLICES]
);

  localparam int unsigned ReqW = $bits(line_req_t);
  localparam int unsigned CountW = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned GrantIdxW = (NumSources > 1) ? $clog2(NumSources) : 1;
  localparam int unsigned PortIdxW = $clog2(NUM_PORTS);

  // flat copies of the interface arrays
  logic [NUM_PORTS-1:0] in_valid;
  logic [NUM_PORTS-1:0] in_ready;
  line_req_t in_req[NUM_PORTS];
  logic [NUM_HOLD-1:0] hold_valid;
  logic [NUM_HOLD-1:0] hold_ready;
  line_req_t hold_data[NUM_HOLD];
  logic [NUM_HOLD-1:0] hold_in_valid;
  logic [NUM_HOLD-1:0] hold_in_ready;
  line_req_t hold_in_req[NUM_HOLD];
  logic [NUM_SLICES-1:0] out_valid;
  logic [NUM_SLICES-1:0] out_ready;
  line_req_t out_req[NUM_SLICES];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_if
    assign in_valid[p] = port_req[p].valid;
    assign in_req[p] = port_req[p].req;
    assign port_req[p].ready = in_ready[p];
  end

  for (genvar h = 0; h < NUM_HOLD; h++) begin : g_hold_if
    assign hold_valid[h] = hold_req[h].valid;
    assign hold_data[h] = hold_req[h].req;
    assign hold_req[h].ready = hold_ready[h];
    assign hold_in[h].valid = hold_in_valid[h];
    assign hold_in[h].req = hold_in_req[h];
    assign hold_in_ready[h] = hold_in[h].ready;
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_if
    assign slice_req[s].valid = out_valid[s];
    assign slice_req[s].req = out_req[s];
    assign out_ready[s] = slice_req[s].ready;
  end

  // input stage per port
  // The request and its looked-up slice are registered here, so the ready back to the ingress
  // depends on this stage and the queue counts only, never on the table lookup. A request waits
  // in the stage while its own slice queue is full, and the port's later requests to any slice
  // wait behind it: a full slice holds back the port's traffic to other slices by at most this
  // one request. A request of a held bucket waits here in the same way for its hold queue.
  logic [NUM_PORTS-1:0] stage_valid;
  line_req_t stage_req[NUM_PORTS];
  slice_idx_t stage_slice[NUM_PORTS];
  logic [NUM_PORTS-1:0] stage_held;
  logic [NUM_PORTS-1:0][HoldIdxW-1:0] stage_queue;
  logic [NUM_PORTS-1:0] stage_move;
  logic [NUM_PORTS-1:0] stage_to_hold;

  // queue per (port, slice)
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] queue_push;
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] queue_pop;
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] queue_full;
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] queue_empty;
  logic [ReqW-1:0] queue_head[NUM_PORTS][NUM_SLICES];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [NUM_SLICES-1:0] dest;

    assign lookup_bucket[p] = in_req[p].bucket;
    assign dest = stage_held[p] ? '0 : NUM_SLICES'(1) << stage_slice[p];
    assign stage_move[p] = stage_valid[p] &&
        (stage_held[p] ? stage_to_hold[p] : !(|(dest & queue_full[p])));
    assign in_ready[p] = rst_n && (!stage_valid[p] || stage_move[p]);
    assign queue_push[p] = stage_move[p] ? dest : '0;
    assign inc_valid[p] = in_valid[p] && in_ready[p] && !lookup_held[p];
    assign inc_bucket[p] = in_req[p].bucket;
    assign bound_valid[p] = in_valid[p] && in_ready[p] && lookup_held[p];
    assign bound_queue[p] = lookup_queue[p];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid[p] <= 1'b0;
      end else if (in_ready[p]) begin
        stage_valid[p] <= in_valid[p];
      end
    end

    always_ff @(posedge clk) begin
      if (in_valid[p] && in_ready[p]) begin
        stage_req[p]   <= in_req[p];
        stage_slice[p] <= lookup_slice[p];
        stage_held[p]  <= lookup_held[p];
        stage_queue[p] <= lookup_queue[p];
      end
    end

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_queue
      logic [CountW-1:0] count;

      idl_fifo #(
          .WIDTH(ReqW),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (queue_push[p][s]),
          .push_data(stage_req[p]),
          .full     (queue_full[p][s]),
          .pop      (queue_pop[p][s]),
          .pop_data (queue_head[p][s]),
          .empty    (queue_empty[p][s]),
          .count    (count)
      );

      // occupancy is visible through full and empty
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_count;
      assign unused_count = ^count;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  end

  // round-robin grant per hold queue, straight from the input stages
  logic [NUM_HOLD-1:0][NUM_PORTS-1:0] hold_grant;

  for (genvar h = 0; h < NUM_HOLD; h++) begin : g_hold_in
    logic [NUM_PORTS-1:0] request;
    logic [PortIdxW-1:0] grant_idx;
    logic [ReqW-1:0] selected;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_request
      assign request[p] = stage_valid[p] && stage_held[p] && stage_queue[p] == HoldIdxW'(h);
    end

    idl_rr_arb #(
        .N(NUM_PORTS)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .advance    (hold_in_ready[h]),
        .grant      (hold_grant[h]),
        .grant_idx  (grant_idx),
        .grant_valid(hold_in_valid[h])
    );

    always_comb begin
      selected = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        selected |= {ReqW{hold_grant[h][p]}} & ReqW'(stage_req[p]);
      end
    end

    assign hold_in_req[h] = line_req_t'(selected);

    // the one-hot grant drives the mux
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_grant_idx;
    assign unused_grant_idx = ^grant_idx;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  always_comb begin
    stage_to_hold = '0;
    for (int h = 0; h < NUM_HOLD; h++) begin
      if (hold_in_ready[h]) begin
        stage_to_hold |= hold_grant[h];
      end
    end
  end

  // round-robin grant per slice into an output register
  logic [NUM_SLICES-1:0] load;
  logic [NUM_SLICES-1:0][NumSources-1:0] grant;
  logic [NUM_SLICES-1:0][NUM_HOLD-1:0] out_hold;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    logic [NumSources-1:0] request;
    logic [GrantIdxW-1:0] grant_idx;
    logic grant_valid;
    logic [ReqW-1:0] selected;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_request
      assign request[p] = !queue_empty[p][s];
      assign queue_pop[p][s] = load[s] && grant[s][p];
    end

    for (genvar h = 0; h < NUM_HOLD; h++) begin : g_hold_request
      assign request[NUM_PORTS+h] = rst_n && hold_valid[h] && (hold_slice[h] == slice_idx_t'(s));
    end

    assign load[s] = !out_valid[s] || out_ready[s];

    idl_rr_arb #(
        .N(NumSources)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .advance    (load[s]),
        .grant      (grant[s]),
        .grant_idx  (grant_idx),
        .grant_valid(grant_valid)
    );

    always_comb begin
      selected = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        selected |= {ReqW{grant[s][p]}} & queue_head[p][s];
      end
      for (int h = 0; h < NUM_HOLD; h++) begin
        selected |= {ReqW{grant[s][NUM_PORTS+h]}} & ReqW'(hold_data[h]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_valid[s] <= 1'b0;
        out_hold[s]  <= '0;
      end else if (load[s]) begin
        out_valid[s] <= grant_valid;
        out_hold[s]  <= grant[s][NUM_PORTS+:NUM_HOLD];
      end
    end

    always_ff @(posedge clk) begin
      if (load[s] && grant_valid) begin
        out_req[s] <= line_req_t'(selected);
      end
    end

    // the one-hot grant drives the mux
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_grant_idx;
    assign unused_grant_idx = ^grant_idx;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // hold-queue handshake, and arrival at the new slice
  for (genvar h = 0; h < NUM_HOLD; h++) begin : g_hold
    always_comb begin
      hold_ready[h]  = 1'b0;
      hold_arrive[h] = 1'b0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (load[s] && grant[s][NUM_PORTS+h]) begin
          hold_ready[h] = 1'b1;
        end
        if (out_valid[s] && out_ready[s] && out_hold[s][h]) begin
          hold_arrive[h] = 1'b1;
        end
      end
    end

    assign hold_depart[h] = hold_valid[h] && hold_ready[h];
  end

endmodule
