module tb_atomic;
  import idl_pkg::*;
  import atomic_model_pkg::*;

  localparam int unsigned VARIANTS = 6;
  localparam int unsigned RANDOM_OPERATIONS = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned checks;
  int unsigned failures;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // design under test
  logic         in_valid;
  line_data_t   in_line;
  atomic_desc_t in_desc;
  line_data_t   in_data;
  logic         out_valid;
  line_data_t   out_line;
  line_mask_t   out_mask;
  line_data_t   out_old_line;

  idl_atomic dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_line     (in_line),
      .in_desc     (in_desc),
      .in_data     (in_data),
      .out_valid   (out_valid),
      .out_line    (out_line),
      .out_mask    (out_mask),
      .out_old_line(out_old_line)
  );

  // expectations in issue order
  typedef struct {
    int unsigned id;
    line_t old_line;
    result_t result;
    string name;
  } expect_t;

  expect_t expected[$];
  int unsigned next_id;
  int unsigned seen_results;
  int unsigned seen_back_to_back;
  int unsigned seen_compare_match;
  int unsigned seen_compare_miss;
  int unsigned seen_ops[string];

  function automatic line_t random_line();
    line_t line;
    for (int chunk = 0; chunk < LINE_BYTES / 4; chunk++) begin
      line[chunk*32+:32] = $urandom;
    end
    return line;
  endfunction

  // integers near the sign and carry boundaries of a width
  function automatic longint unsigned boundary_value(int bytes);
    longint unsigned mask = width_mask(bytes);
    longint unsigned top = 64'd1 << (8 * bytes - 1);
    case ($urandom_range(
        11
    ))
      0: return 0;
      1: return 1;
      2: return mask;
      3: return mask - 1;
      4: return top;
      5: return top - 1;
      6: return top + 1;
      7: return {$urandom, $urandom} & (top - 1);
      8: return ({$urandom, $urandom} | top) & mask;
      default: return {$urandom, $urandom} & mask;
    endcase
  endfunction

  function automatic string op_name(logic [5:0] atop);
    string names[8] = '{"add", "clr", "eor", "set", "smax", "smin", "umax", "umin"};
    if (atop == ATOP_SWAP) return "swap";
    if (atop == ATOP_COMPARE) return "compare";
    return $sformatf(
        "%s_%s_%s",
        (atop[5:4] == ATOP_STORE) ? "store" : "load",
        names[atop[2:0]],
        atop[3] ? "be" : "le"
    );
  endfunction

  // one operation, with operands drawn for its kind
  task automatic issue(input logic [5:0] atop, input int size, input int offset);
    line_t line;
    line_t data;
    expect_t entry;
    int bytes;
    bit big;

    line = random_line();
    data = random_line();
    if (atop == ATOP_COMPARE) begin
      // the compare value matches the line in about half the cases
      bytes = (1 << size) / 2;
      if ($urandom_range(1) == 0) begin
        for (int index = 0; index < bytes; index++) begin
          data[(offset+index)*8+:8] = line[(offset+index)*8+:8];
        end
        if ($urandom_range(3) == 0) begin
          data[(offset+$urandom_range(bytes-1))*8+$urandom_range(7)] ^= 1'b1;
        end
      end
    end else begin
      bytes = 1 << size;
      big   = (atop != ATOP_SWAP) && atop[3];
      put_value(line, offset, bytes, big, boundary_value(bytes));
      put_value(data, offset, bytes, big, boundary_value(bytes));
      if ($urandom_range(7) == 0) begin
        put_value(data, offset, bytes, big, get_value(line, offset, bytes, big));
      end
    end

    entry.id = next_id++;
    entry.old_line = line;
    entry.result = apply(line, atop, size, offset, data);
    entry.name = $sformatf("%s size %0d offset %0d", op_name(atop), size, offset);
    expected.push_back(entry);
    if (seen_ops.exists(op_name(atop))) seen_ops[op_name(atop)]++;
    else seen_ops[op_name(atop)] = 1;

    in_valid = 1'b1;
    in_line = line;
    in_data = data;
    in_desc.atop = atop;
    in_desc.size = AXI_SIZE_W'(size);
    in_desc.offset = OFFSET_W'(offset);
    @(negedge clk);
    in_valid = 1'b0;
    in_desc  = atomic_desc_t'($urandom);
    in_line  = random_line();
    in_data  = random_line();
  endtask

  // every operation, size, endianness and aligned offset
  task automatic sweep(input bit gaps);
    logic [5:0] atop;
    for (int variant = 0; variant < VARIANTS; variant++) begin
      for (int kind = 0; kind < 2; kind++) begin
        for (int big = 0; big < 2; big++) begin
          for (int op = 0; op < 8; op++) begin
            atop = {(kind == 0) ? ATOP_STORE : ATOP_LOAD, 1'(big), 3'(op)};
            for (int size = 0; size < 4; size++) begin
              for (int offset = 0; offset < LINE_BYTES; offset += (1 << size)) begin
                issue(atop, size, offset);
                if (gaps && $urandom_range(5) == 0) begin
                  repeat ($urandom_range(1, 3)) @(negedge clk);
                end
              end
            end
          end
        end
      end
      for (int size = 0; size < 4; size++) begin
        for (int offset = 0; offset < LINE_BYTES; offset += (1 << size)) begin
          issue(ATOP_SWAP, size, offset);
        end
      end
      for (int size = 1; size < 6; size++) begin
        for (int offset = 0; offset < LINE_BYTES; offset += (1 << (size - 1))) begin
          issue(ATOP_COMPARE, size, offset);
        end
      end
    end
  endtask

  task automatic random_operations(input int unsigned count);
    logic [5:0] atop;
    int size;
    for (int unsigned index = 0; index < count; index++) begin
      case ($urandom_range(
          3
      ))
        0: begin
          atop = ATOP_COMPARE;
          size = $urandom_range(1, 5);
        end
        1: begin
          atop = ATOP_SWAP;
          size = $urandom_range(3);
        end
        default: begin
          atop = {($urandom_range(1) == 0) ? ATOP_STORE : ATOP_LOAD, 4'($urandom)};
          size = $urandom_range(3);
        end
      endcase
      issue(atop, size, $urandom_range(LINE_BYTES - 1
            ) & ~((atop == ATOP_COMPARE ? (1 << (size - 1)) : (1 << size)) - 1));
      if ($urandom_range(9) == 0) begin
        repeat ($urandom_range(1, 4)) @(negedge clk);
      end
    end
  endtask

  task automatic drain();
    while (expected.size() != 0) @(negedge clk);
    repeat (ATOMIC_LATENCY + 2) @(negedge clk);
  endtask

  // results, in issue order
  logic last_in_valid;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
    if (rst_n && in_valid && last_in_valid) begin
      seen_back_to_back++;
    end
    last_in_valid = rst_n && in_valid;
    if (rst_n && out_valid) begin
      check(expected.size() != 0, "result without an operation");
      if (expected.size() != 0) begin
        expect_t entry;
        entry = expected.pop_front();
        seen_results++;
        check(out_old_line == entry.old_line, $sformatf(
              "%0d %s: original line", entry.id, entry.name));
        check(out_mask == entry.result.written, $sformatf(
              "%0d %s: written bytes %h, expected %h",
              entry.id,
              entry.name,
              out_mask,
              entry.result.written
              ));
        check(out_line == entry.result.new_line, $sformatf(
              "%0d %s: new line %h, expected %h",
              entry.id,
              entry.name,
              out_line,
              entry.result.new_line
              ));
        if (entry.name.substr(0, 6) == "compare") begin
          if (entry.result.written != '0) seen_compare_match++;
          else seen_compare_miss++;
        end
      end
    end
  end

  // fixed latency
  logic [ATOMIC_LATENCY:0] valid_history;

  always @(posedge clk) begin
    valid_history = {valid_history[ATOMIC_LATENCY-1:0], rst_n && in_valid};
    if (rst_n && valid_history[ATOMIC_LATENCY] !== out_valid) begin
      check(1'b0, "result not exactly ATOMIC_LATENCY cycles after its operation");
    end
  end

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    checks = 0;
    failures = 0;
    next_id = 0;
    in_valid = 1'b0;
    in_desc = '0;
    in_line = '0;
    in_data = '0;
    valid_history = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    sweep(1'b0);
    drain();
    sweep(1'b1);
    random_operations(RANDOM_OPERATIONS);

    // reset with operations in flight, then an operation in the first cycle after it
    repeat (2) issue(ATOP_SWAP, 3, 8);
    rst_n = 1'b0;
    @(negedge clk);
    check(!out_valid, "result during reset");
    expected.delete();
    valid_history = '0;
    repeat (2) @(negedge clk);
    check(!out_valid, "result of an operation lost in reset");
    rst_n = 1'b1;
    issue({ATOP_LOAD, 1'b1, AOP_ADD}, 2, 60);
    random_operations(200);
    drain();

    check(expected.size() == 0, "operations without a result");
    check(seen_back_to_back > 10000, "operations did not enter every cycle");
    check(seen_compare_match > 100 && seen_compare_miss > 100, "compare outcomes not covered");
    foreach (seen_ops[name]) begin
      check(seen_ops[name] > 0, $sformatf("%s not covered", name));
    end
    check(seen_ops.num() == 34, $sformatf("%0d operation kinds seen, 34 expected", seen_ops.num()));
    $display("results %0d, back-to-back %0d, compare match %0d miss %0d", seen_results,
             seen_back_to_back, seen_compare_match, seen_compare_miss);
    if (failures == 0) begin
      $display("PASS %0d checks", checks);
    end else begin
      $error("FAIL %0d of %0d checks", failures, checks);
    end
    $finish;
  end

endmodule
