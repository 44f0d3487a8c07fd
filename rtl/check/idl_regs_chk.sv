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
    input logic       [           7:0] irq_status,
    input logic       [           7:0] irq_enable,
    input logic                        irq_status_write,
    input logic       [           7:0] write_bits,
    input logic                        err_valid,
    input logic                        err_overflow,
    input line_addr_t                  err_line,
    input logic       [           2:0] err_type,
    input logic                        err_info_write,
    input logic                        cmd_write,
    input logic                        walk_write,
    input logic                        cmd_strobe,
    input logic                        walk_strobe,
    input logic                        cmd_local_refused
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

  // interrupt
  irq_from_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  // write-one-to-clear status
  logic       last_rst_n;
  logic [7:0] last_status;
  logic [7:0] last_clear;

  always_ff @(posedge clk) begin
    last_rst_n  <= rst_n;
    last_status <= irq_status;
    last_clear  <= irq_status_write ? write_bits & pwdata[7:0] : '0;
  end

  status_cleared_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_rst_n |-> (last_status & ~irq_status & ~last_clear) == '0);

  // error log
  error_log_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid && !(err_info_write && write_bits[0] && pwdata[0]) |=> err_valid && $stable(
      err_line
  ) && $stable(
      err_type
  ));

  overflow_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) err_overflow |-> err_valid);

  // command strobes, one cycle per full-strobe write
  cmd_strobe_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_strobe || cmd_local_refused |-> $past(
      cmd_write || walk_write
  ));

  walk_strobe_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) walk_strobe |-> $past(walk_write));

  strobes_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_strobe || walk_strobe |=> !cmd_strobe && !walk_strobe);

  strobe_needs_all_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_write || walk_write |-> pstrb == 4'hF);

endmodule

bind idl_regs idl_regs_chk u_regs_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .running          (running),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .irq              (irq),
    .irq_status       (irq_status),
    .irq_enable       (irq_enable),
    .irq_status_write (irq_status_write),
    .write_bits       (write_bits[7:0]),
    .err_valid        (err_valid),
    .err_overflow     (err_overflow),
    .err_line         (err_line),
    .err_type         (err_type),
    .err_info_write   (err_info_write),
    .cmd_write        (cmd_write),
    .walk_write       (walk_write),
    .cmd_strobe       (cmd_strobe),
    .walk_strobe      (walk_strobe),
    .cmd_local_refused(cmd_local_refused)
);
