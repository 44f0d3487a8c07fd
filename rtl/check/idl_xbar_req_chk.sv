module idl_xbar_req_chk
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = MAX_SLICES,
    parameter int unsigned NUM_HOLD = MAX_HOLD_QUEUES,
    parameter int unsigned NUM_SOURCES = NUM_PORTS + NUM_HOLD,
    parameter int unsigned HOLD_IDX_W = 2,
    parameter int unsigned WRITE_DEPTH = 8,
    parameter int unsigned WRITE_IDX_W = 3
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic       [ NUM_PORTS-1:0]                  in_valid,
    input logic       [ NUM_PORTS-1:0]                  in_ready,
    input line_req_t                                    in_req       [ NUM_PORTS],
    input slice_idx_t [ NUM_PORTS-1:0]                  lookup_slice,
    input logic       [ NUM_PORTS-1:0]                  inc_valid,
    input logic       [ NUM_PORTS-1:0]                  lookup_held,
    input logic       [ NUM_PORTS-1:0][ HOLD_IDX_W-1:0] lookup_queue,
    input logic       [ NUM_PORTS-1:0]                  lookup_wait,
    input logic       [ NUM_PORTS-1:0]                  stage_wait,
    input logic       [ NUM_PORTS-1:0]                  look_valid,
    input logic       [ NUM_PORTS-1:0]                  look_fresh,
    input logic       [ NUM_PORTS-1:0]                  look_move,
    input line_req_t                                    look_req     [ NUM_PORTS],
    input slice_idx_t                                   look_slice   [ NUM_PORTS],
    input logic       [ NUM_PORTS-1:0]                  look_held,
    input logic       [ NUM_PORTS-1:0][ HOLD_IDX_W-1:0] look_queue,
    input logic       [ NUM_PORTS-1:0]                  look_wait,
    input logic       [ NUM_PORTS-1:0]                  answer_for_stage,
    input logic       [  NUM_HOLD-1:0]                  hold_pop,
    input logic       [ NUM_PORTS-1:0]                  bound_valid,
    input logic       [ NUM_PORTS-1:0][ HOLD_IDX_W-1:0] bound_queue,
    input logic       [  NUM_HOLD-1:0]                  hold_in_valid,
    input logic       [  NUM_HOLD-1:0]                  hold_in_ready,
    input logic       [  NUM_HOLD-1:0][  NUM_PORTS-1:0] hold_grant,
    input logic       [ NUM_PORTS-1:0]                  stage_held,
    input logic       [ NUM_PORTS-1:0][ HOLD_IDX_W-1:0] stage_queue,
    input logic       [ NUM_PORTS-1:0]                  stage_to_hold,
    input logic       [  NUM_HOLD-1:0]                  hold_valid,
    input logic       [  NUM_HOLD-1:0]                  hold_ready,
    input line_req_t                                    hold_data    [  NUM_HOLD],
    input logic       [  NUM_HOLD-1:0]                  hold_next_valid,
    input line_req_t                                    hold_next_req[  NUM_HOLD],
    input slice_idx_t [  NUM_HOLD-1:0]                  hold_slice,
    input logic       [NUM_SLICES-1:0]                  out_valid,
    input logic       [NUM_SLICES-1:0]                  out_ready,
    input line_req_t                                    out_req      [NUM_SLICES],
    input logic       [ NUM_PORTS-1:0][ NUM_SLICES-1:0] queue_empty,
    input logic       [ NUM_PORTS-1:0][ NUM_SLICES-1:0] queue_full,
    input logic       [ NUM_PORTS-1:0]                  stage_valid,
    input line_req_t                                    stage_req    [ NUM_PORTS],
    input slice_idx_t                                   stage_slice  [ NUM_PORTS],
    input logic       [ NUM_PORTS-1:0]                  stage_move,
    input logic       [NUM_SLICES-1:0]                  load,
    input logic       [NUM_SLICES-1:0][NUM_SOURCES-1:0] grant,
    input logic       [ NUM_PORTS-1:0][ NUM_SLICES-1:0] queue_push,
    input logic       [ NUM_PORTS-1:0][ NUM_SLICES-1:0] queue_pop,
    input logic       [ NUM_PORTS-1:0][ NUM_SLICES-1:0] head_carries,
    input logic       [ NUM_PORTS-1:0][WRITE_DEPTH-1:0] write_free,
    input logic       [ NUM_PORTS-1:0]                  write_take,
    input logic       [ NUM_PORTS-1:0][WRITE_IDX_W-1:0] write_alloc,
    input logic       [ NUM_PORTS-1:0][ NUM_SLICES-1:0] offer,
    input logic       [ NUM_PORTS-1:0]                  offer_valid,
    input logic       [ NUM_PORTS-1:0][WRITE_IDX_W-1:0] offer_idx
);

  localparam int unsigned SliceW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  // Ports and hold queues alternate while both request, so a source waits for at most one grant
  // of the other group before each grant of its own group.
  localparam int unsigned Window = 2 * NUM_PORTS;
  localparam int unsigned WaitW = $clog2(Window + 1);
  localparam int unsigned HeadWaitW = $clog2(Window * NUM_SLICES + 1);

  // failed assertions, read by the unit testbenches
  int unsigned failures = 0;

  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> (rst_n || (in_ready == '0 && hold_ready == '0)))
  else begin
    failures++;
    $error("no ready in reset");
  end

  // A request is counted once, when it gets its route: in the first cycle of its lookup stage,
  // or when a waiting route stage gets the answer to its own lookup.
  logic [NUM_PORTS-1:0] route;

  assign route = ((look_valid & look_fresh) | (stage_valid & stage_wait & answer_for_stage)) &
      ~lookup_wait;

  increment_per_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      inc_valid == (route & ~lookup_held) &&
      bound_valid == (route & lookup_held) &&
      bound_queue == lookup_queue)
  else begin
    failures++;
    $error("increment per accept");
  end

  // $past and $stable of a name declared in a generate block are sampled by Verilator once, from the
  // first scope, and every scope is compared with that value. The previous values of such names are
  // therefore kept in registers of their own scope, and compared as $stable compares.

  // port and hold-queue inputs
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    line_req_t  req;
    line_req_t  staged_req;
    slice_idx_t staged_slice;

    assign req = in_req[p];
    line_req_t  looked_req;
    slice_idx_t looked_slice;

    assign staged_req = stage_req[p];
    assign staged_slice = stage_slice[p];
    assign looked_req = look_req[p];
    assign looked_slice = look_slice[p];

    // previous cycle
    line_req_t  last_req;
    line_req_t  last_looked_req;
    slice_idx_t last_looked_slice;
    line_req_t  last_staged_req;
    slice_idx_t last_staged_slice;

    always_ff @(posedge clk) begin
      last_req <= req;
      last_looked_req <= looked_req;
      last_looked_slice <= looked_slice;
      last_staged_req <= staged_req;
      last_staged_slice <= staged_slice;
    end

    port_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid[p] && !in_ready[p] |=> in_valid[p] && req === last_req)
    else begin
      failures++;
      $error("port req stable");
    end

    // A port is refused only behind a staged request that waits for its flipped bucket, or with
    // both stages full behind a staged request whose own slice queue is full, or whose hold queue
    // is full or taken by another port this cycle, or behind a staged write while the port's write
    // storage is full.
    port_refused_behind_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid[p] && !in_ready[p] |-> stage_valid[p] && (stage_wait[p] || (look_valid[p] &&
        (stage_held[p] ? (!hold_in_ready[stage_queue[p]] || !hold_grant[stage_queue[p]][p]) :
                         (queue_full[p][staged_slice[SliceW-1:0]] ||
                          (staged_req.op != LREQ_READ && write_free[p] == '0))))))
    else begin
      failures++;
      $error("port refused behind full");
    end

    held_stage_moves_to_its_queue :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_to_hold[p] |-> stage_valid[p] && stage_held[p] &&
        hold_grant[stage_queue[p]][p] && hold_in_ready[stage_queue[p]])
    else begin
      failures++;
      $error("held stage moves to its queue");
    end

    // the lookup stage takes the request, and its first cycle the answer to its own lookup
    look_takes_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid[p] && in_ready[p] |=> look_valid[p] && look_fresh[p] && !answer_for_stage[p] &&
        looked_req == last_req)
    else begin
      failures++;
      $error("look takes request");
    end

    look_keeps_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
        look_valid[p] && !look_move[p] |=> look_valid[p] && !look_fresh[p] &&
        looked_slice === last_looked_slice && $stable(
        look_held[p]
    ) && $stable(
        look_wait[p]
    ) && (!look_held[p] || $stable(
        look_queue[p]
    )))
    else begin
      failures++;
      $error("look keeps answer");
    end

    held_stage_keeps_queue :
    assert property (@(posedge clk) disable iff (!rst_n)
        look_move[p] |=> stage_held[p] == $past(
        look_held[p]
    ) && (!stage_held[p] || stage_queue[p] == $past(
        look_queue[p]
    )))
    else begin
      failures++;
      $error("held stage keeps queue");
    end

    stage_takes_lookup :
    assert property (@(posedge clk) disable iff (!rst_n)
        look_move[p] |=> stage_valid[p] && staged_slice == last_looked_slice &&
        staged_req == last_looked_req)
    else begin
      failures++;
      $error("stage takes lookup");
    end

    wait_set_by_lookup :
    assert property (@(posedge clk) disable iff (!rst_n)
        look_move[p] |=> stage_wait[p] == $past(
        look_wait[p]
    ))
    else begin
      failures++;
      $error("wait set by lookup");
    end

    waiting_stage_takes_route :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_wait[p] && answer_for_stage[p] && !lookup_wait[p] |=> !stage_wait[p] &&
        staged_slice == $past(
        lookup_slice[p]
    ) && stage_held[p] == $past(
        lookup_held[p]
    ))
    else begin
      failures++;
      $error("waiting stage takes route");
    end

    waiting_stage_stays :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_wait[p] |-> stage_valid[p] && !stage_move[p] && !stage_held[p] && !in_ready[p])
    else begin
      failures++;
      $error("waiting stage stays");
    end

    wait_ends_with_flip :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_wait[p] && (lookup_wait[p] || !answer_for_stage[p]) |=> stage_wait[p])
    else begin
      failures++;
      $error("wait ends with flip");
    end

    stage_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid[p] && !stage_move[p] && !stage_wait[p] |=> stage_valid[p] &&
        staged_slice === last_staged_slice && staged_req === last_staged_req)
    else begin
      failures++;
      $error("stage holds");
    end

    stage_moves_to_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_move[p] |-> stage_valid[p] &&
        (stage_held[p] || !queue_full[p][staged_slice[SliceW-1:0]]))
    else begin
      failures++;
      $error("stage moves to room");
    end

    port_route_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        look_valid[p] |-> int'(looked_slice) < int'(NUM_SLICES))
    else begin
      failures++;
      $error("port route in range");
    end
  end

  // write storage: one entry per queued write, and one offered head per port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_write
    localparam int unsigned HeldW = $clog2(WRITE_DEPTH + 1);
    logic [HeldW-1:0] queued_writes;
    logic push_write;
    logic pop_write;

    assign push_write = (queue_push[p] != '0) && stage_req[p].op != LREQ_READ;
    assign pop_write  = (queue_pop[p] & head_carries[p]) != '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queued_writes <= '0;
      end else begin
        queued_writes <= queued_writes + HeldW'(push_write) - HeldW'(pop_write);
      end
    end

    write_entries_match_queue :
    assert property (@(posedge clk) disable iff (!rst_n) int'(WRITE_DEPTH) - $countones(
        write_free[p]
    ) == int'(queued_writes))
    else begin
      failures++;
      $error("write entries match queue");
    end

    write_alloc_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_take[p] |-> write_free[p][write_alloc[p]])
    else begin
      failures++;
      $error("write alloc free");
    end

    offer_one_write_head :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        offer[p]
    ) && (offer[p] & ~head_carries[p]) == '0 && offer_valid[p] == (offer[p] != '0) &&
        (!offer_valid[p] || !write_free[p][offer_idx[p]]))
    else begin
      failures++;
      $error("offer one write head");
    end

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
      write_granted_when_offered :
      assert property (@(posedge clk) disable iff (!rst_n)
          grant[s][p] && head_carries[p][s] |-> offer[p][s])
      else begin
        failures++;
        $error("write granted when offered");
      end
    end
  end

  for (genvar h = 0; h < NUM_HOLD; h++) begin : g_hold
    line_req_t req;
    line_req_t last_req;

    assign req = hold_data[h];

    always_ff @(posedge clk) begin
      last_req <= req;
    end

    hold_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        hold_valid[h] && !hold_ready[h] |=> hold_valid[h] && req === last_req)
    else begin
      failures++;
      $error("hold req stable");
    end

    hold_route_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        hold_valid[h] |-> int'(hold_slice[h]) < int'(NUM_SLICES))
    else begin
      failures++;
      $error("hold route in range");
    end

    // A head is popped exactly in the cycle after its grant. In the cycle of its pop the queue
    // offers the entry behind it, and that entry is the head that the next pop takes.
    logic granted;
    logic last_granted;
    logic hold_offered;
    line_req_t offer_req;
    line_req_t granted_req;

    always_comb begin
      granted = 1'b0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (load[s] && grant[s][NUM_PORTS+h]) begin
          granted = 1'b1;
        end
      end
    end

    assign hold_offered = hold_pop[h] ? hold_next_valid[h] : hold_valid[h];
    assign offer_req = hold_pop[h] ? hold_next_req[h] : hold_data[h];

    always_ff @(posedge clk) begin
      last_granted <= granted;
      if (granted) begin
        granted_req <= offer_req;
      end
    end

    hold_pop_after_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        hold_pop[h] == last_granted && (!hold_pop[h] || hold_valid[h]) && (!granted || hold_offered))
    else begin
      failures++;
      $error("hold pop after grant");
    end

    hold_pop_granted_entry :
    assert property (@(posedge clk) disable iff (!rst_n) hold_pop[h] |-> hold_data[h] == granted_req)
    else begin
      failures++;
      $error("hold pop granted entry");
    end

    next_behind_head :
    assert property (@(posedge clk) disable iff (!rst_n) hold_next_valid[h] |-> hold_valid[h])
    else begin
      failures++;
      $error("next behind head");
    end
  end

  // hold queue inputs: one port at a time, and only a port whose request is for that queue
  for (genvar h = 0; h < NUM_HOLD; h++) begin : g_hold_in
    logic [NUM_PORTS-1:0] request;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_request
      assign request[p] = stage_valid[p] && stage_held[p] && stage_queue[p] == HOLD_IDX_W'(h);
    end

    hold_grant_to_requester :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        hold_grant[h]
    ) && (hold_grant[h] & ~request) == '0 && hold_in_valid[h] == (request != '0))
    else begin
      failures++;
      $error("hold grant to requester");
    end
  end

  // slice outputs and grant fairness
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    logic [NUM_SOURCES-1:0] request;
    line_req_t req;
    line_req_t last_req;

    assign req = out_req[s];

    always_ff @(posedge clk) begin
      last_req <= req;
    end

    // a head with data requests only while its port offers it
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_request
      assign request[p] = !queue_empty[p][s] && (!head_carries[p][s] || offer[p][s]);
    end

    for (genvar h = 0; h < NUM_HOLD; h++) begin : g_hold_request
      assign request[NUM_PORTS+h] = (hold_pop[h] ? hold_next_valid[h] : hold_valid[h]) &&
          (hold_slice[h] == slice_idx_t'(s));
    end

    slice_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[s] && !out_ready[s] |=> out_valid[s] && req === last_req)
    else begin
      failures++;
      $error("slice req stable");
    end

    grant_one_hot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant[s]))
    else begin
      failures++;
      $error("grant one hot");
    end

    grant_to_requester :
    assert property (@(posedge clk) disable iff (!rst_n) (grant[s] & ~request) == '0)
    else begin
      failures++;
      $error("grant to requester");
    end

    // a waiting source sees at most one grant to each other source before its own
    for (genvar i = 0; i < NUM_SOURCES; i++) begin : g_wait
      logic [WaitW-1:0] passed;

      always_ff @(posedge clk) begin
        if (!rst_n || !request[i]) begin
          passed <= '0;
        end else if (load[s] && grant[s][i]) begin
          passed <= '0;
        end else if (load[s] && grant[s] != '0) begin
          passed <= passed + 1'b1;
        end
      end

      grant_fair :
      assert property (@(posedge clk) disable iff (!rst_n) int'(passed) < int'(Window))
      else begin
        failures++;
        $error("grant fair");
      end
    end

    // A queued head with data requests only while its port offers it, and the offer may serve
    // the port's other slices first, each within its own fairness window. So a head waits at
    // most that many grants of its slice to other sources, whatever the slice's stall pattern.
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_head
      logic [HeadWaitW-1:0] passed;

      always_ff @(posedge clk) begin
        if (!rst_n || queue_empty[p][s]) begin
          passed <= '0;
        end else if (load[s] && grant[s][p]) begin
          passed <= '0;
        end else if (load[s] && grant[s] != '0) begin
          passed <= passed + 1'b1;
        end
      end

      head_served :
      assert property (@(posedge clk) disable iff (!rst_n)
          int'(passed) < int'(Window * NUM_SLICES))
      else begin
        failures++;
        $error("head served");
      end
    end
  end

endmodule

bind idl_xbar_req idl_xbar_req_chk #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_HOLD(NUM_HOLD),
    .HOLD_IDX_W(HoldIdxW),
    .WRITE_DEPTH(WRITE_DEPTH),
    .WRITE_IDX_W(WriteIdxW)
) u_xbar_req_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in_valid),
    .in_ready        (in_ready),
    .in_req          (in_req),
    .lookup_slice    (lookup_slice),
    .inc_valid       (inc_valid),
    .lookup_held     (lookup_held),
    .lookup_queue    (lookup_queue),
    .lookup_wait     (lookup_wait),
    .stage_wait      (stage_wait),
    .look_valid      (look_valid),
    .look_fresh      (look_fresh),
    .look_move       (look_move),
    .look_req        (look_req),
    .look_slice      (look_slice),
    .look_held       (look_held),
    .look_queue      (look_queue),
    .look_wait       (look_wait),
    .answer_for_stage(answer_for_stage),
    .hold_pop        (hold_pop),
    .bound_valid     (bound_valid),
    .bound_queue     (bound_queue),
    .hold_in_valid   (hold_in_valid),
    .hold_in_ready   (hold_in_ready),
    .hold_grant      (hold_grant),
    .stage_held      (stage_held),
    .stage_queue     (stage_queue),
    .stage_to_hold   (stage_to_hold),
    .hold_valid      (hold_valid),
    .hold_ready      (hold_ready),
    .hold_data       (hold_data),
    .hold_next_valid (hold_next_valid),
    .hold_next_req   (hold_next_req),
    .hold_slice      (hold_slice),
    .out_valid       (out_valid),
    .out_ready       (out_ready),
    .out_req         (out_req),
    .queue_empty     (queue_empty),
    .queue_full      (queue_full),
    .stage_valid     (stage_valid),
    .stage_req       (stage_req),
    .stage_slice     (stage_slice),
    .stage_move      (stage_move),
    .load            (load),
    .grant           (grant),
    .queue_push      (queue_push),
    .queue_pop       (queue_pop),
    .head_carries    (head_carries),
    .write_free      (write_free),
    .write_take      (write_take),
    .write_alloc     (write_alloc),
    .offer           (offer),
    .offer_valid     (offer_valid),
    .offer_idx       (offer_idx)
);
