module tb_fifo_ram_case #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned CYCLES = 20000,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic        clk,
    input  logic        start,
    output logic        done,
    output int unsigned checks,
    output int unsigned failures
);

  logic              rst_n;
  logic              push;
  logic [ WIDTH-1:0] push_data;
  logic              pop;

  logic              full;
  logic [ WIDTH-1:0] pop_data;
  logic              empty;
  logic [CountW-1:0] count;

  logic              ref_full;
  logic [ WIDTH-1:0] ref_pop_data;
  logic              ref_empty;
  logic [CountW-1:0] ref_count;

  idl_fifo_ram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  // the flip-flop fifo, which the ram fifo must match cycle for cycle
  idl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ref (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .full     (ref_full),
      .pop      (pop),
      .pop_data (ref_pop_data),
      .empty    (ref_empty),
      .count    (ref_count)
  );

  logic [WIDTH-1:0] model[$];
  int unsigned cycle;
  int unsigned push_weight;
  int unsigned pop_weight;
  int unsigned reset_left;
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_pushes;
  int unsigned resets;
  int unsigned depth_seen;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_idx = 0; bit_idx < WIDTH; bit_idx += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures < 10) begin
        $error("fifo %0d x %0d, cycle %0d: %s", DEPTH, WIDTH, cycle, what);
      end
    end
  endtask

  // stimulus
  // The rates change every 500 cycles, from a filling to a draining load, with stretches of a push
  // and a pop in every cycle, and a reset now and then in mid-traffic.
  always @(negedge clk) begin
    if (!start || done) begin
      rst_n <= 1'b0;
      push  <= 1'b0;
      pop   <= 1'b0;
    end else begin
      if (cycle % 500 == 0) begin
        case ($urandom_range(4))
          0: begin
            push_weight = 90;
            pop_weight  = 30;
          end
          1: begin
            push_weight = 30;
            pop_weight  = 90;
          end
          2: begin
            push_weight = 100;
            pop_weight  = 100;
          end
          3: begin
            push_weight = 100;
            pop_weight  = 60;
          end
          default: begin
            push_weight = $urandom_range(100);
            pop_weight  = $urandom_range(100);
          end
        endcase
      end
      if (reset_left != 0) begin
        reset_left--;
        rst_n <= 1'b0;
        push  <= $urandom_range(1);
        pop   <= $urandom_range(1);
      end else if (cycle > 2 && $urandom_range(2999) == 0) begin
        reset_left = $urandom_range(2);
        rst_n <= 1'b0;
        push  <= $urandom_range(1);
        pop   <= $urandom_range(1);
      end else begin
        logic want_pop;
        logic want_push;
        want_pop = !empty && ($urandom_range(99) < pop_weight);
        // a push in the first cycle after each reset
        want_push = !rst_n || ($urandom_range(99) < push_weight);
        rst_n <= 1'b1;
        pop   <= want_pop;
        push  <= want_push && (!full || want_pop);
      end
      push_data <= random_word();
    end
  end

  // checks against the queue model and the flip-flop fifo
  always @(posedge clk) begin
    if (start && !done) begin
      cycle <= cycle + 1;
      if (rst_n) begin
        check(32'(count) == model.size(), $sformatf("count %0d, model %0d", count, model.size()));
        check(empty == (model.size() == 0), "empty");
        check(full == (model.size() == DEPTH), "full");
        check(count == ref_count && empty == ref_empty && full == ref_full, "flags differ from idl_fifo");
        if (model.size() != 0) begin
          check(pop_data == model[0], "head differs from the model");
          check(pop_data == ref_pop_data, "head differs from idl_fifo");
        end
        if (pop && model.size() != 0) begin
          void'(model.pop_front());
          pops++;
        end
        if (push) begin
          if (model.size() == DEPTH) begin
            failures++;
            $error("fifo %0d x %0d: the bench pushed into a full fifo", DEPTH, WIDTH);
          end
          if (full) begin
            full_pushes++;
          end
          model.push_back(push_data);
          pushes++;
        end
        if (model.size() > depth_seen) begin
          depth_seen = model.size();
        end
      end else begin
        model.delete();
        resets++;
      end
      if (cycle + 1 == CYCLES) begin
        done <= 1'b1;
      end
    end
  end

  initial begin
    done = 1'b0;
    cycle = 0;
    checks = 0;
    failures = 0;
    reset_left = 2;
    pushes = 0;
    pops = 0;
    full_pushes = 0;
    resets = 0;
    depth_seen = 0;
    push_weight = 50;
    pop_weight = 50;
    wait (done);
    $display("fifo %0d x %0d: %0d pushes, %0d pops, %0d pushes while full, %0d reset cycles, depth %0d reached",
             DEPTH, WIDTH, pushes, pops, full_pushes, resets, depth_seen);
    if (depth_seen != DEPTH || full_pushes == 0 || resets < 3) begin
      failures++;
      $error("fifo %0d x %0d: the stimulus missed a case", DEPTH, WIDTH);
    end
  end

endmodule

module tb_fifo_ram;

  localparam int unsigned CASES = 6;

  logic clk;
  logic start;
  logic [CASES-1:0] done;
  int unsigned checks[CASES];
  int unsigned failures[CASES];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // smallest depths, a power of two in the ram, the data array bank queue (841 x 8), and a ram of
  // two macro rows
  tb_fifo_ram_case #(
      .WIDTH(16),
      .DEPTH(3)
  ) u_case_3 (
      .clk     (clk),
      .start   (start),
      .done    (done[0]),
      .checks  (checks[0]),
      .failures(failures[0])
  );

  tb_fifo_ram_case #(
      .WIDTH(16),
      .DEPTH(4)
  ) u_case_4 (
      .clk     (clk),
      .start   (start),
      .done    (done[1]),
      .checks  (checks[1]),
      .failures(failures[1])
  );

  tb_fifo_ram_case #(
      .WIDTH(37),
      .DEPTH(9)
  ) u_case_9 (
      .clk     (clk),
      .start   (start),
      .done    (done[2]),
      .checks  (checks[2]),
      .failures(failures[2])
  );

  tb_fifo_ram_case #(
      .WIDTH(64),
      .DEPTH(6)
  ) u_case_6 (
      .clk     (clk),
      .start   (start),
      .done    (done[3]),
      .checks  (checks[3]),
      .failures(failures[3])
  );

  tb_fifo_ram_case #(
      .WIDTH(841),
      .DEPTH(8)
  ) u_case_bank (
      .clk     (clk),
      .start   (start),
      .done    (done[4]),
      .checks  (checks[4]),
      .failures(failures[4])
  );

  tb_fifo_ram_case #(
      .WIDTH(130),
      .DEPTH(40)
  ) u_case_rows (
      .clk     (clk),
      .start   (start),
      .done    (done[5]),
      .checks  (checks[5]),
      .failures(failures[5])
  );

  initial begin
    int unsigned total_checks;
    int unsigned total_failures;
    start = 1'b0;
    repeat (2) @(posedge clk);
    start = 1'b1;
    wait (&done);
    repeat (2) @(posedge clk);
    total_checks = 0;
    total_failures = 0;
    for (int c = 0; c < CASES; c++) begin
      total_checks += checks[c];
      total_failures += failures[c];
    end
`ifdef IDL_RAM_MACROS
    $display("macro tiles: %0d checks, %0d failures", total_checks, total_failures);
`else
    $display("behavioural models: %0d checks, %0d failures", total_checks, total_failures);
`endif
    if (total_failures != 0 || total_checks < 100000) begin
      $fatal(1, "tb_fifo_ram failed");
    end
    $finish;
  end

endmodule
