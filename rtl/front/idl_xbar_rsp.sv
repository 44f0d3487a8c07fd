module idl_xbar_rsp
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES  = MAX_SLICES,
    parameter int unsigned QUEUE_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    // one line response per slice
    idl_line_rsp_if.slice_dst slice_rsp[NUM_SLICES],

    // one line response per ingress port
    idl_line_rsp_if.src port_rsp[NUM_PORTS]
);

  localparam int unsigned RspW = $bits(line_rsp_t);
  localparam int unsigned CountW = $clog2(QUEUE_DEPTH + 1);

  // flat copies of the interface arrays
  logic [NUM_SLICES-1:0] in_valid;
  logic [NUM_SLICES-1:0] in_ready;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] room;
  line_rsp_t in_rsp[NUM_SLICES];
  logic [NUM_PORTS-1:0] out_valid;
  logic [NUM_PORTS-1:0] out_ready;
  line_rsp_t out_rsp[NUM_PORTS];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_if
    assign in_valid[s] = slice_rsp[s].valid;
    assign in_rsp[s] = slice_rsp[s].rsp;
    assign slice_rsp[s].ready = in_ready[s];
    assign slice_rsp[s].room = room[s];
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_if
    assign port_rsp[p].valid = out_valid[p];
    assign port_rsp[p].rsp = out_rsp[p];
    assign out_ready[p] = port_rsp[p].ready;
  end

  // queue per (slice, port)
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] queue_push;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] queue_pop;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] queue_full;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] queue_empty;
  logic [RspW-1:0] queue_head[NUM_SLICES][NUM_PORTS];

  // Each slice sees the room of its own queue per port and offers a response only to a queue with room,
  // so the crossbar takes every offered response and a full queue holds back that port's lines alone.
  // The room counts the response offered in the same cycle, because the slice registers it and uses it
  // in the next cycle; it comes from the queue counts and the offer's port alone.
  // A response is registered as it arrives and sorted into its port's queue in the next cycle. The
  // register counts as the tail of that queue: it is granted straight from there when the queue is
  // empty, so the register adds no cycle.
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] arrived;
  line_rsp_t arrived_rsp[NUM_SLICES];
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] head_valid;
  line_rsp_t head_rsp[NUM_SLICES][NUM_PORTS];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    assign in_ready[s] = rst_n;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        arrived[s] <= '0;
      end else begin
        arrived[s] <= in_valid[s] ? NUM_PORTS'(1) << in_rsp[s].port : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (in_valid[s]) begin
        arrived_rsp[s] <= in_rsp[s];
      end
    end

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_queue
      logic [CountW-1:0] count;

      assign room[s][p] = rst_n && (32'(count) + 32'(arrived[s][p]) +
          32'(in_valid[s] && (in_rsp[s].port == port_idx_t'(p))) < QUEUE_DEPTH);
      assign queue_push[s][p] = arrived[s][p] && !(queue_empty[s][p] && queue_pop[s][p]);
      assign head_valid[s][p] = !queue_empty[s][p] || arrived[s][p];
      assign head_rsp[s][p] = queue_empty[s][p] ? arrived_rsp[s] : line_rsp_t'(queue_head[s][p]);

      idl_fifo #(
          .WIDTH(RspW),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (queue_push[s][p]),
          .push_data(arrived_rsp[s]),
          .full     (queue_full[s][p]),
          .pop      (queue_pop[s][p] && !queue_empty[s][p]),
          .pop_data (queue_head[s][p]),
          .empty    (queue_empty[s][p]),
          .count    (count)
      );
    end
  end

  // round-robin grant per port over the slices into an output register
  logic [NUM_PORTS-1:0] load;
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] grant;
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] head_valid_by_port;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_transpose
    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
      assign head_valid_by_port[p][s] = head_valid[s][p];
    end
  end

  // The port output is a register, so the slice arbitration ends here and the ingress sees a
  // response one cycle later.
  // The grant is built one-hot from the requests, with no index in between, because the grant of each
  // slice selects every bit of the port's output register and lies on the crossbar's latest path.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [NUM_SLICES-1:0] request;
    logic [NUM_SLICES-1:0] priority_mask;
    logic [NUM_SLICES-1:0] masked;
    logic [NUM_SLICES-1:0] pick;
    logic [NUM_SLICES-1:0] passed;
    logic grant_valid;
    logic [RspW-1:0] selected;

    assign load[p] = !out_valid[p] || out_ready[p];
    assign request = head_valid_by_port[p];
    assign masked = request & priority_mask;
    assign pick = (masked != '0) ? masked : request;
    assign grant_valid = (request != '0);

    // first requester at or after the pointer, and the slices above the winner
    always_comb begin
      logic seen;
      seen = 1'b0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        passed[s] = seen;
        seen = seen || pick[s];
      end
    end

    assign grant[p] = pick & ~passed;

    // the pointer moves past the winner only when the grant is used
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        priority_mask <= '1;
      end else if (load[p] && grant_valid) begin
        priority_mask <= passed;
      end
    end

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_pop
      assign queue_pop[s][p] = load[p] && grant[p][s];
    end

    always_comb begin
      selected = '0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        selected |= {RspW{grant[p][s]}} & RspW'(head_rsp[s][p]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_valid[p] <= 1'b0;
      end else if (load[p]) begin
        out_valid[p] <= grant_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (load[p] && grant_valid) begin
        out_rsp[p] <= line_rsp_t'(selected);
      end
    end
  end

endmodule
