module idl_mem_port_take
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned TRACKERS = MEM_TRACKERS,
    localparam int unsigned SliceW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1,
    localparam int unsigned ShareW = 4,
    localparam int unsigned CountW = $clog2(TRACKERS + 1)
) (
    input logic clk,
    input logic rst_n,

    // slice side
    input  logic     [NUM_SLICES-1:0] req_valid,
    input  mem_req_t                  req_data [NUM_SLICES],
    output logic     [NUM_SLICES-1:0] req_ready,

    // drain share and tracker room
    input logic                  share_enable,
    input logic [    ShareW-1:0] share_limit,
    input logic [NUM_SLICES-1:0] slice_draining,
    input logic [    CountW-1:0] free_count,
    input logic [    CountW-1:0] normal_used,
    input logic [    CountW-1:0] normal_limit,
    // a taken request still on its way to a tracker
    input logic                  taking,

    // request registered in the cycle after its handshake
    output logic                take_valid,
    output mem_req_t            take_req,
    output logic   [SliceW-1:0] take_slice,
    output logic                take_drain
);

  localparam int unsigned PendW = 2;

  logic [NUM_SLICES-1:0] held;
  logic [NUM_SLICES-1:0] open;
  logic [NUM_SLICES-1:0] drain_request;
  logic [NUM_SLICES-1:0] any_request;
  logic [NUM_SLICES-1:0] arb_request;
  logic [NUM_SLICES-1:0] grant;
  logic grant_valid;
  logic [NUM_SLICES-1:0] priority_mask;
  logic [NUM_SLICES-1:0] masked;
  logic [NUM_SLICES-1:0] fire;
  logic [PendW-1:0] pending;
  logic [CountW-1:0] normal_left;
  logic [1:0] normal_room_if;
  logic [1:0] drain_room_if;
  logic normal_room;
  logic drain_room;
  logic priority_mode;
  logic [ShareW-1:0] share_count;
  logic grant_drain;
  mem_req_t ready_req;
  logic [SliceW-1:0] ready_slice;

  // Room left after the requests still on their way to a tracker. The room is worked out for
  // either value of this cycle's ready, which then only selects, because ready also starts the
  // arbitration.
  assign pending = PendW'(take_valid) + PendW'(taking);
  assign normal_left = (normal_limit > normal_used) ? normal_limit - normal_used : '0;

  always_comb begin
    for (int unsigned ready = 0; ready < 2; ready++) begin
      drain_room_if[ready] = free_count > (CountW'(pending) + CountW'(ready));
      normal_room_if[ready] = drain_room_if[ready] &&
          (normal_left > (CountW'(pending) + CountW'(ready)));
    end
  end

  assign drain_room = (|req_ready) ? drain_room_if[1] : drain_room_if[0];
  assign normal_room = (|req_ready) ? normal_room_if[1] : normal_room_if[0];

  // The arbiter sees the requests of the previous cycle that were not taken, which the slices
  // still hold. The slice given ready in this cycle is left out, because its next request is not
  // known yet, so every grant is answered by a request that is already held.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= req_valid & ~fire;
    end
  end

  assign open = held & ~req_ready;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      drain_request[s] = open[s] && share_enable && slice_draining[s] && drain_room;
      any_request[s] = drain_request[s] || (open[s] && normal_room);
    end
  end

  // drain share
  // after share_limit grants to others in a row, a draining slice that waits is served first
  assign priority_mode = (|drain_request) && (share_count >= share_limit);
  assign arb_request = priority_mode ? drain_request : any_request;

  // round-robin grant, one-hot throughout: the lowest request above the last grant, else the
  // lowest
  function automatic logic [NUM_SLICES-1:0] lowest(input logic [NUM_SLICES-1:0] vector);
    logic [NUM_SLICES-1:0] below;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      below[s] = |(vector & ((NUM_SLICES'(1) << s) - NUM_SLICES'(1)));
    end
    return vector & ~below;
  endfunction

  assign masked = arb_request & priority_mask;
  assign grant_valid = |arb_request;
  assign grant = (|masked) ? lowest(masked) : lowest(arb_request);
  assign grant_drain = |(grant & drain_request);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priority_mask <= '1;
    end else if (grant_valid) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        priority_mask[s] <= |(grant & ((NUM_SLICES'(1) << s) - NUM_SLICES'(1)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_ready   <= '0;
      share_count <= '0;
    end else begin
      req_ready <= grant;
      if (grant_valid) begin
        if (grant_drain) begin
          share_count <= '0;
        end else if (share_count != '1) begin
          share_count <= share_count + 1'b1;
        end
      end
    end
  end

  // handshake and input register
  // The registered one-hot ready selects the request, so a slice's valid reaches only the take
  // flag and the held flags.
  assign fire = req_valid & req_ready;

  always_comb begin
    ready_req   = '0;
    ready_slice = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      ready_req   = ready_req | (req_data[s] & {$bits(mem_req_t){req_ready[s]}});
      ready_slice = ready_slice | (SliceW'(s) & {SliceW{req_ready[s]}});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_valid <= 1'b0;
    end else begin
      take_valid <= |fire;
    end
  end

  always_ff @(posedge clk) begin
    if (|req_ready) begin
      take_req   <= ready_req;
      take_slice <= ready_slice;
      take_drain <= share_enable && (|(req_ready & slice_draining));
    end
  end

endmodule
