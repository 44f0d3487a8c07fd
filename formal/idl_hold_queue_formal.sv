module idl_hold_queue_formal
  import idl_pkg::*;
(
    input logic       clk,
    input logic       push_valid,
    input bucket_t    push_bucket,
    input port_idx_t  push_port,
    input wr_txn_t    push_txn,
    input logic       pop_ready,
    input logic       flipped,
    input logic       pick
);

  // reset in the first cycle only
  logic rst_n;
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  assign rst_n = !first;

  idl_line_req_if push ();
  idl_line_req_if pop ();
  logic empty;
  logic next_valid;
  line_req_t next_req;
  line_req_t req;

  // only the fields the checker compares are driven
  always_comb begin
    req = '0;
    req.bucket = push_bucket;
    req.port = push_port;
    req.txn = push_txn;
  end

  assign push.valid = push_valid;
  assign push.req = req;
  assign pop.ready = pop_ready;

  idl_hold_queue u_hold_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .pop       (pop),
      .next_valid(next_valid),
      .next_req  (next_req),
      .flipped   (flipped),
      .empty     (empty)
  );

  idl_hold_queue_prop u_hold_queue_prop (
      .clk      (clk),
      .rst_n    (rst_n),
      .pick     (pick),
      .push_take(push.valid && push.ready),
      .push_req (push.req),
      .pop_valid(pop.valid),
      .pop_take (pop.valid && pop.ready),
      .pop_req  (pop.req),
      .flipped  (flipped),
      .empty    (empty)
  );

  // Lemmas for the induction: the queue's own count and pointers agree with the checker, and the
  // traced request sits in the head register, in the read port's output register or in the store
  // where the checker places it.
  localparam int unsigned PtrW = $clog2(HOLD_QUEUE_DEPTH);

  logic [PtrW-1:0] traced_slot;
  line_req_t head_req;
  line_req_t read_req;
  line_req_t slot_req;
  logic traced_in_head;
  logic traced_in_read;
  logic traced_placed;

  assign head_req = line_req_t'(u_hold_queue.head);
  assign read_req = line_req_t'(u_hold_queue.read_data);
  assign traced_in_head = u_hold_queue.head_valid && u_hold_queue_prop.ahead == '0;
  assign traced_in_read = u_hold_queue.read_valid &&
      32'(u_hold_queue_prop.ahead) == 32'(u_hold_queue.head_valid);
  assign traced_slot = u_hold_queue.read_ptr + PtrW'(u_hold_queue_prop.ahead) -
      PtrW'(u_hold_queue.head_valid) - PtrW'(u_hold_queue.read_valid);
  assign slot_req = line_req_t'(u_hold_queue.u_store.g_store.store[traced_slot]);

  always_comb begin
    if (traced_in_head) begin
      traced_placed = head_req.bucket == u_hold_queue_prop.traced.bucket &&
          head_req.port == u_hold_queue_prop.traced.port &&
          head_req.txn == u_hold_queue_prop.traced.txn;
    end else if (traced_in_read) begin
      traced_placed = read_req.bucket == u_hold_queue_prop.traced.bucket &&
          read_req.port == u_hold_queue_prop.traced.port &&
          read_req.txn == u_hold_queue_prop.traced.txn;
    end else begin
      traced_placed = u_hold_queue.u_store.g_store.fresh[traced_slot] &&
          slot_req.bucket == u_hold_queue_prop.traced.bucket &&
          slot_req.port == u_hold_queue_prop.traced.port &&
          slot_req.txn == u_hold_queue_prop.traced.txn;
    end
  end

  count_agrees :
  assert property (@(posedge clk) !rst_n ||
      32'(u_hold_queue.count) == 32'(u_hold_queue_prop.stored));

  count_in_range :
  assert property (@(posedge clk) !rst_n ||
      32'(u_hold_queue.stored) + 32'(u_hold_queue.head_valid) + 32'(u_hold_queue.read_valid) <=
      HOLD_QUEUE_DEPTH);

  pointers_agree :
  assert property (@(posedge clk) !rst_n ||
      PtrW'(u_hold_queue.write_ptr - u_hold_queue.read_ptr) == PtrW'(u_hold_queue.stored));

  traced_in_place :
  assert property (@(posedge clk) !rst_n || !u_hold_queue_prop.tracing || traced_placed);

  // the entry offered behind the head is the second oldest
  next_behind_head :
  assert property (@(posedge clk) !rst_n || !next_valid || pop.valid);

  next_in_order :
  assert property (@(posedge clk) !rst_n || !next_valid || !u_hold_queue_prop.tracing ||
      u_hold_queue_prop.ahead != 1 || (next_req.bucket == u_hold_queue_prop.traced.bucket &&
      next_req.port == u_hold_queue_prop.traced.port && next_req.txn == u_hold_queue_prop.traced.txn));

  powered_after_reset :
  assert property (@(posedge clk) !rst_n || u_hold_queue.u_store.g_store.was_powered);

endmodule
