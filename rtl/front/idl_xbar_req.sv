module idl_xbar_req
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = MAX_SLICES,
    parameter int unsigned QUEUE_DEPTH = 2,
    parameter int unsigned NUM_HOLD = MAX_HOLD_QUEUES,
    parameter int unsigned WRITE_DEPTH = 8,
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
    input  logic       [NUM_PORTS-1:0]               lookup_wait,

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
           idl_line_req_if.dst                hold_req       [NUM_HOLD],
    input  logic               [NUM_HOLD-1:0] hold_next_valid,
    input  line_req_t                         hold_next_req  [NUM_HOLD],
    input  slice_idx_t         [NUM_HOLD-1:0] hold_slice,
    output logic               [NUM_HOLD-1:0] hold_depart,
    output logic               [NUM_HOLD-1:0] hold_arrive,

    // one line request per slice
    idl_line_req_if.src slice_req[NUM_SLICES]
);

  localparam int unsigned ReqW = $bits(line_req_t);
  localparam int unsigned CountW = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned PortIdxW = $clog2(NUM_PORTS);
  localparam int unsigned SliceIdxW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam int unsigned WriteIdxW = (WRITE_DEPTH > 1) ? $clog2(WRITE_DEPTH) : 1;

  // A queued request keeps its header and, when it carries data, the index of its data in
  // the port's write storage. Reads carry none, so the queues hold no data bits.
  typedef struct packed {
    lreq_op_e op;
    line_addr_t line;
    port_idx_t port;
    rdb_slot_t slot;
    wr_txn_t txn;
    part_t part;
    bucket_t bucket;
    atomic_desc_t atomic;
  } req_head_t;

  typedef struct packed {
    line_mask_t mask;
    line_data_t data;
  } req_payload_t;

  typedef struct packed {
    req_head_t head;
    logic [WriteIdxW-1:0] write_idx;
  } queue_entry_t;

  localparam int unsigned HeadW = $bits(req_head_t);
  localparam int unsigned PayloadW = $bits(req_payload_t);
  localparam int unsigned EntryW = $bits(queue_entry_t);

  if (HeadW + PayloadW != ReqW) begin : g_field_check
    $error("req_head_t and req_payload_t must cover every field of line_req_t");
  end

  // the data and strobes stay behind
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic req_head_t head_of(input line_req_t req);
    head_of.op = req.op;
    head_of.line = req.line;
    head_of.port = req.port;
    head_of.slot = req.slot;
    head_of.txn = req.txn;
    head_of.part = req.part;
    head_of.bucket = req.bucket;
    head_of.atomic = req.atomic;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic line_req_t join_request(input req_head_t head, input req_payload_t payload);
    join_request.op = head.op;
    join_request.line = head.line;
    join_request.port = head.port;
    join_request.slot = head.slot;
    join_request.txn = head.txn;
    join_request.part = head.part;
    join_request.bucket = head.bucket;
    join_request.atomic = head.atomic;
    join_request.mask = payload.mask;
    join_request.data = payload.data;
  endfunction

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

  // lookup and route stages per port
  // A request is looked up in the cycle the ingress offers it, and the bucket map answers from a
  // register in the next cycle, while the request sits in the lookup stage. The request is counted
  // in that cycle and moves on to the route stage with its answer, so the ready back to the
  // ingress depends on the two stages and the queue counts only, never on the table lookup. A
  // request waits in the route stage while its own slice queue is full, and the port's later
  // requests to any slice wait behind it: a full slice holds back the port's traffic to other
  // slices by at most these two requests. A request of a held bucket waits there in the same way
  // for its hold queue. A request of a bucket that has flipped but is not yet NORMAL moves on
  // without a route and is looked up again from the route stage every cycle, with the port's
  // later requests behind it, until the bucket is NORMAL. It is counted when it gets its route.
  logic [NUM_PORTS-1:0] look_valid;
  logic [NUM_PORTS-1:0] look_fresh;
  logic [NUM_PORTS-1:0] look_move;
  line_req_t look_req[NUM_PORTS];
  slice_idx_t look_slice[NUM_PORTS];
  logic [NUM_PORTS-1:0] look_held;
  logic [NUM_PORTS-1:0][HoldIdxW-1:0] look_queue;
  logic [NUM_PORTS-1:0] look_wait;
  slice_idx_t saved_slice[NUM_PORTS];
  logic [NUM_PORTS-1:0] saved_held;
  logic [NUM_PORTS-1:0][HoldIdxW-1:0] saved_queue;
  logic [NUM_PORTS-1:0] saved_wait;
  logic [NUM_PORTS-1:0] answer_for_stage;
  logic [NUM_PORTS-1:0] stage_valid;
  line_req_t stage_req[NUM_PORTS];
  slice_idx_t stage_slice[NUM_PORTS];
  logic [NUM_PORTS-1:0] stage_held;
  logic [NUM_PORTS-1:0] stage_wait;
  logic [NUM_PORTS-1:0] stage_route;
  logic [NUM_PORTS-1:0] route_take;
  logic [NUM_PORTS-1:0][HoldIdxW-1:0] stage_queue;
  logic [NUM_PORTS-1:0] stage_move;
  logic [NUM_PORTS-1:0] stage_to_hold;
  logic [NUM_PORTS-1:0] stage_carries;

  // queue per (port, slice)
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] queue_push;
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] queue_pop;
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] queue_full;
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] queue_empty;
  queue_entry_t queue_head[NUM_PORTS][NUM_SLICES];
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] head_carries;

  // write storage per port
  // A queued write or atomic keeps its data and strobes here until its slice takes it. Each
  // port offers at most one such head per cycle, round-robin over the slices whose output
  // register loads in this cycle, so one read port per storage serves every slice. The offer
  // must follow the load itself: a slice that reads keep busy loads only in cycles that follow
  // a stall, and a write offered after unstalled cycles only would never reach it. The storage
  // is a RAM read at the grant, so the payload reaches the output register a cycle after the
  // header.
  logic [NUM_PORTS-1:0][WRITE_DEPTH-1:0] write_free;
  logic [NUM_PORTS-1:0] write_room;
  logic [NUM_PORTS-1:0][WriteIdxW-1:0] write_alloc;
  logic [NUM_PORTS-1:0] write_take;
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] offer;
  logic [NUM_PORTS-1:0] offer_valid;
  logic [NUM_PORTS-1:0] offer_done;
  logic [NUM_PORTS-1:0][WriteIdxW-1:0] offer_idx;
  req_payload_t write_rdata[NUM_PORTS];
  logic [NUM_SLICES-1:0] load;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [NUM_SLICES-1:0] dest;
    logic [NUM_SLICES-1:0] offer_request;
    logic [SliceIdxW-1:0] offer_grant_idx;
    queue_entry_t stage_entry;
    req_payload_t write_wdata;

    // A waiting route stage owns the port's lookup, and the port takes no request meanwhile, so
    // the answer in a lookup stage's first cycle is always its own.
    assign lookup_bucket[p] = stage_wait[p] ? stage_req[p].bucket : in_req[p].bucket;
    assign look_move[p] = look_valid[p] && (!stage_valid[p] || stage_move[p]);
    assign in_ready[p] = rst_n && !stage_wait[p] && (!look_valid[p] || look_move[p]);

    // the answer arrives in the first cycle and is kept for the cycles after it
    assign look_slice[p] = look_fresh[p] ? lookup_slice[p] : saved_slice[p];
    assign look_held[p] = look_fresh[p] ? lookup_held[p] : saved_held[p];
    assign look_queue[p] = look_fresh[p] ? lookup_queue[p] : saved_queue[p];
    assign look_wait[p] = look_fresh[p] ? lookup_wait[p] : saved_wait[p];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        look_valid[p] <= 1'b0;
        look_fresh[p] <= 1'b0;
        answer_for_stage[p] <= 1'b0;
      end else begin
        if (in_ready[p]) begin
          look_valid[p] <= in_valid[p];
        end else if (look_move[p]) begin
          look_valid[p] <= 1'b0;
        end
        look_fresh[p] <= in_valid[p] && in_ready[p];
        answer_for_stage[p] <= stage_wait[p];
      end
    end

    always_ff @(posedge clk) begin
      if (in_valid[p] && in_ready[p]) begin
        look_req[p] <= in_req[p];
      end
      if (look_fresh[p]) begin
        saved_slice[p] <= lookup_slice[p];
        saved_queue[p] <= lookup_queue[p];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        saved_held[p] <= 1'b0;
        saved_wait[p] <= 1'b0;
      end else if (look_fresh[p]) begin
        saved_held[p] <= lookup_held[p];
        saved_wait[p] <= lookup_wait[p];
      end
    end

    assign dest = stage_held[p] ? '0 : NUM_SLICES'(1) << stage_slice[p];
    assign stage_carries[p] = (stage_req[p].op != LREQ_READ);
    assign stage_move[p] = stage_valid[p] && !stage_wait[p] &&
        (stage_held[p] ? stage_to_hold[p] :
                         !(|(dest & queue_full[p])) && (!stage_carries[p] || write_room[p]));
    assign queue_push[p] = stage_move[p] ? dest : '0;

    // A route is taken in a lookup stage's first cycle, or by a waiting route stage once the
    // answer to its own lookup says NORMAL.
    assign stage_route[p] = stage_valid[p] && stage_wait[p] && answer_for_stage[p] && !lookup_wait[p];
    assign route_take[p] = (look_valid[p] && look_fresh[p] && !lookup_wait[p]) || stage_route[p];
    assign inc_valid[p] = route_take[p] && !lookup_held[p];
    assign inc_bucket[p] = stage_route[p] ? stage_req[p].bucket : look_req[p].bucket;
    assign bound_valid[p] = route_take[p] && lookup_held[p];
    assign bound_queue[p] = lookup_queue[p];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid[p] <= 1'b0;
        stage_wait[p]  <= 1'b0;
      end else if (!stage_valid[p] || stage_move[p]) begin
        stage_valid[p] <= look_valid[p];
        stage_wait[p]  <= look_valid[p] && look_wait[p];
      end else if (stage_route[p]) begin
        stage_wait[p] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (look_move[p]) begin
        stage_req[p]   <= look_req[p];
        stage_slice[p] <= look_slice[p];
        stage_held[p]  <= look_held[p];
        stage_queue[p] <= look_queue[p];
      end else if (stage_route[p]) begin
        stage_slice[p] <= lookup_slice[p];
        stage_held[p]  <= lookup_held[p];
        stage_queue[p] <= lookup_queue[p];
      end
    end

    // lowest free entry
    always_comb begin
      write_alloc[p] = '0;
      for (int e = WRITE_DEPTH - 1; e >= 0; e--) begin
        if (write_free[p][e]) begin
          write_alloc[p] = WriteIdxW'(e);
        end
      end
    end

    assign stage_entry   = '{head: head_of(stage_req[p]), write_idx: write_alloc[p]};
    assign write_room[p] = |write_free[p];
    assign write_take[p] = stage_move[p] && !stage_held[p] && stage_carries[p];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_free[p] <= '1;
      end else begin
        if (write_take[p]) begin
          write_free[p][write_alloc[p]] <= 1'b0;
        end
        if (offer_done[p]) begin
          write_free[p][offer_idx[p]] <= 1'b1;
        end
      end
    end

    assign write_wdata = '{mask: stage_req[p].mask, data: stage_req[p].data};

    // The crossbar has no power domain of its own, and an entry is read only after its write.
    idl_ram_1r1w #(
        .WIDTH(PayloadW),
        .DEPTH(WRITE_DEPTH)
    ) u_write_ram (
        .clk    (clk),
        .powered(1'b1),
        .ren    (offer_done[p]),
        .raddr  (offer_idx[p]),
        .rdata  (write_rdata[p]),
        .wen    (write_take[p]),
        .waddr  (write_alloc[p]),
        .wdata  (write_wdata)
    );

    // one data-carrying head offered per cycle
    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_offer_request
      assign offer_request[s] = head_carries[p][s] && load[s];
    end

    idl_rr_arb #(
        .N(NUM_SLICES)
    ) u_offer_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (offer_request),
        .advance    (offer_done[p]),
        .grant      (offer[p]),
        .grant_idx  (offer_grant_idx),
        .grant_valid(offer_valid[p])
    );

    assign offer_done[p] = |(offer[p] & queue_pop[p]);

    always_comb begin
      offer_idx[p] = '0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        offer_idx[p] |= {WriteIdxW{offer[p][s]}} & queue_head[p][s].write_idx;
      end
    end

    // the one-hot offer drives the index mux
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_offer_idx;
    assign unused_offer_idx = ^offer_grant_idx;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_queue
      logic [CountW-1:0] count;

      idl_fifo #(
          .WIDTH(EntryW),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (queue_push[p][s]),
          .push_data(stage_entry),
          .full     (queue_full[p][s]),
          .pop      (queue_pop[p][s]),
          .pop_data (queue_head[p][s]),
          .empty    (queue_empty[p][s]),
          .count    (count)
      );

      assign head_carries[p][s] = !queue_empty[p][s] && (queue_head[p][s].head.op != LREQ_READ);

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

  // hold-queue offers
  // A granted head is popped in the next cycle, and in that cycle the queue offers the entry
  // behind it, so a queue can be granted in every cycle.
  logic [NUM_HOLD-1:0] hold_taken;
  logic [NUM_HOLD-1:0] hold_pop;
  logic [NUM_HOLD-1:0] hold_offer_valid;
  line_req_t hold_offer[NUM_HOLD];

  for (genvar h = 0; h < NUM_HOLD; h++) begin : g_hold_offer
    assign hold_offer_valid[h] = hold_pop[h] ? hold_next_valid[h] : hold_valid[h];
    assign hold_offer[h] = hold_pop[h] ? hold_next_req[h] : hold_data[h];
  end

  // grant per slice into an output register
  // The ports are served round-robin among themselves and so are the hold queues, and the two
  // groups alternate while both request. A flipped bucket's new requests wait at their lookup
  // until its hold queue is empty, so the queue must not wait for its turn among eight busy
  // ports. A queue holds only requests that saw HELD before the flip, so its turns cost the ports
  // a bounded wait.
  logic [NUM_SLICES-1:0][NumSources-1:0] grant;
  logic [NUM_SLICES-1:0][NUM_HOLD-1:0] out_hold;
  logic [NUM_SLICES-1:0] hold_turn;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    logic [NumSources-1:0] request;
    logic [NUM_PORTS-1:0] port_grant;
    logic [PortIdxW-1:0] port_grant_idx;
    logic port_any;
    logic [NUM_HOLD-1:0] queue_grant;
    logic [HoldIdxW-1:0] queue_grant_idx;
    logic queue_any;
    logic pick_queue;
    logic grant_valid;
    logic [HeadW-1:0] selected_head;
    logic [PayloadW-1:0] selected_payload;
    logic [NUM_PORTS-1:0] ram_grant;
    logic [PayloadW-1:0] ram_payload;
    req_head_t out_head;
    logic [PayloadW-1:0] out_payload;
    logic [NUM_PORTS-1:0] out_ram_port;

    // a head with data waits for its port's offer
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_request
      assign request[p] = !queue_empty[p][s] && (!head_carries[p][s] || offer[p][s]);
      assign queue_pop[p][s] = load[s] && grant[s][p];
    end

    for (genvar h = 0; h < NUM_HOLD; h++) begin : g_hold_request
      assign request[NUM_PORTS+h] = rst_n && hold_offer_valid[h] &&
          (hold_slice[h] == slice_idx_t'(s));
    end

    assign load[s] = !out_valid[s] || out_ready[s];

    idl_rr_arb #(
        .N(NUM_PORTS)
    ) u_port_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request[NUM_PORTS-1:0]),
        .advance    (load[s] && !pick_queue),
        .grant      (port_grant),
        .grant_idx  (port_grant_idx),
        .grant_valid(port_any)
    );

    idl_rr_arb #(
        .N(NUM_HOLD)
    ) u_queue_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request[NUM_PORTS+:NUM_HOLD]),
        .advance    (load[s] && pick_queue),
        .grant      (queue_grant),
        .grant_idx  (queue_grant_idx),
        .grant_valid(queue_any)
    );

    assign pick_queue = queue_any && (hold_turn[s] || !port_any);
    assign grant[s] = pick_queue ? {queue_grant, NUM_PORTS'(0)} : {NUM_HOLD'(0), port_grant};
    assign grant_valid = port_any || queue_any;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hold_turn[s] <= 1'b0;
      end else if (load[s] && grant_valid) begin
        hold_turn[s] <= !pick_queue;
      end
    end

    // reads leave with zero data and strobes
    always_comb begin
      selected_head = '0;
      selected_payload = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        selected_head |= {HeadW{grant[s][p]}} & queue_head[p][s].head;
        ram_grant[p] = grant[s][p] && head_carries[p][s];
      end
      for (int h = 0; h < NUM_HOLD; h++) begin
        selected_head |= {HeadW{grant[s][NUM_PORTS+h]}} & head_of(hold_offer[h]);
        selected_payload |= {PayloadW{grant[s][NUM_PORTS+h] && hold_offer[h].op != LREQ_READ}} &
            PayloadW'({hold_offer[h].mask, hold_offer[h].data});
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_valid[s] <= 1'b0;
        out_hold[s]  <= '0;
      end else begin
        if (load[s]) begin
          out_valid[s] <= grant_valid;
          out_hold[s]  <= grant[s][NUM_PORTS+:NUM_HOLD];
        end
      end
    end

    // payload of a port's write
    // The payload of a granted port head is on its port's RAM output in the cycle after the grant.
    // The payload flops are zero then, and take the RAM word if the slice does not take it at once,
    // because the port's next read replaces that word.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_ram_port <= '0;
      end else begin
        out_ram_port <= (load[s] && grant_valid) ? ram_grant : '0;
      end
    end

    always_comb begin
      ram_payload = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        ram_payload |= {PayloadW{out_ram_port[p]}} & write_rdata[p];
      end
    end

    always_ff @(posedge clk) begin
      if (load[s] && grant_valid) begin
        out_head    <= selected_head;
        out_payload <= selected_payload;
      end else if (!load[s] && (out_ram_port != '0)) begin
        out_payload <= ram_payload;
      end
    end

    assign out_req[s] = join_request(out_head, out_payload | ram_payload);

    // the one-hot grants drive the mux
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_grant_idx;
    assign unused_grant_idx = ^{port_grant_idx, queue_grant_idx};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // hold-queue handshake, and arrival at the new slice
  // A hold queue's head is copied into the output register when it is granted and popped in the
  // next cycle, so the ready into the queue's storage comes from a register.
  for (genvar h = 0; h < NUM_HOLD; h++) begin : g_hold
    always_comb begin
      hold_taken[h]  = 1'b0;
      hold_arrive[h] = 1'b0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (load[s] && grant[s][NUM_PORTS+h]) begin
          hold_taken[h] = 1'b1;
        end
        if (out_valid[s] && out_ready[s] && out_hold[s][h]) begin
          hold_arrive[h] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hold_pop[h] <= 1'b0;
      end else begin
        hold_pop[h] <= hold_taken[h];
      end
    end

    assign hold_ready[h]  = hold_pop[h];
    assign hold_depart[h] = hold_valid[h] && hold_ready[h];
  end

endmodule
