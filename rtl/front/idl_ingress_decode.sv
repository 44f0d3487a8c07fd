module idl_ingress_decode
  import idl_pkg::*;
#(
    localparam int unsigned WrapOffsW  = 9,
    localparam int unsigned WrapLinesW = WrapOffsW - OFFSET_W
) (
    input  logic [   OFFSET_W-1:0] offset,
    input  logic [  AXI_LEN_W-1:0] len,
    input  logic [ AXI_SIZE_W-1:0] size,
    input  logic [AXI_BURST_W-1:0] burst,
    output logic                   error,
    output logic                   wrap,
    output logic [  WrapOffsW-1:0] wrap_mask,
    output logic                   keep_first,
    output logic [  AXI_LEN_W-1:0] line_count,
    output logic [ WrapLinesW-1:0] wrap_lines
);

  // largest legal beat is 32 bytes, and a burst spans up to 256 of them
  localparam int unsigned MaxSize = 5;
  localparam int unsigned SPAN_W = AXI_LEN_W + MaxSize + 1;

  logic [OFFSET_W-1:0] step_mask;
  logic [OFFSET_W-1:0] aligned_offset;
  logic [SPAN_W-1:0] span;
  logic [SPAN_W-1:0] container;
  logic [SPAN_W-1:0] incr_end;
  logic size_ok;
  logic wrap_len_ok;
  logic wrap_align_ok;
  logic multi_line;

  // bytes per beat minus one, only meaningful for legal sizes
  assign step_mask = size_ok ? OFFSET_W'(((OFFSET_W + 1)'(1) << size) - 1'b1) : '1;
  assign size_ok = (size <= AXI_SIZE_W'(MaxSize));

  assign span = SPAN_W'(len) << (size_ok ? size : '0);
  assign container = (SPAN_W'(len) + SPAN_W'(1)) << (size_ok ? size : '0);
  assign aligned_offset = offset & ~step_mask;
  assign incr_end = SPAN_W'(aligned_offset) + span;

  assign wrap_len_ok = (len == AXI_LEN_W'(1)) || (len == AXI_LEN_W'(3)) || (len == AXI_LEN_W'(7)) ||
      (len == AXI_LEN_W'(15));
  assign wrap_align_ok = ((offset & step_mask) == '0);
  assign multi_line = (container > SPAN_W'(LINE_BYTES));

  always_comb begin
    wrap  = (burst == BURST_WRAP);
    error = !size_ok;
    unique case (burst)
      BURST_INCR: ;
      BURST_WRAP: error = error || !wrap_len_ok || !wrap_align_ok;
      default:    error = 1'b1;
    endcase

    if (wrap) begin
      wrap_mask  = WrapOffsW'(container - SPAN_W'(1));
      wrap_lines = multi_line ? WrapLinesW'(container[SPAN_W-1:OFFSET_W] - 1'b1) : '0;
      line_count = AXI_LEN_W'(wrap_lines);
      keep_first = multi_line && (offset != '0);
    end else begin
      wrap_mask  = '1;
      wrap_lines = '0;
      line_count = AXI_LEN_W'(incr_end >> OFFSET_W);
      keep_first = 1'b0;
    end
  end

endmodule
