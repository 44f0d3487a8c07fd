module tb_regs;
  import idl_pkg::*;

  localparam int NumSlices = 16;
  localparam int MaxCycles = 200000;

  // register map, written from the specification
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegIrqStatus = 12'h008;
  localparam logic [11:0] RegIrqEnable = 12'h00C;
  localparam logic [11:0] RegErrAddrLo = 12'h010;
  localparam logic [11:0] RegErrAddrHi = 12'h014;
  localparam logic [11:0] RegErrInfo = 12'h018;
  localparam logic [11:0] RegSliceStatus = 12'h020;
  localparam logic [11:0] RegMemportCtrl = 12'h024;

  function automatic logic [11:0] reg_part_mask(int p);
    return 12'(12'h040 + 4 * p);
  endfunction

  function automatic logic [11:0] reg_event(int s, int e);
    return 12'(12'h100 + 32 * s + 4 * e);
  endfunction

  logic clk;
  logic rst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  idl_event_if ev_if[NumSlices] ();
  logic [NUM_EVENTS-1:0] ev_pulse[NumSlices];
  // directed pulses, on top of the random ones
  logic [NUM_EVENTS-1:0] ev_force[NumSlices];
  logic [NUM_EVENTS-1:0] ev_pulse_all[NumSlices];
  logic [NumSlices-1:0] ev_ecc_valid;
  logic [NumSlices-1:0] ev_ecc_uncorr;
  line_addr_t ev_ecc_line[NumSlices];

  for (genvar s = 0; s < NumSlices; s++) begin : g_ev
    assign ev_pulse_all[s] = ev_pulse[s] | ev_force[s];
    assign ev_if[s].pulse = ev_pulse_all[s];
    assign ev_if[s].ecc_valid = ev_ecc_valid[s];
    assign ev_if[s].ecc_line = ev_ecc_line[s];
    assign ev_if[s].ecc_uncorrectable = ev_ecc_uncorr[s];
  end

  logic [NumSlices-1:0] slice_powered;
  logic [NumSlices-1:0] slice_tags_ready;
  logic mem_write_error;
  logic mem_read_error;
  logic mem_error_valid;
  logic mem_error_read;
  line_addr_t mem_error_line;
  slice_idx_t mem_error_slice;
  mem_port_idx_t mem_error_port;
  logic walk_done;
  logic reconfig_done;
  logic move_rejected;
  way_mask_t part_mask[NUM_PARTITIONS];
  logic drain_share_enable;
  logic [3:0] drain_share;

  idl_regs #(
      .NUM_SLICES(NumSlices)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .events            (ev_if),
      .slice_powered     (slice_powered),
      .slice_tags_ready  (slice_tags_ready),
      .mem_write_error   (mem_write_error),
      .mem_read_error    (mem_read_error),
      .mem_error_valid   (mem_error_valid),
      .mem_error_read    (mem_error_read),
      .mem_error_line    (mem_error_line),
      .mem_error_slice   (mem_error_slice),
      .mem_error_port    (mem_error_port),
      .walk_done         (walk_done),
      .reconfig_done     (reconfig_done),
      .move_rejected     (move_rejected),
      .part_mask         (part_mask),
      .drain_share_enable(drain_share_enable),
      .drain_share       (drain_share)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // model

  int checks;
  int errors;
  longint cycle;

  logic [6:0] model_enable;
  logic [6:0] model_status;
  logic [11:0] model_part[NUM_PARTITIONS];
  logic model_drain_en;
  logic [3:0] model_drain_share;
  logic [31:0] model_count[NumSlices][NUM_EVENTS];
  logic model_err_valid;
  logic [2:0] model_err_type;
  int model_err_slice;
  int model_err_port;
  line_addr_t model_err_line;
  logic pulses_on;

  function automatic void check(logic ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void model_reset();
    model_enable = '0;
    model_status = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      model_part[p] = 12'hFFF;
    end
    model_drain_en = 1'b1;
    model_drain_share = 4'd4;
    for (int s = 0; s < NumSlices; s++) begin
      for (int e = 0; e < NUM_EVENTS; e++) begin
        model_count[s][e] = '0;
      end
    end
    model_err_valid = 1'b0;
    model_err_type  = '0;
    model_err_slice = 0;
    model_err_port  = 0;
    model_err_line  = '0;
  endfunction

  function automatic logic [31:0] strobe_bits(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) begin
      mask[b*8+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  // expected read value and whether the offset is mapped
  function automatic logic expected(logic [11:0] addr, output logic [31:0] value);
    int offset;
    offset = int'(addr);
    value  = '0;
    if (offset % 4 != 0) begin
      return 1'b0;
    end
    if (offset >= 'h40 && offset < 'h80) begin
      value = 32'(model_part[(offset-'h40)/4]);
      return 1'b1;
    end
    if (offset >= 'h100 && offset < 'h100 + 32 * NumSlices) begin
      value = model_count[(offset-'h100)/32][((offset-'h100)%32)/4];
      return 1'b1;
    end
    case (offset)
      'h000: value = 32'h4944_4C4C;
      'h004: value = 32'h0001_0000;
      'h008: value = 32'(model_status);
      'h00C: value = 32'(model_enable);
      'h010: value = 32'({model_err_line, 6'b0});
      'h014: value = 32'(model_err_line[41:26]);
      'h018:
      value = 32'(model_err_valid) | (32'(model_err_type) << 1) | (32'(model_err_slice) << 8) |
          (32'(model_err_port) << 12);
      'h020: value = {16'(slice_tags_ready), 16'(slice_powered)};
      'h024: value = 32'(model_drain_en) | (32'(model_drain_share) << 4);
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // effect of a write on the model
  function automatic void model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    int offset;
    mask   = strobe_bits(strb);
    offset = int'(addr);
    if (offset >= 'h40 && offset < 'h80 && offset % 4 == 0) begin
      int p;
      p = (offset - 'h40) / 4;
      model_part[p] = (model_part[p] & ~mask[11:0]) | (data[11:0] & mask[11:0]);
    end else if (offset == 'h00C) begin
      model_enable = (model_enable & ~mask[6:0]) | (data[6:0] & mask[6:0]);
    end else if (offset == 'h024) begin
      if (strb[0]) begin
        model_drain_en = data[0];
        model_drain_share = data[7:4];
      end
    end else if (offset == 'h008) begin
      model_status = model_status & ~(data[6:0] & mask[6:0]);
    end else if (offset == 'h018) begin
      if (strb[0] && data[0]) begin
        model_err_valid = 1'b0;
      end
    end
  endfunction

  // APB master

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'b0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    #4;
    while (!pready) begin
      @(negedge clk);
      #4;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic read_check(logic [11:0] addr);
    logic [31:0] data;
    logic [31:0] want;
    logic err;
    logic mapped;
    apb(1'b0, addr, '0, '0, data, err);
    mapped = expected(addr, want);
    check(err == !mapped, $sformatf("PSLVERR %0d on read of %h", err, addr));
    check(data == want, $sformatf("read %h gave %h, expected %h", addr, data, want));
  endtask

  task automatic write_check(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] rdata;
    logic [31:0] want;
    logic err;
    logic mapped;
    mapped = expected(addr, want);
    apb(1'b1, addr, data, strb, rdata, err);
    check(err == !mapped, $sformatf("PSLVERR %0d on write of %h", err, addr));
  endtask

  task automatic check_outputs();
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      check(part_mask[p] == model_part[p], $sformatf("partition %0d mask output", p));
    end
    check(drain_share_enable == model_drain_en && drain_share == model_drain_share,
          "drain share outputs");
  endtask

  task automatic read_all();
    for (int a = 0; a < 'h300; a += 4) begin
      read_check(12'(a));
    end
  endtask

  // one-cycle pulse on a status source
  task automatic pulse_mem_error(logic is_read, line_addr_t line, int slice, int port);
    @(negedge clk);
    mem_write_error = !is_read;
    mem_read_error  = is_read;
    mem_error_valid = 1'b1;
    mem_error_read  = is_read;
    mem_error_line  = line;
    mem_error_slice = slice_idx_t'(slice);
    mem_error_port  = mem_port_idx_t'(port);
    @(negedge clk);
    mem_write_error = 1'b0;
    mem_read_error  = 1'b0;
    mem_error_valid = 1'b0;
  endtask

  // model of the sources: status set, first error logged
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      model_reset();
    end else begin
      logic [6:0] set;
      logic log_done;
      set = '0;
      set[0] = mem_write_error;
      set[1] = mem_read_error;
      set[2] = |(ev_ecc_valid & ev_ecc_uncorr);
      // a line with a corrected word sets ECC_CORR, even when another of its words is uncorrectable
      set[3] = 1'b0;
      for (int s = 0; s < NumSlices; s++) begin
        set[3] |= ev_pulse_all[s][EVT_ECC_CORR];
      end
      set[4] = walk_done;
      set[5] = reconfig_done;
      set[6] = move_rejected;
      // a write in this cycle lands before the sets, so a set wins over its clear
      if (psel && penable && pwrite && pready) begin
        model_write(paddr, pwdata, pstrb);
      end
      model_status = model_status | set;
      log_done = model_err_valid;
      if (!log_done && mem_error_valid) begin
        model_err_valid = 1'b1;
        model_err_type = mem_error_read ? 3'd1 : 3'd0;
        model_err_slice = int'(mem_error_slice);
        model_err_port = int'(mem_error_port);
        model_err_line = mem_error_line;
        log_done = 1'b1;
      end
      for (int s = 0; s < NumSlices; s++) begin
        if (!log_done && ev_ecc_valid[s] && ev_ecc_uncorr[s]) begin
          model_err_valid = 1'b1;
          model_err_type = 3'd2;
          model_err_slice = s;
          model_err_port = int'(ev_ecc_line[s][1:0] ^ ev_ecc_line[s][11:10]);
          model_err_line = ev_ecc_line[s];
          log_done = 1'b1;
        end
      end
      for (int s = 0; s < NumSlices; s++) begin
        for (int e = 0; e < NUM_EVENTS; e++) begin
          if (ev_pulse_all[s][e]) begin
            model_count[s][e] = model_count[s][e] + 1;
          end
        end
      end
    end
  end

  // irq follows status and enable one cycle later
  always @(posedge clk) begin
    #2;
    if (rst_n) begin
      check(irq == |(model_status & model_enable), "irq against status and enable");
    end
  end

  // random event pulses
  always @(negedge clk) begin
    for (int s = 0; s < NumSlices; s++) begin
      ev_pulse[s] <= pulses_on ? NUM_EVENTS'($urandom) : '0;
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > MaxCycles) begin
      $error("cycle limit reached");
      $finish;
    end
  end


  initial begin
    logic [31:0] rdata;
    logic err;
    checks = 0;
    errors = 0;
    cycle = 0;
    pulses_on = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    ev_ecc_valid = '0;
    ev_ecc_uncorr = '0;
    for (int s = 0; s < NumSlices; s++) begin
      ev_pulse[s] = '0;
      ev_force[s] = '0;
      ev_ecc_line[s] = '0;
    end
    slice_powered = 16'hFFFF;
    slice_tags_ready = 16'h00FF;
    mem_write_error = 1'b0;
    mem_read_error = 1'b0;
    mem_error_valid = 1'b0;
    mem_error_read = 1'b0;
    mem_error_line = '0;
    mem_error_slice = '0;
    mem_error_port = '0;
    walk_done = 1'b0;
    reconfig_done = 1'b0;
    move_rejected = 1'b0;
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // reset values and the whole map, unmapped offsets included
    read_all();
    check_outputs();
    foreach (part_mask[p]) begin
      check(part_mask[p] == 12'hFFF, "partition mask reset");
    end
    for (int a = 'h300; a < 'h1000; a += 'h24) begin
      read_check(12'(a));
    end
    read_check(12'h002);
    read_check(12'h041);

    // writes to read-only registers are ignored without error
    write_check(RegId, 32'h0, 4'hF);
    write_check(RegVersion, 32'hFFFF_FFFF, 4'hF);
    write_check(RegErrAddrLo, 32'hFFFF_FFFF, 4'hF);
    write_check(RegErrAddrHi, 32'hFFFF_FFFF, 4'hF);
    write_check(RegSliceStatus, 32'hFFFF_FFFF, 4'hF);
    write_check(reg_event(3, 2), 32'h1234_5678, 4'hF);
    write_check(12'h01C, 32'hFFFF_FFFF, 4'hF);
    write_check(12'h080, 32'hFFFF_FFFF, 4'hF);
    write_check(12'h400, 32'hFFFF_FFFF, 4'hF);
    read_all();

    // read-write registers under random data and strobes
    for (int k = 0; k < 300; k++) begin
      logic [11:0] addr;
      case ($urandom_range(
          2
      ))
        0: addr = RegIrqEnable;
        1: addr = RegMemportCtrl;
        default: addr = reg_part_mask($urandom_range(NUM_PARTITIONS - 1));
      endcase
      write_check(addr, $urandom, 4'($urandom));
      read_check(addr);
      check_outputs();
    end
    write_check(RegIrqEnable, 32'h0, 4'hF);

    // slice status inputs
    for (int k = 0; k < 8; k++) begin
      slice_powered = 16'($urandom);
      slice_tags_ready = 16'($urandom);
      read_check(RegSliceStatus);
    end

    // event counters
    pulses_on = 1'b1;
    repeat (3000) @(posedge clk);
    pulses_on = 1'b0;
    repeat (2) @(posedge clk);
    for (int s = 0; s < NumSlices; s++) begin
      for (int e = 0; e < NUM_EVENTS; e++) begin
        read_check(reg_event(s, e));
      end
    end

    // first error logged, later ones only in status
    write_check(RegIrqEnable, 32'h7F, 4'h1);
    pulse_mem_error(1'b0, 42'h123_4567_89AB, 3, 2);
    read_check(RegIrqStatus);
    read_check(RegErrInfo);
    read_check(RegErrAddrLo);
    read_check(RegErrAddrHi);
    check(irq, "irq after a write error");
    pulse_mem_error(1'b1, 42'h3FF_0000_1111, 9, 1);
    read_check(RegIrqStatus);
    read_check(RegErrInfo);
    read_check(RegErrAddrLo);

    // W1C honours strobes
    write_check(RegIrqStatus, 32'h3, 4'h0);
    read_check(RegIrqStatus);
    write_check(RegIrqStatus, 32'h1, 4'h1);
    read_check(RegIrqStatus);
    write_check(RegIrqStatus, 32'h2, 4'h1);
    read_check(RegIrqStatus);
    // the random pulses above also set ECC_CORR
    write_check(RegIrqStatus, 32'h8, 4'h1);
    read_check(RegIrqStatus);
    check(!irq, "irq after clearing every status bit");
    write_check(RegErrInfo, 32'h1, 4'h0);
    read_check(RegErrInfo);
    write_check(RegErrInfo, 32'h1, 4'h1);
    read_check(RegErrInfo);

    // read error logged after the clear, then an uncorrectable ECC line
    pulse_mem_error(1'b1, 42'h0AA_5555_0001, 12, 3);
    read_check(RegErrInfo);
    read_check(RegErrAddrLo);
    read_check(RegErrAddrHi);
    write_check(RegErrInfo, 32'h1, 4'h1);
    @(negedge clk);
    ev_ecc_valid[7] = 1'b1;
    ev_ecc_uncorr[7] = 1'b1;
    ev_ecc_line[7] = 42'h2BC_DEF0_1234;
    ev_force[7][EVT_ECC_UNCORR] = 1'b1;
    ev_ecc_valid[11] = 1'b1;
    ev_ecc_uncorr[11] = 1'b0;
    ev_force[11][EVT_ECC_CORR] = 1'b1;
    @(negedge clk);
    ev_ecc_valid  = '0;
    ev_ecc_uncorr = '0;
    ev_force[7]   = '0;
    ev_force[11]  = '0;
    read_check(RegErrInfo);
    read_check(RegErrAddrLo);
    read_check(RegErrAddrHi);
    read_check(RegIrqStatus);

    // one line with a corrected and an uncorrectable word sets both ECC status bits
    write_check(RegIrqStatus, 32'hC, 4'h1);
    read_check(RegIrqStatus);
    check(model_status[3:2] == 2'b00, "ECC status bits cleared");
    @(negedge clk);
    ev_ecc_valid[3] = 1'b1;
    ev_ecc_uncorr[3] = 1'b1;
    ev_ecc_line[3] = 42'h155_0F0F_0F0F;
    ev_force[3][EVT_ECC_CORR] = 1'b1;
    ev_force[3][EVT_ECC_UNCORR] = 1'b1;
    @(negedge clk);
    ev_ecc_valid  = '0;
    ev_ecc_uncorr = '0;
    ev_force[3]   = '0;
    read_check(RegIrqStatus);
    check(model_status[3:2] == 2'b11, "ECC status bits of a line with both kinds of word");

    // maintenance and reconfiguration sources
    @(negedge clk);
    walk_done = 1'b1;
    @(negedge clk);
    walk_done = 1'b0;
    reconfig_done = 1'b1;
    @(negedge clk);
    reconfig_done = 1'b0;
    move_rejected = 1'b1;
    @(negedge clk);
    move_rejected = 1'b0;
    read_check(RegIrqStatus);

    // enable masks the interrupt bit by bit
    for (int b = 0; b < 7; b++) begin
      write_check(RegIrqEnable, 32'(1 << b), 4'h1);
      read_check(RegIrqEnable);
    end
    write_check(RegIrqStatus, 32'h7F, 4'h1);
    read_check(RegIrqStatus);

    // a set in the cycle of its clear is kept
    fork
      write_check(RegIrqStatus, 32'h1, 4'h1);
      begin
        @(negedge clk);
        @(negedge clk);
        mem_write_error = 1'b1;
        @(negedge clk);
        mem_write_error = 1'b0;
      end
    join
    read_check(RegIrqStatus);
    check(model_status[0], "status set in the cycle of its clear");

    // reset in mid-traffic, then an access in the first cycle after it
    pulses_on = 1'b1;
    write_check(reg_part_mask(5), 32'h0, 4'hF);
    write_check(RegMemportCtrl, 32'h0, 4'h1);
    repeat (50) @(posedge clk);
    #1 rst_n = 1'b0;
    pulses_on = 1'b0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    read_check(RegId);
    read_all();
    check_outputs();

    $display("irq enable %h status %h", model_enable, model_status);
    if (errors == 0) begin
      $display("PASS %0d checks", checks);
    end else begin
      $error("FAIL %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
