module idl_slice_rsp_chk
  import idl_pkg::*;
#(
    parameter int unsigned SLOTS = 28,
    parameter int unsigned READ_DEPTH = 8,
    localparam int unsigned HeldW = $clog2(READ_DEPTH + NUM_PORTS + 1),
    localparam int unsigned SharedW = $clog2(READ_DEPTH + 1)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      out_valid,
    input logic                      out_ready,
    input line_rsp_t                 out_rsp,
    input logic      [NUM_PORTS-1:0] out_room,
    input logic                      da_valid,
    input logic                      read_free_any,
    input logic                      ack_valid,
    input logic                      ack_free_any,
    input logic      [    SLOTS-1:0] occupied,
    input logic      [    SLOTS-1:0] slot_port      [NUM_PORTS],
    input logic      [NUM_PORTS-1:0] port_open,
    input logic      [    SLOTS-1:0] grant,
    input logic                      stage_valid,
    input logic                      stage_open,
    input logic                      select,
    input logic                      bypass,
    input logic                      read_take,
    input port_idx_t                 read_take_port,
    input logic      [NUM_PORTS-1:0] read_room,
    input logic                      read_leave,
    input logic                      cancel_q,
    input port_idx_t                 cancel_port_q,
    input port_idx_t                 read_leave_port,
    input logic      [    HeldW-1:0] read_held      [NUM_PORTS],
    input logic      [  SharedW-1:0] shared_used
);

  localparam int unsigned WaitW = $clog2(SLOTS + 1);

  // the slots that may leave: stored, with their port open
  logic [SLOTS-1:0] eligible;

  always_comb begin
    eligible = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_open[p]) begin
        eligible |= occupied & slot_port[p];
      end
    end
  end

  out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_rsp
  ));

  // A response enters the output stage only for a port whose crossbar room, which counts the line
  // offered with it, was set two cycles before it is first offered, and a port's line never leaves
  // right behind another of the same port.
  logic [NUM_PORTS-1:0] room_d1;
  logic [NUM_PORTS-1:0] room_d2;

  always_ff @(posedge clk) begin
    room_d1 <= out_room;
    room_d2 <= room_d1;
  end

  out_to_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !$past(out_valid && !out_ready) |-> room_d2[out_rsp.port]);

  out_not_behind_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_ready |=> !(out_valid && out_rsp.port == $past(out_rsp.port)));

  // the output never idles while a slot can leave
  out_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (eligible != '0) |=> out_valid);

  // the stage takes one line at a time, and an arrival only when no stored slot can leave
  stage_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(select && bypass));

  stage_loads_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) (select || bypass) |-> stage_open);

  bypass_when_nothing_stored :
  assert property (@(posedge clk) disable iff (!rst_n) bypass |-> (eligible == '0));

  read_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) da_valid |-> read_free_any);

  ack_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid |-> ack_free_any);

  // read reservation: a take only where the port has a slot, and shared_used is the number of lines
  // beyond the first of each port, never above the shared slots
  read_take_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_take |-> read_room[read_take_port]);

  read_cancel_held :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_q |-> read_held[cancel_port_q] != '0);

  read_leave_held :
  assert property (@(posedge clk) disable iff (!rst_n) read_leave |-> read_held[read_leave_port] != '0);

  logic [HeldW+3:0] beyond_first;

  always_comb begin
    beyond_first = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (read_held[p] != '0) begin
        beyond_first += (HeldW + 4)'(read_held[p]) - 1'b1;
      end
    end
  end

  shared_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(beyond_first) == int'(shared_used) && int'(shared_used) <= int'(READ_DEPTH));

  grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  grant_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~occupied) == '0);

  stage_is_output :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == stage_valid);

  // A slot whose port keeps room leaves before any other slot leaves twice. The wait counts live
  // in one array with one assertion, because a process and an assertion per slot cost the
  // simulator far more than the loop.
  logic [WaitW-1:0] passed[SLOTS];
  logic unfair;

  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (!rst_n || !eligible[i] || (select && grant[i])) begin
        passed[i] <= '0;
      end else if (select) begin
        passed[i] <= passed[i] + 1'b1;
      end
    end
  end

  always_comb begin
    unfair = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (int'(passed[i]) >= int'(SLOTS)) begin
        unfair = 1'b1;
      end
    end
  end

  slot_fair :
  assert property (@(posedge clk) disable iff (!rst_n) !unfair);

endmodule

bind idl_slice_rsp idl_slice_rsp_chk #(
    .SLOTS     (Slots),
    .READ_DEPTH(READ_DEPTH)
) u_slice_rsp_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .out_valid      (out.valid),
    .out_ready      (out.ready),
    .out_rsp        (out.rsp),
    .out_room       (out.room),
    .da_valid       (da_rsp.valid),
    .read_free_any  (read_free_any),
    .ack_valid      (ack_valid),
    .ack_free_any   (ack_free_any),
    .occupied       (occupied),
    .slot_port      (slot_port),
    .port_open      (port_open),
    .grant          (grant),
    .stage_valid    (stage_valid),
    .stage_open     (stage_open),
    .select         (select),
    .bypass         (bypass),
    .read_take      (read_take),
    .read_take_port (read_take_port),
    .read_room      (read_room),
    .read_leave     (read_leave),
    .cancel_q       (cancel_q),
    .cancel_port_q  (cancel_port_q),
    .read_leave_port(read_leave_port),
    .read_held      (read_held),
    .shared_used    (shared_used)
);
