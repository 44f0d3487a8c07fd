module idl_mem_port_queue
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned QUEUE_DEPTH = 2,
    localparam int unsigned NumSlots = NUM_SLICES * QUEUE_DEPTH,
    localparam int unsigned SlotW = (NumSlots > 1) ? $clog2(NumSlots) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    // slice side
    input  logic     [NUM_SLICES-1:0] req_valid,
    input  mem_req_t                  req_data [NUM_SLICES],
    output logic     [NUM_SLICES-1:0] req_ready,

    // oldest slot of each slice that may be picked
    output logic     [  NumSlots-1:0] slot_valid,
    output logic     [  NumSlots-1:0] slot_write,
    input  logic     [  NumSlots-1:0] slot_ready,
    output logic     [  NumSlots-1:0] cand_hot,
    output logic     [NUM_SLICES-1:0] cand_valid,
    output mem_req_t                  cand_req  [NUM_SLICES],
    output logic     [     SlotW-1:0] cand_slot [NUM_SLICES],

    // request of the slot in the check stage
    input  logic     [SlotW-1:0] read_slot,
    output mem_req_t             read_req,

    // older queued entry of the same line
    input  logic       [SlotW-1:0] probe_slot,
    input  line_addr_t             probe_line,
    output logic                   probe_older_match,
    output logic       [SlotW-1:0] probe_older_slot,

    // slots that leave in this cycle
    input logic [NumSlots-1:0] pop_slot
);

  mem_req_t slot_req[NumSlots];
  logic [NUM_SLICES-1:0] full;
  logic [NUM_SLICES-1:0] push;
  logic [NumSlots-1:0] push_slot;
  logic [SlotW-1:0] free_slot[NUM_SLICES];
  logic [NumSlots-1:0] pickable;

  // older[j][i] is set when slot i was queued before slot j
  logic [NumSlots-1:0] older[NumSlots];
  logic [NumSlots-1:0] same_line;
  logic [NumSlots-1:0] older_same_line;

  // slots of the slices below a slice, which win a tie between pushes in one cycle
  function automatic logic [NumSlots-1:0] lower_slices(int unsigned slice);
    logic [NumSlots-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < slice * QUEUE_DEPTH; i++) begin
      mask[i] = 1'b1;
    end
    return mask;
  endfunction

  // slots of one slice
  function automatic logic [NumSlots-1:0] slice_slots(int unsigned slice);
    logic [NumSlots-1:0] mask;
    mask = '0;
    for (int unsigned k = 0; k < QUEUE_DEPTH; k++) begin
      mask[slice*QUEUE_DEPTH+k] = 1'b1;
    end
    return mask;
  endfunction

  // push into the lowest free slot
  // Slots leave out of order, because a request may pass an older one of its
  // slice that waits for another line, so the order comes from the age matrix.
  always_comb begin
    push_slot = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      full[s] = 1'b1;
      for (int unsigned k = 0; k < QUEUE_DEPTH; k++) begin
        full[s] = full[s] && slot_valid[s*QUEUE_DEPTH+k];
      end
      req_ready[s] = running && !full[s];
      push[s] = req_valid[s] && req_ready[s];
      free_slot[s] = '0;
      for (int k = QUEUE_DEPTH - 1; k >= 0; k--) begin
        if (!slot_valid[s*QUEUE_DEPTH+k]) begin
          free_slot[s] = SlotW'(s * QUEUE_DEPTH + k);
        end
      end
      if (push[s]) begin
        push_slot[free_slot[s]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      slot_valid <= (slot_valid & ~pop_slot) | push_slot;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (push[s]) begin
        slot_req[free_slot[s]] <= req_data[s];
      end
    end
  end

  // age matrix
  // A new entry is younger than everything still queued and than the pushes of
  // lower slices in the same cycle. Its own column is cleared in every other
  // row, so stale bits of a reused slot never make it look older.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned j = 0; j < NumSlots; j++) begin
        older[j] <= '0;
      end
    end else begin
      for (int unsigned j = 0; j < NumSlots; j++) begin
        if (push_slot[j]) begin
          older[j] <= (slot_valid & ~pop_slot) | (push_slot & lower_slices(j / QUEUE_DEPTH));
        end else begin
          older[j] <= older[j] & ~push_slot;
        end
      end
    end
  end

  // candidate of each slice
  // The oldest pickable slot goes, so a slot that waits for its line lets a
  // younger one of its slice pass. A younger slot of the same line is held by
  // the same-line probe, not here.
  assign pickable = slot_valid & slot_ready;

  always_comb begin
    for (int unsigned j = 0; j < NumSlots; j++) begin
      cand_hot[j] = pickable[j] && !(|(older[j] & pickable & slice_slots(j / QUEUE_DEPTH)));
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      cand_valid[s] = 1'b0;
      cand_slot[s] = '0;
      cand_req[s] = '0;
      for (int unsigned k = 0; k < QUEUE_DEPTH; k++) begin
        if (cand_hot[s*QUEUE_DEPTH+k]) begin
          cand_valid[s] = 1'b1;
          cand_slot[s] = cand_slot[s] | SlotW'(s * QUEUE_DEPTH + k);
          cand_req[s] = cand_req[s] | slot_req[s*QUEUE_DEPTH+k];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NumSlots; j++) begin
      slot_write[j] = (slot_req[j].op == MREQ_WRITE);
    end
  end

  assign read_req = slot_req[read_slot];

  // same-line probe
  always_comb begin
    for (int unsigned i = 0; i < NumSlots; i++) begin
      same_line[i] = slot_valid[i] && (slot_req[i].line == probe_line);
    end
  end

  assign older_same_line   = older[probe_slot] & same_line;
  assign probe_older_match = |older_same_line;

  always_comb begin
    probe_older_slot = '0;
    for (int i = NumSlots - 1; i >= 0; i--) begin
      if (older_same_line[i]) begin
        probe_older_slot = SlotW'(i);
      end
    end
  end

endmodule
