module idl_regs_chk
  import idl_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        running,
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic       [APB_ADDR_W-1:0] paddr,
    input logic       [APB_DATA_W-1:0] pwdata,
    input logic       [           3:0] pstrb,
    input logic       [APB_DATA_W-1:0] prdata,
    input logic                        pready,
    input logic                        pslverr,
    input logic                        irq,
    input logic       [           6:0] irq_status,
    input logic       [           6:0] irq_enable,
    input logic                        err_valid,
    input logic                        err_valid_kept,
    input line_addr_t                  err_line
);

  // master side of the protocol
  access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> $past(psel && !penable));

  setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // slave side
  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !pready);

  ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> pready);

  error_in_access_only :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);

  data_in_access_only :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && penable) |-> prdata == '0);

  irq_from_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  error_log_held :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid_kept |=> err_valid && $stable(
      err_line
  ));

endmodule

bind idl_regs idl_regs_chk u_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .running       (running),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq),
    .irq_status    (irq_status),
    .irq_enable    (irq_enable),
    .err_valid     (err_valid),
    .err_valid_kept(err_valid_kept),
    .err_line      (err_line)
);
