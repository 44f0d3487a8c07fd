module idl_hold_queue
  import idl_pkg::*;
#(
    parameter int unsigned DEPTH = HOLD_QUEUE_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // requests of the held bucket from the crossbar
    idl_line_req_if.dst push,

    // toward the bucket's new slice, once it has flipped
    idl_line_req_if.src pop,

    input  logic flipped,
    output logic empty
);

  localparam int unsigned ReqW = $bits(line_req_t);
  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic full;
  logic push_take;
  logic pop_take;
  logic read;
  logic head_valid;
  logic [ReqW-1:0] head;
  logic [PtrW-1:0] write_ptr;
  logic [PtrW-1:0] read_ptr;
  logic [CountW-1:0] stored;
  logic [CountW-1:0] count;

  // The read port's own output register holds the head, so the next entry is read in the cycle
  // the head leaves and a queue drains at one request per cycle.
  assign count = stored + CountW'(head_valid);
  assign full = (count == CountW'(DEPTH));
  assign empty = (count == '0);
  assign read = (stored != '0) && (!head_valid || pop_take);

  assign push.ready = rst_n && !full;
  assign push_take = push.valid && push.ready;
  assign pop.valid = rst_n && flipped && head_valid;
  assign pop.req = line_req_t'(head);
  assign pop_take = pop.valid && pop.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      stored     <= '0;
      head_valid <= 1'b0;
    end else begin
      if (push_take) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (read) begin
        read_ptr <= read_ptr + 1'b1;
      end
      stored <= stored + CountW'(push_take) - CountW'(read);
      if (read) begin
        head_valid <= 1'b1;
      end else if (pop_take) begin
        head_valid <= 1'b0;
      end
    end
  end

  idl_ram_1r1w #(
      .WIDTH(ReqW),
      .DEPTH(DEPTH)
  ) u_store (
      .clk    (clk),
      .powered(1'b1),
      .ren    (read),
      .raddr  (read_ptr),
      .rdata  (head),
      .wen    (push_take),
      .waddr  (write_ptr),
      .wdata  (push.req)
  );

endmodule
