module idl_atomic
  import idl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // operation on one line
    input logic         in_valid,
    input line_data_t   in_line,
    input atomic_desc_t in_desc,
    input line_data_t   in_data,

    // result, ATOMIC_LATENCY cycles after the operation
    output logic       out_valid,
    output line_data_t out_line,
    output line_mask_t out_mask,
    output line_data_t out_old_line
);

  localparam int unsigned ValueW = 128;
  localparam int unsigned ValueBytes = ValueW / 8;
  localparam int unsigned NumberW = 64;
  localparam int unsigned HalfW = NumberW / 2;
  localparam int unsigned NumberSizeW = 2;

  typedef logic [ValueW-1:0] value_t;
  typedef logic [NumberW-1:0] number_t;
  typedef logic [HalfW-1:0] half_t;
  typedef logic [NumberSizeW-1:0] number_size_t;

  typedef enum logic [1:0] {
    KIND_ARITH   = 2'd0,
    KIND_SWAP    = 2'd1,
    KIND_COMPARE = 2'd2
  } kind_e;

  // Reverses the low 2**size bytes, which turns a big-endian value into a number and back. The
  // bytes above them come out zero.
  function automatic number_t swap_bytes(number_t value, number_size_t size);
    number_t reversed;
    for (int byte_idx = 0; byte_idx < NumberW / 8; byte_idx++) begin
      reversed[byte_idx*8+:8] = value[(NumberW/8-1-byte_idx)*8+:8];
    end
    return reversed >> (NumberW - (8 << size));
  endfunction

  // value as a 64-bit number, sign- or zero-extended from 2**size bytes
  function automatic number_t to_number(number_t raw, number_size_t size, logic big,
                                        logic signed_op);
    number_t ordered;
    number_t result;
    logic sign;
    ordered = big ? swap_bytes(raw, size) : raw;
    case (size)
      2'd0: sign = ordered[7];
      2'd1: sign = ordered[15];
      2'd2: sign = ordered[31];
      default: sign = ordered[63];
    endcase
    sign = sign && signed_op;
    case (size)
      2'd0: result = {{(NumberW - 8) {sign}}, ordered[7:0]};
      2'd1: result = {{(NumberW - 16) {sign}}, ordered[15:0]};
      2'd2: result = {{(NumberW - 32) {sign}}, ordered[31:0]};
      default: result = ordered;
    endcase
    return result;
  endfunction

  // decode
  kind_e                       in_kind;
  logic                        in_signed;
  logic                        in_big;
  logic       [AXI_SIZE_W-1:0] in_value_size;
  logic       [  OFFSET_W-1:0] in_swap_offset;
  line_mask_t                  in_mask;
  value_t                      in_old_value;
  value_t                      in_operand;
  value_t                      in_swap_value;
  logic       [ValueBytes-1:0] in_value_bytes;

  always_comb begin
    if (in_desc.atop == ATOP_COMPARE) begin
      in_kind = KIND_COMPARE;
    end else if (in_desc.atop == ATOP_SWAP) begin
      in_kind = KIND_SWAP;
    end else begin
      in_kind = KIND_ARITH;
    end
  end

  assign in_signed = (in_desc.atop[2:0] == AOP_SMAX) || (in_desc.atop[2:0] == AOP_SMIN);
  assign in_big = (in_kind == KIND_ARITH) && in_desc.atop[3];
  assign in_value_size = atomic_value_size(in_desc);
  assign in_mask = atomic_value_mask(in_desc);
  assign in_swap_offset = in_desc.offset ^ (OFFSET_W'(1) << in_value_size);

  // operands, lowest address in byte 0
  assign in_old_value = ValueW'(in_line >> {in_desc.offset, 3'b000});
  assign in_operand = ValueW'(in_data >> {in_desc.offset, 3'b000});
  assign in_swap_value = ValueW'(in_data >> {in_swap_offset, 3'b000});

  always_comb begin
    for (int byte_idx = 0; byte_idx < ValueBytes; byte_idx++) begin
      in_value_bytes[byte_idx] = (byte_idx >> in_value_size) == 0;
    end
  end

  // stage 1: operands in place
  logic                          s1_valid;
  kind_e                         s1_kind;
  atomic_op_e                    s1_op;
  logic                          s1_big;
  number_size_t                  s1_size;
  logic         [  OFFSET_W-1:0] s1_offset;
  line_mask_t                    s1_mask;
  logic         [ValueBytes-1:0] s1_value_bytes;
  value_t                        s1_old_value;
  value_t                        s1_operand;
  value_t                        s1_swap_value;
  number_t                       s1_old_number;
  number_t                       s1_operand_number;
  line_data_t                    s1_line;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_kind <= in_kind;
      s1_op <= atomic_op_e'(in_desc.atop[2:0]);
      s1_big <= in_big;
      s1_size <= NumberSizeW'(in_value_size);
      s1_offset <= in_desc.offset;
      s1_mask <= in_mask;
      s1_value_bytes <= in_value_bytes;
      s1_old_value <= in_old_value;
      s1_operand <= in_operand;
      s1_swap_value <= in_swap_value;
      s1_old_number <= to_number(
          in_old_value[NumberW-1:0], NumberSizeW'(in_value_size), in_big, in_signed
      );
      s1_operand_number <= to_number(
          in_operand[NumberW-1:0], NumberSizeW'(in_value_size), in_big, in_signed
      );
      s1_line <= in_line;
    end
  end

  // low half of the sum and the magnitude compare, and the compare value
  logic [       HalfW:0] s1_low_sum;
  logic                  s1_low_less;
  logic [ValueBytes-1:0] s1_byte_equal;
  logic                  s1_match;

  assign s1_low_sum  = {1'b0, s1_old_number[HalfW-1:0]} + {1'b0, s1_operand_number[HalfW-1:0]};
  assign s1_low_less = s1_old_number[HalfW-1:0] < s1_operand_number[HalfW-1:0];

  always_comb begin
    for (int byte_idx = 0; byte_idx < ValueBytes; byte_idx++) begin
      s1_byte_equal[byte_idx] = s1_old_value[byte_idx*8+:8] == s1_operand[byte_idx*8+:8];
    end
  end

  assign s1_match = &(s1_byte_equal | ~s1_value_bytes);

  // stage 2: high half and selection
  logic                        s2_valid;
  kind_e                       s2_kind;
  atomic_op_e                  s2_op;
  logic                        s2_big;
  number_size_t                s2_size;
  logic         [OFFSET_W-1:0] s2_offset;
  line_mask_t                  s2_mask;
  logic                        s2_match;
  value_t                      s2_swap_value;
  number_t                     s2_old_number;
  number_t                     s2_operand_number;
  logic         [   HalfW-1:0] s2_low_sum;
  logic                        s2_carry;
  logic                        s2_low_less;
  line_data_t                  s2_line;

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_kind <= s1_kind;
      s2_op <= s1_op;
      s2_big <= s1_big;
      s2_size <= s1_size;
      s2_offset <= s1_offset;
      s2_mask <= s1_mask;
      s2_match <= s1_match;
      s2_swap_value <= s1_swap_value;
      s2_old_number <= s1_old_number;
      s2_operand_number <= s1_operand_number;
      s2_low_sum <= s1_low_sum[HalfW-1:0];
      s2_carry <= s1_low_sum[HalfW];
      s2_low_less <= s1_low_less;
      s2_line <= s1_line;
    end
  end

  half_t   s2_old_high;
  half_t   s2_operand_high;
  half_t   s2_high_sum;
  logic    s2_high_less;
  logic    s2_old_less;
  number_t s2_result;

  assign s2_old_high = s2_old_number[NumberW-1:HalfW];
  assign s2_operand_high = s2_operand_number[NumberW-1:HalfW];
  assign s2_high_sum = s2_old_high + s2_operand_high + HalfW'(s2_carry);

  // Both operands were extended to 64 bits by the operation's signedness, so one 64-bit compare
  // serves every size. Flipping the top bits makes the unsigned compare a signed one.
  always_comb begin
    if (s2_op == AOP_SMAX || s2_op == AOP_SMIN) begin
      s2_high_less = {!s2_old_high[HalfW-1], s2_old_high[HalfW-2:0]} <
          {!s2_operand_high[HalfW-1], s2_operand_high[HalfW-2:0]};
    end else begin
      s2_high_less = s2_old_high < s2_operand_high;
    end
  end

  assign s2_old_less = s2_high_less || ((s2_old_high == s2_operand_high) && s2_low_less);

  always_comb begin
    if (s2_kind == KIND_SWAP) begin
      s2_result = s2_operand_number;
    end else begin
      case (s2_op)
        AOP_ADD: s2_result = {s2_high_sum, s2_low_sum};
        AOP_CLR: s2_result = s2_old_number & ~s2_operand_number;
        AOP_EOR: s2_result = s2_old_number ^ s2_operand_number;
        AOP_SET: s2_result = s2_old_number | s2_operand_number;
        AOP_SMAX, AOP_UMAX: s2_result = s2_old_less ? s2_operand_number : s2_old_number;
        default: s2_result = s2_old_less ? s2_old_number : s2_operand_number;
      endcase
    end
  end

  // stage 3: new value back into the line
  logic                        s3_valid;
  logic                        s3_compare;
  logic                        s3_big;
  number_size_t                s3_size;
  logic         [OFFSET_W-1:0] s3_offset;
  line_mask_t                  s3_mask;
  value_t                      s3_value;
  line_data_t                  s3_line;

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_compare <= (s2_kind == KIND_COMPARE);
      s3_big <= s2_big;
      s3_size <= s2_size;
      s3_offset <= s2_offset;
      s3_mask <= ((s2_kind != KIND_COMPARE) || s2_match) ? s2_mask : '0;
      s3_value <= (s2_kind == KIND_COMPARE) ? s2_swap_value : ValueW'(s2_result);
      s3_line <= s2_line;
    end
  end

  value_t     s3_stored;
  line_data_t s3_placed;

  assign s3_stored = s3_compare ? s3_value : ValueW'(s3_big ? swap_bytes(
      s3_value[NumberW-1:0], s3_size
  ) : s3_value[NumberW-1:0]);
  assign s3_placed = LINE_W'(s3_stored) << {s3_offset, 3'b000};

  always_comb begin
    for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
      out_line[byte_idx*8+:8] = s3_mask[byte_idx] ? s3_placed[byte_idx*8+:8] :
          s3_line[byte_idx*8+:8];
    end
  end

  assign out_valid = s3_valid;
  assign out_mask = s3_mask;
  assign out_old_line = s3_line;

  // stage valids
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

endmodule
