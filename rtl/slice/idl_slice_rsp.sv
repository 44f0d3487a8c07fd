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
  //
  // The lines of the read and MSHR slots are kept in RAMs, the acks and the routing fields in flops. A
  // slot is chosen a cycle ahead into an output stage, whose line comes from the RAM read, or from the
  // arrival itself when no stored slot can leave, so a line that meets an idle output still leaves in
  // the cycle after it arrives.
  typedef struct packed {
    port_idx_t port;
    bucket_t bucket;
    logic retire;
  } slot_tag_t;

  typedef enum logic [1:0] {
    FROM_FLOPS = 2'd0,
    FROM_READ_RAM = 2'd1,
    FROM_MSHR_RAM = 2'd2
  } stage_from_e;

  typedef enum logic [1:0] {
    CLASS_READ = 2'd0,
    CLASS_ACK  = 2'd1,
    CLASS_MSHR = 2'd2
  } slot_class_e;

  localparam int unsigned RspW = $bits(line_rsp_t);
  localparam int unsigned MshrIdxW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  logic [Slots-1:0] occupied;
  slot_tag_t slot_tag[Slots];
  line_rsp_t ack_rsp[ACK_DEPTH];

  logic [Slots-1:0] slot_set;
  logic [Slots-1:0] slot_clear;

  // output stage
  logic stage_valid;
  stage_from_e stage_from;
  slot_class_e stage_class;
  slot_tag_t stage_tag;
  line_rsp_t stage_rsp;
  logic stage_open;
  logic fire;

  assign empty = (occupied == '0) && !stage_valid;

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

  // The counts are worked out for both outcomes of the output stage, with and without a read line
  // leaving, from registers alone, and the leave, which follows the crossbar's ready, picks one at the
  // end.
  logic [HeldW-1:0] held_leave[NUM_PORTS];
  logic [SharedW-1:0] shared_leave;

  always_comb begin
    shared_next  = '0;
    shared_leave = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      held_next[p] = read_held[p] + HeldW'(take_q && (take_port_q == port_idx_t'(p))) -
          HeldW'(cancel_q && (cancel_port_q == port_idx_t'(p)));
      held_leave[p] = held_next[p] - HeldW'(read_leave_port == port_idx_t'(p));
      if (held_next[p] > HeldW'(1)) begin
        shared_next += SharedW'(held_next[p] - HeldW'(1));
      end
      if (held_leave[p] > HeldW'(1)) begin
        shared_leave += SharedW'(held_leave[p] - HeldW'(1));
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
        read_held[p] <= read_leave ? held_leave[p] : held_next[p];
      end
      shared_used <= read_leave ? shared_leave : shared_next;
    end
  end

  // arrivals
  logic read_arrive;
  logic ack_arrive;
  logic mshr_arrive;
  logic [SlotW-1:0] read_slot;
  logic [SlotW-1:0] ack_slot;
  logic [SlotW-1:0] mshr_slot;

  assign da_rsp.ready = 1'b1;
  assign read_slot = SlotW'(read_free_idx);
  assign ack_slot = SlotW'(AckBase) + SlotW'(ack_free_idx);
  assign mshr_slot = SlotW'(MshrBase) + SlotW'(mshr_rsp.rsp.rsp.port);
  assign mshr_rsp.ready = (32'(mshr_slot) < Slots) ? !occupied[mshr_slot] : 1'b0;
  assign read_arrive = da_rsp.valid && read_free_any;
  assign ack_arrive = ack_valid && ack_free_any;
  assign mshr_arrive = mshr_rsp.valid && mshr_rsp.ready;

  // The crossbar's room of a port counts the line offered with it, and is registered here on
  // input. A port may take the stage, and so leave in the next cycle, only if its queue had room after
  // the last cycle's offer and the line in the stage is not its own, because that line, which leaves
  // now or once the crossbar is ready, may take the last place of the queue. While the stage holds
  // a line that does not leave, nothing takes the stage, so the stage's own line stands for the line
  // leaving now.
  logic [NUM_PORTS-1:0] room_q;
  logic [NUM_PORTS-1:0] port_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room_q <= '0;
    end else begin
      room_q <= out.room;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_open[p] = room_q[p] && !(stage_valid && (stage_tag.port == port_idx_t'(p)));
    end
  end

  // round-robin over the stored slots whose port is open
  // The port openings follow the crossbar's room and ready, which arrive late in the cycle, so the
  // slots are grouped by port and the openings only choose among each port's first slots.
  logic [Slots-1:0] slot_port[NUM_PORTS];
  logic [Slots-1:0] grant;
  logic [SlotW-1:0] grant_idx;
  logic grant_valid;
  logic select;
  slot_class_e grant_class;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < Slots; i++) begin
        slot_port[p][i] = (slot_tag[i].port == port_idx_t'(p));
      end
    end
  end

  idl_rr_arb_grouped #(
      .N(Slots),
      .G(NUM_PORTS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (occupied),
      .member     (slot_port),
      .group_open (port_open),
      .advance    (select),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid)
  );

  assign select = stage_open && grant_valid;

  always_comb begin
    if (grant_idx < SlotW'(AckBase)) begin
      grant_class = CLASS_READ;
    end else if (grant_idx < SlotW'(MshrBase)) begin
      grant_class = CLASS_ACK;
    end else begin
      grant_class = CLASS_MSHR;
    end
  end

  // bypass of an arrival straight into the stage, reads first
  logic read_bypass;
  logic mshr_bypass;
  logic ack_bypass;
  logic bypass;

  assign read_bypass = stage_open && !grant_valid && da_rsp.valid && port_open[da_rsp.rsp.rsp.port];
  assign mshr_bypass = stage_open && !grant_valid && !read_bypass && mshr_arrive &&
      port_open[mshr_rsp.rsp.rsp.port];
  assign ack_bypass = stage_open && !grant_valid && !read_bypass && !mshr_bypass && ack_arrive &&
      port_open[ack.rsp.port];
  assign bypass = read_bypass || mshr_bypass || ack_bypass;

  // slot writes
  logic read_push;
  logic ack_push;
  logic mshr_push;

  assign read_push = read_arrive && !read_bypass;
  assign ack_push  = ack_arrive && !ack_bypass;
  assign mshr_push = mshr_arrive && !mshr_bypass;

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
        slot_tag[i] <= '{
            port: da_rsp.rsp.rsp.port,
            bucket: da_rsp.rsp.bucket,
            retire: da_rsp.rsp.retire
        };
      end
      if (ack_push && (ack_slot == SlotW'(i))) begin
        slot_tag[i] <= '{port: ack.rsp.port, bucket: ack.bucket, retire: ack.retire};
      end
      if (mshr_push && (mshr_slot == SlotW'(i))) begin
        slot_tag[i] <= '{
            port: mshr_rsp.rsp.rsp.port,
            bucket: mshr_rsp.rsp.bucket,
            retire: mshr_rsp.rsp.retire
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ACK_DEPTH; i++) begin
      if (ack_push && (ack_free_idx == AckIdxW'(i))) begin
        ack_rsp[i] <= ack.rsp;
      end
    end
  end

  // line RAMs of the read and MSHR slots
  // The slot logic is held in reset while the slice is down, so its reset stands for the RAMs' power.
  logic read_ram_read;
  logic mshr_ram_read;
  logic [RspW-1:0] read_ram_data;
  logic [RspW-1:0] mshr_ram_data;

  assign read_ram_read = select && (grant_class == CLASS_READ);
  assign mshr_ram_read = select && (grant_class == CLASS_MSHR);

  idl_ram_1r1w #(
      .WIDTH(RspW),
      .DEPTH(ReadSlots)
  ) u_read_ram (
      .clk    (clk),
      .powered(rst_n),
      .ren    (read_ram_read),
      .raddr  (ReadIdxW'(grant_idx)),
      .rdata  (read_ram_data),
      .wen    (read_push),
      .waddr  (read_free_idx),
      .wdata  (da_rsp.rsp.rsp)
  );

  idl_ram_1r1w #(
      .WIDTH(RspW),
      .DEPTH(NUM_PORTS)
  ) u_mshr_ram (
      .clk    (clk),
      .powered(rst_n),
      .ren    (mshr_ram_read),
      .raddr  (MshrIdxW'(grant_idx - SlotW'(MshrBase))),
      .rdata  (mshr_ram_data),
      .wen    (mshr_push),
      .waddr  (MshrIdxW'(mshr_rsp.rsp.rsp.port)),
      .wdata  (mshr_rsp.rsp.rsp)
  );

  // output stage
  assign fire = stage_valid && out.ready;
  assign stage_open = !stage_valid || fire;
  assign slot_clear = select ? grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
    end else begin
      occupied <= (occupied & ~slot_clear) | slot_set;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_from  <= FROM_FLOPS;
      stage_class <= CLASS_READ;
    end else if (stage_open) begin
      stage_valid <= select || bypass;
      if (select) begin
        stage_class <= grant_class;
        stage_from <= (grant_class == CLASS_READ) ? FROM_READ_RAM :
            (grant_class == CLASS_MSHR) ? FROM_MSHR_RAM : FROM_FLOPS;
      end else if (read_bypass) begin
        stage_class <= CLASS_READ;
        stage_from  <= FROM_FLOPS;
      end else if (mshr_bypass) begin
        stage_class <= CLASS_MSHR;
        stage_from  <= FROM_FLOPS;
      end else begin
        stage_class <= CLASS_ACK;
        stage_from  <= FROM_FLOPS;
      end
    end
  end

  // the granted slot's fields, by the one-hot grant
  slot_tag_t grant_tag;

  always_comb begin
    grant_tag = '0;
    for (int i = 0; i < Slots; i++) begin
      grant_tag |= {$bits(slot_tag_t) {grant[i]}} & slot_tag[i];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_open) begin
      if (select) begin
        stage_tag <= grant_tag;
        stage_rsp <= ack_rsp[AckIdxW'(grant_idx-SlotW'(AckBase))];
      end else if (read_bypass) begin
        stage_tag <= '{
            port: da_rsp.rsp.rsp.port,
            bucket: da_rsp.rsp.bucket,
            retire: da_rsp.rsp.retire
        };
        stage_rsp <= da_rsp.rsp.rsp;
      end else if (mshr_bypass) begin
        stage_tag <= '{
            port: mshr_rsp.rsp.rsp.port,
            bucket: mshr_rsp.rsp.bucket,
            retire: mshr_rsp.rsp.retire
        };
        stage_rsp <= mshr_rsp.rsp.rsp;
      end else if (ack_bypass) begin
        stage_tag <= '{port: ack.rsp.port, bucket: ack.bucket, retire: ack.retire};
        stage_rsp <= ack.rsp;
      end
    end
  end

  line_rsp_t chosen;

  always_comb begin
    case (stage_from)
      FROM_READ_RAM: chosen = line_rsp_t'(read_ram_data);
      FROM_MSHR_RAM: chosen = line_rsp_t'(mshr_ram_data);
      default: chosen = stage_rsp;
    endcase
  end

  assign out.valid = stage_valid;
  assign out.rsp = chosen;

  assign read_credit_return = fire && (stage_class == CLASS_READ);
  assign read_leave = read_credit_return;
  assign read_leave_port = stage_tag.port;
  assign ack_credit_return = fire && (stage_class == CLASS_ACK);
  assign retire_valid = fire && stage_tag.retire;
  assign retire_bucket = stage_tag.bucket;

endmodule
