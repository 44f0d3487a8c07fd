module idl_mem_port_queue_chk
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned QUEUE_DEPTH = 2,
    localparam int unsigned NumSlots = NUM_SLICES * QUEUE_DEPTH,
    localparam int unsigned SlotW = (NumSlots > 1) ? $clog2(NumSlots) : 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic     [NUM_SLICES-1:0] push,
    input logic     [  NumSlots-1:0] push_slot,
    input logic     [  NumSlots-1:0] pop_slot,
    input logic     [  NumSlots-1:0] slot_valid,
    input mem_req_t                  slot_req  [NumSlots],
    input logic     [  NumSlots-1:0] pickable,
    input logic     [NUM_SLICES-1:0] cand_valid,
    input logic     [     SlotW-1:0] cand_slot [NUM_SLICES]
);

  // shadow order: every push takes the next number, lower slices first in a cycle
  longint unsigned seq[NumSlots];
  longint unsigned next_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq <= 0;
    end else begin
      longint unsigned number;
      number = next_seq;
      for (int unsigned j = 0; j < NumSlots; j++) begin
        if (push_slot[j]) begin
          seq[j] <= number;
          number++;
        end
      end
      next_seq <= number;
    end
  end

  // derived once per cycle
  logic pop_behind_line;
  logic [NUM_SLICES-1:0] cand_not_oldest;
  logic [NUM_SLICES-1:0] pushes_of_slice;

  always_comb begin
    pop_behind_line = 1'b0;
    for (int unsigned j = 0; j < NumSlots; j++) begin
      for (int unsigned i = 0; i < NumSlots; i++) begin
        if (pop_slot[j] && slot_valid[i] && (i != j) && (seq[i] < seq[j]) &&
            (slot_req[i].line == slot_req[j].line)) begin
          pop_behind_line = 1'b1;
        end
      end
    end
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      cand_not_oldest[s] = 1'b0;
      pushes_of_slice[s] = 1'b0;
      for (int unsigned k = 0; k < QUEUE_DEPTH; k++) begin
        logic [SlotW-1:0] slot;
        slot = SlotW'(s * QUEUE_DEPTH + k);
        pushes_of_slice[s] = pushes_of_slice[s] ^ push_slot[slot];
        if (cand_valid[s] && pickable[slot] && (seq[slot] < seq[cand_slot[s]])) begin
          cand_not_oldest[s] = 1'b1;
        end
      end
    end
  end

  push_into_free :
  assert property (@(posedge clk) disable iff (!rst_n) (push_slot & slot_valid) == '0);

  push_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pushes_of_slice == push);

  pop_one_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(pop_slot) && ((pop_slot & ~slot_valid) == '0));

  // a request leaves only after every older request of its line
  pop_in_line_order :
  assert property (@(posedge clk) disable iff (!rst_n) !pop_behind_line);

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    cand_pickable :
    assert property (@(posedge clk) disable iff (!rst_n)
        cand_valid[s] |-> pickable[cand_slot[s]] &&
        (32'(cand_slot[s]) / QUEUE_DEPTH == s));

    cand_when_any :
    assert property (@(posedge clk) disable iff (!rst_n)
        cand_valid[s] == |pickable[s*QUEUE_DEPTH+:QUEUE_DEPTH]);

    cand_oldest :
    assert property (@(posedge clk) disable iff (!rst_n) !cand_not_oldest[s]);
  end

endmodule

bind idl_mem_port_queue idl_mem_port_queue_chk #(
    .NUM_SLICES (NUM_SLICES),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_mem_port_queue_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .push_slot (push_slot),
    .pop_slot  (pop_slot),
    .slot_valid(slot_valid),
    .slot_req  (slot_req),
    .pickable  (pickable),
    .cand_valid(cand_valid),
    .cand_slot (cand_slot)
);
