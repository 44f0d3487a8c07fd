module idl_fifo_ram_chk #(
    parameter  int unsigned DEPTH     = 8,
    parameter  int unsigned RAM_DEPTH = 7,
    localparam int unsigned CountW    = $clog2(DEPTH + 1),
    localparam int unsigned PtrW      = $clog2(RAM_DEPTH),
    localparam int unsigned RamCountW = $clog2(RAM_DEPTH + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 push,
    input logic                 full,
    input logic                 pop,
    input logic                 empty,
    input logic [   CountW-1:0] count,
    input logic                 head_valid,
    input logic                 second_valid,
    input logic                 read_pending,
    input logic [RamCountW-1:0] ram_count,
    input logic                 ram_read,
    input logic                 ram_write,
    input logic [     PtrW-1:0] read_ptr,
    input logic [     PtrW-1:0] write_ptr
);

  // handshakes
  fifo_legal :
  assert property (@(posedge clk) disable iff (!rst_n) (!push || !full || pop) && (!pop || !empty))
  else
    $error(
        "fifo_ram:%s%s",
        $sampled(push && full && !pop) ? " overflow" : "",
        $sampled(pop && empty) ? " underflow" : ""
    );

  count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

  // every entry sits in one place: the registers, the read under way or the ram
  count_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) == 32'(head_valid) + 32'(second_valid) + 32'(read_pending) + 32'(ram_count));

  // the head register holds an entry whenever the fifo is not empty
  head_ready :
  assert property (@(posedge clk) disable iff (!rst_n) empty == !head_valid);

  second_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) !second_valid || head_valid);

  // A ram entry waits only while both registers are taken or on their way, so that a pop never finds
  // the head register empty.
  ram_behind_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ram_count == '0) || (32'(head_valid) + 32'(second_valid) + 32'(read_pending) == 2));

  ram_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ram_count) < RAM_DEPTH);

  ram_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_read || (ram_count != '0));

  // the ram returns the old word when one address is read and written in one cycle
  ram_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_read && ram_write && (read_ptr == write_ptr)));

endmodule

bind idl_fifo_ram idl_fifo_ram_chk #(
    .DEPTH    (DEPTH),
    .RAM_DEPTH(RamDepth)
) u_fifo_ram_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .push        (push),
    .full        (full),
    .pop         (pop),
    .empty       (empty),
    .count       (count),
    .head_valid  (head_valid),
    .second_valid(second_valid),
    .read_pending(read_pending),
    .ram_count   (ram_count),
    .ram_read    (ram_read),
    .ram_write   (ram_write),
    .read_ptr    (read_ptr),
    .write_ptr   (write_ptr)
);
