module tb_ram;

  localparam int unsigned OPERATIONS = 6000;

  logic clk;
  int unsigned cycle;
  int unsigned checks;
  int unsigned failures;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // one-port arrays: the data array bank at full and proof sizes
  logic single_en[2];
  logic single_we[2];
  logic [12:0] single_addr[2];
  logic [575:0] single_wdata[2];
  logic [575:0] single_rdata[2];

  idl_ram_1rw #(
      .WIDTH(576),
      .DEPTH(8192)
  ) u_bank (
      .clk    (clk),
      .powered(1'b1),
      .en     (single_en[0]),
      .we     (single_we[0]),
      .addr   (single_addr[0]),
      .wdata  (single_wdata[0]),
      .rdata  (single_rdata[0])
  );

  idl_ram_1rw #(
      .WIDTH(576),
      .DEPTH(24)
  ) u_small_bank (
      .clk    (clk),
      .powered(1'b1),
      .en     (single_en[1]),
      .we     (single_we[1]),
      .addr   (single_addr[1][4:0]),
      .wdata  (single_wdata[1]),
      .rdata  (single_rdata[1])
  );

  // two-port arrays: tag rows, MSHR overlay, write-back lines, read buffer lines, request crossbar
  // write storage, memory port done records
  localparam int unsigned DUALS = 6;
  localparam int unsigned DUAL_WIDTH[DUALS] = '{419, 576, 512, 512, 576, 60};
  localparam int unsigned DUAL_DEPTH[DUALS] = '{1024, 48, 32, 64, 8, 256};

  logic dual_ren[DUALS];
  logic dual_wen[DUALS];
  logic [9:0] dual_raddr[DUALS];
  logic [9:0] dual_waddr[DUALS];
  logic [575:0] dual_wdata[DUALS];
  logic [575:0] dual_rdata[DUALS];

  for (genvar d = 0; d < DUALS; d++) begin : g_dual
    localparam int unsigned AddrW = $clog2(DUAL_DEPTH[d]);

    logic [DUAL_WIDTH[d]-1:0] rdata;

    idl_ram_1r1w #(
        .WIDTH(DUAL_WIDTH[d]),
        .DEPTH(DUAL_DEPTH[d])
    ) u_ram (
        .clk    (clk),
        .powered(1'b1),
        .ren    (dual_ren[d]),
        .raddr  (dual_raddr[d][AddrW-1:0]),
        .rdata  (rdata),
        .wen    (dual_wen[d]),
        .waddr  (dual_waddr[d][AddrW-1:0]),
        .wdata  (dual_wdata[d][DUAL_WIDTH[d]-1:0])
    );

    assign dual_rdata[d] = 576'(rdata);
  end

  // reference contents
  logic [575:0] single_model[2][int unsigned];
  logic [575:0] dual_model[DUALS][int unsigned];

  function automatic logic [575:0] random_word(input int unsigned width);
    logic [575:0] word;
    for (int i = 0; i < 18; i++) begin
      word[i*32+:32] = $urandom;
    end
    return word & ((576'(1) << width) - 1);
  endfunction

  function automatic logic [575:0] flip_mask(input int unsigned width);
    logic [575:0] mask;
    mask = '0;
    mask[$urandom_range(width - 1)] = 1'b1;
    mask[$urandom_range(width - 1)] = 1'b1;
    return mask;
  endfunction

  // one-port: a read returns the stored word the next cycle and holds it through writes and idle cycles
  task automatic run_single(input int unsigned which, input int unsigned depth);
    logic [575:0] expected;
    logic have_expected;
    int unsigned addr;

    have_expected = 1'b0;
    for (int n = 0; n < OPERATIONS; n++) begin
      // addresses bunch in a few places so that reads find written words
      addr = ($urandom_range(3) == 0) ? $urandom_range(depth - 1) :
          ($urandom_range(7) * (depth / 8) + $urandom_range(3)) % depth;
      single_en[which] = ($urandom_range(3) != 0);
      single_we[which] = ($urandom_range(1) == 0) || !single_model[which].exists(addr);
      single_addr[which] = 13'(addr);
      single_wdata[which] = random_word(576);
      @(posedge clk);
      #1;
      if (single_en[which] && single_we[which]) begin
        single_model[which][addr] = single_wdata[which];
      end else if (single_en[which]) begin
        expected = single_model[which][addr];
        have_expected = 1'b1;
      end
      if (have_expected) begin
        check(single_rdata[which] === expected, $sformatf(
              "one-port %0d: read %h, expected %h", which, single_rdata[which], expected));
      end

      // fault injection between cycles
      if (single_model[which].exists(addr) && ($urandom_range(15) == 0)) begin
        logic [575:0] mask;
        mask = flip_mask(576);
        if (which == 0) begin
          u_bank.flip_bits(13'(addr), mask);
        end else begin
          u_small_bank.flip_bits(5'(addr), mask);
        end
        single_model[which][addr] ^= mask;
      end
    end
    single_en[which] = 1'b0;
  endtask

  // two ports: the read of a word written in the same cycle returns the old word
  task automatic run_dual(input int unsigned d);
    logic [575:0] expected;
    logic have_expected;
    int unsigned raddr;
    int unsigned waddr;

    have_expected = 1'b0;
    for (int n = 0; n < OPERATIONS; n++) begin
      raddr = $urandom_range(DUAL_DEPTH[d] - 1);
      waddr = ($urandom_range(3) == 0) ? raddr : $urandom_range(DUAL_DEPTH[d] - 1);
      dual_ren[d] = ($urandom_range(2) != 0) && dual_model[d].exists(raddr);
      dual_wen[d] = ($urandom_range(1) == 0);
      dual_raddr[d] = 10'(raddr);
      dual_waddr[d] = 10'(waddr);
      dual_wdata[d] = random_word(DUAL_WIDTH[d]);
      if (dual_ren[d]) begin
        expected = dual_model[d][raddr];
        have_expected = 1'b1;
      end
      @(posedge clk);
      #1;
      if (dual_wen[d]) begin
        dual_model[d][waddr] = dual_wdata[d];
      end
      if (have_expected) begin
        check(dual_rdata[d] === expected, $sformatf(
              "two-port %0d: read %h, expected %h", d, dual_rdata[d], expected));
      end

      if (dual_model[d].exists(waddr) && ($urandom_range(15) == 0)) begin
        logic [575:0] mask;
        mask = flip_mask(DUAL_WIDTH[d]);
        case (d)
          0: g_dual[0].u_ram.flip_bits(10'(waddr), 419'(mask));
          1: g_dual[1].u_ram.flip_bits(6'(waddr), mask);
          2: g_dual[2].u_ram.flip_bits(5'(waddr), 512'(mask));
          3: g_dual[3].u_ram.flip_bits(6'(waddr), 512'(mask));
          4: g_dual[4].u_ram.flip_bits(3'(waddr), mask);
          default: g_dual[5].u_ram.flip_bits(8'(waddr), 60'(mask));
        endcase
        dual_model[d][waddr] ^= mask;
      end
    end
    dual_ren[d] = 1'b0;
    dual_wen[d] = 1'b0;
  endtask

  initial begin
    cycle = 0;
    for (int i = 0; i < 2; i++) begin
      single_en[i] = 1'b0;
      single_we[i] = 1'b0;
    end
    for (int d = 0; d < DUALS; d++) begin
      dual_ren[d] = 1'b0;
      dual_wen[d] = 1'b0;
    end
    repeat (2) @(posedge clk);

    fork
      run_single(0, 8192);
      run_single(1, 24);
      run_dual(0);
      run_dual(1);
      run_dual(2);
      run_dual(3);
      run_dual(4);
      run_dual(5);
    join

`ifdef IDL_RAM_MACROS
    $display("macro tiles: %0d checks, %0d failures", checks, failures);
`else
    $display("behavioural models: %0d checks, %0d failures", checks, failures);
`endif
    if (failures != 0 || checks < 20000) begin
      $fatal(1, "tb_ram failed");
    end
    $finish;
  end

endmodule
