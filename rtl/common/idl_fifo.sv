module idl_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push,
    input  logic [ WIDTH-1:0] push_data,
    output logic              full,
    input  logic              pop,
    output logic [ WIDTH-1:0] pop_data,
    output logic              empty,
    output logic [CountW-1:0] count
);

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] slots[DEPTH];
  logic [PtrW-1:0] head;
  logic [PtrW-1:0] tail;

  assign full = (count == CountW'(DEPTH));
  assign empty = (count == '0);
  // A depth that is not a power of two reads through an and-or select, so that no read index can pass
  // the last slot.
  if ((2 ** PtrW) == DEPTH) begin : g_read_index
    assign pop_data = slots[head];
  end else begin : g_read_select
    always_comb begin
      pop_data = '0;
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        pop_data |= slots[slot] & {WIDTH{head == PtrW'(slot)}};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (push) begin
        tail <= (tail == PtrW'(DEPTH - 1)) ? '0 : tail + 1'b1;
      end
      if (pop) begin
        head <= (head == PtrW'(DEPTH - 1)) ? '0 : head + 1'b1;
      end
      count <= count + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      slots[tail] <= push_data;
    end
  end

endmodule
