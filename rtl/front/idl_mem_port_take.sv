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
  // the one-hot grant is used, its index is not
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SliceW-1:0] grant_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic grant_valid;
  logic [NUM_SLICES-1:0] fire;
  logic [PendW-1:0] pending;
  logic normal_room;
  logic drain_room;
  logic priority_mode;
  logic [ShareW-1:0] share_count;
  logic grant_drain;
  mem_req_t ready_req;
  logic [SliceW-1:0] ready_slice;

  // room left after the grants still on their way to a tracker
  assign pending = PendW'(|req_ready) + PendW'(take_valid) + PendW'(taking);
  assign drain_room = free_count > CountW'(pending);
  assign normal_room = drain_room && ((normal_used + CountW'(pending)) < normal_limit);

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

  idl_rr_arb #(
      .N(NUM_SLICES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (arb_request),
      .advance    (1'b1),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid)
  );

  assign grant_drain = |(grant & drain_request);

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
