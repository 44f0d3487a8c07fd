module idl_slice_rsp
  import idl_pkg::*;
#(
    parameter int unsigned READ_DEPTH = 8,
    parameter int unsigned ACK_DEPTH  = 4
) (
    input logic clk,
    input logic rst_n,

    // array reads, with a place reserved by the tag pipe
    idl_slice_rsp_if.dst da_rsp,

    // reads and atomics that the tag pipe sends toward the read slots, atomics that give their slot
    // back, and the ports that may send one more
    input  logic                      read_take,
    input  port_idx_t                 read_take_port,
    input  logic                      read_cancel,
    input  port_idx_t                 read_cancel_port,
    output logic      [NUM_PORTS-1:0] read_room,

    // write acks of the tag pipe, also reserved
    input logic       ack_valid,
    input slice_rsp_t ack,

    // MSHR answers
    idl_slice_rsp_if.dst mshr_rsp,

    idl_line_rsp_if.slice_src out,

    output logic read_credit_return,
    output logic ack_credit_return,

    output logic    retire_valid,
    output bucket_t retire_bucket,
    output logic    empty
);

  localparam int unsigned ReadSlots = READ_DEPTH + NUM_PORTS;
  localparam int unsigned AckBase = ReadSlots;
  localparam int unsigned MshrBase = ReadSlots + ACK_DEPTH;
  localparam int unsigned Slots = MshrBase + NUM_PORTS;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned ReadIdxW = $clog2(ReadSlots);
  localparam int unsigned HeldW = $clog2(ReadSlots + 1);
  localparam int unsigned SharedW = $clog2(READ_DEPTH + 1);
  localparam int unsigned AckIdxW = (ACK_DEPTH > 1) ? $clog2(ACK_DEPTH) : 1;

  // Responses wait in slots, not in queues, and any slot whose port has room in the crossbar can leave,
  // so a line for one port never waits behind a line for a port that is full. Reads and acks use the
  // places that the tag pipe reserved by its credits. MSHR answers are not reserved and get one slot
  // per port, so an answer waits only for an earlier answer to its own port.
  //
  // Each port owns one read slot, and the other READ_DEPTH are shared. A port's first line in flight takes
  // its own slot and every further one a shared slot, so a port whose crossbar queue stays full can take
  // all the shared slots but never another port's own one.
  logic [Slots-1:0] occupied;
  slice_rsp_t slot_rsp[Slots];

  assign empty = (occupied == '0);
  logic [Slots-1:0] slot_set;
  logic [Slots-1:0] slot_clear;

  // free read and ack slots
  logic [ReadIdxW-1:0] read_free_idx;
  logic [AckIdxW-1:0] ack_free_idx;
  logic read_free_any;
  logic ack_free_any;

  always_comb begin
    read_free_idx = '0;
    read_free_any = 1'b0;
    for (int i = ReadSlots - 1; i >= 0; i--) begin
      if (!occupied[i]) begin
        read_free_idx = ReadIdxW'(i);
        read_free_any = 1'b1;
      end
    end
    ack_free_idx = '0;
    ack_free_any = 1'b0;
    for (int i = ACK_DEPTH - 1; i >= 0; i--) begin
      if (!occupied[AckBase+i]) begin
        ack_free_idx = AckIdxW'(i);
        ack_free_any = 1'b1;
      end
    end
  end

  // read reservation
  // read_held counts the lines of a port from the tag pipe's take until they leave or an atomic gives
  // its slot back, and shared_used the lines beyond the first of each port. Takes and give-backs are
  // registered on input, and the room counts a registered take that is not applied yet, so no take
  // slips past it.
  logic [HeldW-1:0] read_held[NUM_PORTS];
  logic [HeldW-1:0] held_next[NUM_PORTS];
  logic [SharedW-1:0] shared_used;
  logic [SharedW-1:0] shared_next;
  logic take_q;
  port_idx_t take_port_q;
  logic cancel_q;
  port_idx_t cancel_port_q;
  logic take_shared;
  logic read_leave;
  port_idx_t read_leave_port;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q   <= 1'b0;
      cancel_q <= 1'b0;
    end else begin
      take_q   <= read_take;
      cancel_q <= read_cancel;
    end
  end

  always_ff @(posedge clk) begin
    take_port_q   <= read_take_port;
    cancel_port_q <= read_cancel_port;
  end

  assign take_shared = take_q && (read_held[take_port_q] != '0);

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      read_room[p] = ((read_held[p] == '0) && !(take_q && (take_port_q == port_idx_t'(p)))) ||
          (shared_used < SharedW'(READ_DEPTH - 1)) ||
          ((shared_used == SharedW'(READ_DEPTH - 1)) && !take_shared);
    end
  end

  always_comb begin
    shared_next = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      held_next[p] = read_held[p] + HeldW'(take_q && (take_port_q == port_idx_t'(p))) -
          HeldW'(read_leave && (read_leave_port == port_idx_t'(p))) -
          HeldW'(cancel_q && (cancel_port_q == port_idx_t'(p)));
      if (held_next[p] > HeldW'(1)) begin
        shared_next += SharedW'(held_next[p] - HeldW'(1));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        read_held[p] <= '0;
      end
      shared_used <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        read_held[p] <= held_next[p];
      end
      shared_used <= shared_next;
    end
  end

  // slot writes
  logic read_push;
  logic ack_push;
  logic mshr_push;
  logic [SlotW-1:0] read_slot;
  logic [SlotW-1:0] ack_slot;
  logic [SlotW-1:0] mshr_slot;

  assign da_rsp.ready = 1'b1;
  assign read_slot = SlotW'(read_free_idx);
  assign ack_slot = SlotW'(AckBase) + SlotW'(ack_free_idx);
  assign mshr_slot = SlotW'(MshrBase) + SlotW'(mshr_rsp.rsp.rsp.port);
  assign read_push = da_rsp.valid && read_free_any;
  assign ack_push = ack_valid && ack_free_any;
  assign mshr_rsp.ready = (32'(mshr_slot) < Slots) ? !occupied[mshr_slot] : 1'b0;
  assign mshr_push = mshr_rsp.valid && mshr_rsp.ready;

  always_comb begin
    slot_set = '0;
    if (read_push) begin
      slot_set[read_slot] = 1'b1;
    end
    if (ack_push) begin
      slot_set[ack_slot] = 1'b1;
    end
    if (mshr_push) begin
      slot_set[mshr_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Slots; i++) begin
      if (read_push && (read_slot == SlotW'(i))) begin
        slot_rsp[i] <= da_rsp.rsp;
      end
      if (ack_push && (ack_slot == SlotW'(i))) begin
        slot_rsp[i] <= ack;
      end
      if (mshr_push && (mshr_slot == SlotW'(i))) begin
        slot_rsp[i] <= mshr_rsp.rsp;
      end
    end
  end

  // round-robin over the slots whose port has room, held while the output stalls
  logic [Slots-1:0] eligible;
  logic [Slots-1:0] arb_request;
  logic [Slots-1:0] grant;
  logic [SlotW-1:0] grant_idx;
  logic grant_valid;
  logic held;
  logic [SlotW-1:0] held_idx;
  logic fire;
  slice_rsp_t chosen;

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      eligible[i] = occupied[i] && out.room[slot_rsp[i].rsp.port];
    end
    arb_request = held ? (Slots'(1) << held_idx) : eligible;
  end

  idl_rr_arb #(
      .N(Slots)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (arb_request),
      .advance    (fire),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid)
  );

  always_comb begin
    chosen = '0;
    for (int i = 0; i < Slots; i++) begin
      chosen |= {$bits(slice_rsp_t) {grant[i]}} & slot_rsp[i];
    end
  end

  assign out.valid = grant_valid;
  assign out.rsp = chosen.rsp;
  assign fire = out.valid && out.ready;
  assign slot_clear = fire ? grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
    end else begin
      occupied <= (occupied & ~slot_clear) | slot_set;
    end
  end

  assign read_credit_return = fire && (grant_idx < SlotW'(AckBase));
  assign read_leave = read_credit_return;
  assign read_leave_port = chosen.rsp.port;
  assign ack_credit_return = fire && (grant_idx >= SlotW'(AckBase)) && (grant_idx < SlotW'(MshrBase));
  assign retire_valid = fire && chosen.retire;
  assign retire_bucket = chosen.bucket;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_idx <= '0;
    end else begin
      held <= out.valid && !out.ready;
      held_idx <= grant_idx;
    end
  end

endmodule
