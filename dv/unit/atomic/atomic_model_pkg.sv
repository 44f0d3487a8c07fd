// The value at the address is read as an integer of its own size and endianness, computed on in
// integer arithmetic and stored back byte by byte.
package atomic_model_pkg;

  localparam int MODEL_LINE_BYTES = 64;

  typedef logic [MODEL_LINE_BYTES*8-1:0] line_t;
  typedef logic [MODEL_LINE_BYTES-1:0] mask_t;

  typedef struct {
    line_t new_line;
    mask_t written;
  } result_t;

  // n bytes from the line at offset as an unsigned integer
  function automatic longint unsigned get_value(line_t line, int offset, int bytes, bit big);
    longint unsigned value = 0;
    for (int index = 0; index < bytes; index++) begin
      longint unsigned byte_value = longint'(line[(offset+index)*8+:8]);
      if (big) value |= byte_value << (8 * (bytes - 1 - index));
      else value |= byte_value << (8 * index);
    end
    return value;
  endfunction

  function automatic void put_value(ref line_t line, input int offset, input int bytes,
                                    input bit big, input longint unsigned value);
    for (int index = 0; index < bytes; index++) begin
      int shift = big ? 8 * (bytes - 1 - index) : 8 * index;
      line[(offset+index)*8+:8] = 8'(value >> shift);
    end
  endfunction

  function automatic longint as_signed(longint unsigned value, int bytes);
    int spare = 64 - 8 * bytes;
    return longint'(value << spare) >>> spare;
  endfunction

  function automatic longint unsigned width_mask(int bytes);
    return (bytes == 8) ? 64'hffff_ffff_ffff_ffff : ((64'd1 << (8 * bytes)) - 1);
  endfunction

  // atop as on AWATOP, size as on AWSIZE, offset the address within the line, data the W beat
  // bytes placed at their line positions
  function automatic result_t apply(line_t line, logic [5:0] atop, int size, int offset,
                                    line_t data);
    result_t result;
    result.new_line = line;
    result.written  = '0;

    if (atop == 6'b110001) begin
      // AtomicCompare: compare value at the address, swap value in the other half
      int total = 1 << size;
      int half = total / 2;
      int base = offset - (offset % total);
      int swap_at = (offset == base) ? base + half : base;
      bit equal = 1;
      for (int index = 0; index < half; index++) begin
        if (line[(offset+index)*8+:8] !== data[(offset+index)*8+:8]) equal = 0;
      end
      if (equal) begin
        for (int index = 0; index < half; index++) begin
          result.new_line[(offset+index)*8+:8] = data[(swap_at+index)*8+:8];
          result.written[offset+index] = 1'b1;
        end
      end
    end else begin
      int bytes = 1 << size;
      bit big = (atop[5:4] != 2'b11) && atop[3];
      longint unsigned old_value = get_value(line, offset, bytes, big);
      longint unsigned operand = get_value(data, offset, bytes, big);
      longint unsigned mask = width_mask(bytes);
      longint unsigned value;
      if (atop == 6'b110000) begin
        value = operand;
      end else begin
        case (atop[2:0])
          3'd0: value = (old_value + operand) & mask;
          3'd1: value = old_value & ~operand;
          3'd2: value = old_value ^ operand;
          3'd3: value = old_value | operand;
          3'd4:
          value = (as_signed(old_value, bytes) > as_signed(operand, bytes)) ? old_value : operand;
          3'd5:
          value = (as_signed(old_value, bytes) < as_signed(operand, bytes)) ? old_value : operand;
          3'd6: value = (old_value > operand) ? old_value : operand;
          default: value = (old_value < operand) ? old_value : operand;
        endcase
      end
      put_value(result.new_line, offset, bytes, big, value);
      for (int index = 0; index < bytes; index++) begin
        result.written[offset+index] = 1'b1;
      end
    end
    return result;
  endfunction

endpackage
