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

    // heads
    output logic     [NUM_SLICES-1:0] head_valid,
    output mem_req_t                  head_req  [NUM_SLICES],
    output logic     [     SlotW-1:0] head_slot [NUM_SLICES],
    input  logic     [NUM_SLICES-1:0] pop,

    // older queued entry of the same line
    input  logic       [SlotW-1:0] probe_slot,
    input  line_addr_t             probe_line,
    output logic                   probe_older_match,
    output logic       [SlotW-1:0] probe_older_slot,

    // slots that leave in this cycle
    output logic [NumSlots-1:0] pop_slot
);

  localparam int unsigned PtrW = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(QUEUE_DEPTH - 1);

  mem_req_t slot_req[NumSlots];
  logic [PtrW-1:0] head_ptr[NUM_SLICES];
  logic [PtrW-1:0] tail_ptr[NUM_SLICES];
  logic [NUM_SLICES-1:0] full;
  logic [NUM_SLICES-1:0] push;
  logic [NumSlots-1:0] slot_valid;
  logic [NumSlots-1:0] push_slot;

  // older[j][i] is set when slot i was queued before slot j
  logic [NumSlots-1:0] older[NumSlots];
  logic [NumSlots-1:0] same_line;
  logic [NumSlots-1:0] older_same_line;

  // slot of a slice and pointer
  function automatic logic [SlotW-1:0] slot_of(int unsigned slice, logic [PtrW-1:0] ptr);
    return SlotW'(slice * QUEUE_DEPTH) + SlotW'(ptr);
  endfunction

  // slots of the slices below a slice, which win a tie between pushes in one cycle
  function automatic logic [NumSlots-1:0] lower_slices(int unsigned slice);
    logic [NumSlots-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < slice * QUEUE_DEPTH; i++) begin
      mask[i] = 1'b1;
    end
    return mask;
  endfunction

  // pointers and flags
  always_comb begin
    push_slot = '0;
    pop_slot  = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      full[s] = 1'b1;
      for (int unsigned k = 0; k < QUEUE_DEPTH; k++) begin
        full[s] = full[s] && slot_valid[s*QUEUE_DEPTH+k];
      end
      req_ready[s] = running && !full[s];
      push[s] = req_valid[s] && req_ready[s];
      head_slot[s] = slot_of(s, head_ptr[s]);
      head_valid[s] = slot_valid[head_slot[s]];
      head_req[s] = slot_req[head_slot[s]];
      if (push[s]) begin
        push_slot[slot_of(s, tail_ptr[s])] = 1'b1;
      end
      if (pop[s]) begin
        pop_slot[head_slot[s]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        head_ptr[s] <= '0;
        tail_ptr[s] <= '0;
      end
    end else begin
      slot_valid <= (slot_valid & ~pop_slot) | push_slot;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (push[s]) begin
          tail_ptr[s] <= (tail_ptr[s] == LastPtr) ? '0 : tail_ptr[s] + 1'b1;
        end
        if (pop[s]) begin
          head_ptr[s] <= (head_ptr[s] == LastPtr) ? '0 : head_ptr[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (push[s]) begin
        slot_req[slot_of(s, tail_ptr[s])] <= req_data[s];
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
