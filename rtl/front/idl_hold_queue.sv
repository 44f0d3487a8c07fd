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

    // the entry behind the head, offered while the crossbar pops the head
    output logic      next_valid,
    output line_req_t next_req,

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
  logic head_valid_next;
  logic read_valid_next;
  logic any_valid;
  logic both_valid;
  logic head_load;
  logic [ReqW-1:0] head;
  logic read_valid;
  logic [ReqW-1:0] read_data;
  logic [PtrW-1:0] write_ptr;
  logic [PtrW-1:0] read_ptr;
  logic [CountW-1:0] stored;
  logic [CountW-1:0] count;

  // The oldest two entries sit in the head register and in the read port's output register, so
  // the crossbar can take the second while it pops the first. The read port refills as soon as
  // its entry moves to the head or leaves, and the head is the output register itself while the
  // head register is empty, so a lone entry is offered one cycle after its read.
  assign count = stored + CountW'(head_valid) + CountW'(read_valid);
  assign full = (count == CountW'(DEPTH));
  assign empty = (count == '0);
  assign read = (stored != '0) && (!read_valid || !head_valid || pop_take);
  assign head_load = read_valid && (head_valid ? pop_take : !pop_take);

  assign push.ready = rst_n && !full;
  assign push_take = push.valid && push.ready;
  assign head_valid_next = head_load || (head_valid && !pop_take);
  assign read_valid_next = read || (read_valid && head_valid && !pop_take);

  // The valids leave from flops of their own, because head_valid also selects the whole request
  // and its buffer tree would otherwise lie on the way to the crossbar's grant logic.
  assign pop.valid = rst_n && flipped && any_valid;
  assign pop.req = line_req_t'(head_valid ? head : read_data);
  assign pop_take = pop.valid && pop.ready;
  assign next_valid = rst_n && flipped && both_valid;
  assign next_req = line_req_t'(read_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      stored     <= '0;
      head_valid <= 1'b0;
      read_valid <= 1'b0;
      any_valid  <= 1'b0;
      both_valid <= 1'b0;
    end else begin
      if (push_take) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (read) begin
        read_ptr <= read_ptr + 1'b1;
      end
      stored <= stored + CountW'(push_take) - CountW'(read);
      head_valid <= head_valid_next;
      read_valid <= read_valid_next;
      any_valid <= head_valid_next || read_valid_next;
      both_valid <= head_valid_next && read_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head <= read_data;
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
      .rdata  (read_data),
      .wen    (push_take),
      .waddr  (write_ptr),
      .wdata  (push.req)
  );

endmodule
