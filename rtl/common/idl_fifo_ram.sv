module idl_fifo_ram #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8,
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

  // The two output registers hold the oldest entries and the ram the rest. The ram keeps one word
  // more than it can ever hold, so a read never meets the write of the same cycle.
  localparam int unsigned Slots = 2;
  localparam int unsigned RamDepth = DEPTH - Slots + 1;
  localparam int unsigned PtrW = $clog2(RamDepth);
  localparam int unsigned RamCountW = $clog2(RamDepth + 1);

  if (DEPTH <= Slots) begin : g_depth_check
    $error("idl_fifo_ram needs a depth above %0d", Slots);
  end

  // output registers
  logic [WIDTH-1:0] head_q;
  logic [WIDTH-1:0] second_q;
  logic head_valid;
  logic second_valid;

  // ram side
  logic [PtrW-1:0] read_ptr;
  logic [PtrW-1:0] write_ptr;
  logic [RamCountW-1:0] ram_count;
  logic read_pending;
  logic ram_read;
  logic ram_write;
  logic [WIDTH-1:0] ram_rdata;

  // placement
  // Kept entries stay ahead of the word that the ram returns, which stays ahead of a new entry.
  // A new entry skips the ram only when the ram is empty and the registers have room for it.
  logic [1:0] kept;
  logic [1:0] filled;
  logic bypass;
  logic [WIDTH-1:0] first_in;

  assign kept = 2'(head_valid) + 2'(second_valid) - 2'(pop);
  assign filled = kept + 2'(read_pending);
  assign bypass = push && (ram_count == '0) && (filled < 2'(Slots));
  assign ram_write = push && !bypass;
  assign ram_read = (ram_count != '0) && (filled < 2'(Slots));
  assign first_in = read_pending ? ram_rdata : push_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid   <= 1'b0;
      second_valid <= 1'b0;
      read_pending <= 1'b0;
      read_ptr     <= '0;
      write_ptr    <= '0;
      ram_count    <= '0;
      count        <= '0;
    end else begin
      head_valid <= (filled + 2'(bypass)) != 2'd0;
      second_valid <= (filled + 2'(bypass)) == 2'(Slots);
      read_pending <= ram_read;
      if (ram_read) begin
        read_ptr <= (read_ptr == PtrW'(RamDepth - 1)) ? '0 : read_ptr + 1'b1;
      end
      if (ram_write) begin
        write_ptr <= (write_ptr == PtrW'(RamDepth - 1)) ? '0 : write_ptr + 1'b1;
      end
      ram_count <= ram_count + RamCountW'(ram_write) - RamCountW'(ram_read);
      count <= count + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop || !head_valid) begin
      head_q <= (kept != 2'd0) ? second_q : first_in;
    end
    if (kept == 2'd0) begin
      second_q <= push_data;
    end else if (pop || !second_valid) begin
      second_q <= first_in;
    end
  end

  // The slice holds its reset while its supply is off, and the ram is read only at words written
  // since reset, so the ram needs no power input of its own.
  idl_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(RamDepth)
  ) u_ram (
      .clk    (clk),
      .powered(1'b1),
      .ren    (ram_read),
      .raddr  (read_ptr),
      .rdata  (ram_rdata),
      .wen    (ram_write),
      .waddr  (write_ptr),
      .wdata  (push_data)
  );

  assign pop_data = head_q;
  assign full = (count == CountW'(DEPTH));
  assign empty = (count == '0);

endmodule
