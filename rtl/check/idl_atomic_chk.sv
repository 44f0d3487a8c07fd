module idl_atomic_chk
  import idl_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         in_valid,
    input atomic_desc_t in_desc,
    input logic         out_valid,
    input line_data_t   out_line,
    input line_mask_t   out_mask,
    input line_data_t   out_old_line
);

  logic                  in_arith;
  logic [AXI_SIZE_W-1:0] value_size;
  logic [  OFFSET_W-1:0] misalign;

  assign in_arith = (in_desc.atop[AXI_ATOP_W-1-:2] == ATOP_STORE) ||
      (in_desc.atop[AXI_ATOP_W-1-:2] == ATOP_LOAD);
  assign value_size = atomic_value_size(in_desc);
  assign misalign = in_desc.offset & ~(OFFSET_W'('1) << value_size);

  // legal operations only, the ingress answers the others
  in_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid));

  in_legal_operation :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_arith || (in_desc.atop == ATOP_SWAP) || (in_desc.atop == ATOP_COMPARE));

  in_legal_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> (in_desc.atop == ATOP_COMPARE) ? (in_desc.size >= 3'd1 && in_desc.size <= 3'd5) :
      (in_desc.size <= 3'd3));

  in_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> misalign == '0);

  // fixed latency, one result per operation
  // The history restarts at reset, so operations sampled during reset are never expected.
  logic [ATOMIC_LATENCY-1:0] in_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_history <= '0;
    end else begin
      in_history <= {in_history[ATOMIC_LATENCY-2:0], in_valid};
    end
  end

  out_after_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == in_history[ATOMIC_LATENCY-1]);

  // only the value at the address changes
  logic [LINE_BYTES-1:0] unchanged_differs;

  always_comb begin
    for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
      unchanged_differs[byte_idx] = !out_mask[byte_idx] &&
          (out_line[byte_idx*8+:8] != out_old_line[byte_idx*8+:8]);
    end
  end

  only_value_written :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> unchanged_differs == '0);

  written_bytes_of_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out_mask == '0) || ($countones(
      out_mask
  ) inside {1, 2, 4, 8, 16}));

endmodule

bind idl_atomic idl_atomic_chk u_atomic_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_desc     (in_desc),
    .out_valid   (out_valid),
    .out_line    (out_line),
    .out_mask    (out_mask),
    .out_old_line(out_old_line)
);
