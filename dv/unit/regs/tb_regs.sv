module tb_regs;
  import idl_pkg::*;

  localparam int NumSlices = 16;
  localparam int NumEvents = 10;
  localparam int MaxCycles = 400000;

  // register map, written from the specification
  localparam int RegId = 'h000;
  localparam int RegVersion = 'h004;
  localparam int RegIrqStatus = 'h008;
  localparam int RegIrqEnable = 'h00C;
  localparam int RegErrAddrLo = 'h010;
  localparam int RegErrAddrHi = 'h014;
  localparam int RegErrInfo = 'h018;
  localparam int RegSliceStatus = 'h020;
  localparam int RegMemportCtrl = 'h024;
  localparam int RegSliceService = 'h028;
  localparam int RegRsvEnable = 'h02C;
  localparam int RegPolicyCtrl = 'h030;
  localparam int RegRemapPeriod = 'h034;
  localparam int RegSeqCtrl = 'h038;
  localparam int RegSeqStatus = 'h03C;
  localparam int RegCmd = 'h080;
  localparam int RegWalkCtrl = 'h084;
  localparam int RegWalkBaseLo = 'h088;
  localparam int RegWalkBaseHi = 'h08C;
  localparam int RegWalkLimitLo = 'h090;
  localparam int RegWalkLimitHi = 'h094;
  localparam int RegWalkStatus = 'h098;
  localparam int RegUsageTotal = 'h580;

  function automatic int reg_part_mask(int p);
    return 'h040 + 4 * p;
  endfunction

  function automatic int reg_walk_buckets(int i);
    return 'h0A0 + 4 * i;
  endfunction

  function automatic int reg_event(int s, int e);
    return 'h100 + 'h40 * s + 4 * e;
  endfunction

  function automatic int reg_usage_cur(int s);
    return 'h500 + 4 * s;
  endfunction

  function automatic int reg_usage_last(int s);
    return 'h540 + 4 * s;
  endfunction

  function automatic int reg_bucket_table(int i);
    return 'h600 + 4 * i;
  endfunction

  // interrupt causes
  localparam int IrqMemWrite = 0;
  localparam int IrqMemRead = 1;
  localparam int IrqEccUncorr = 2;
  localparam int IrqEccCorr = 3;
  localparam int IrqWalkDone = 4;
  localparam int IrqReconfigDone = 5;
  localparam int IrqMoveRejected = 6;
  localparam int IrqCmdRefused = 7;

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

  idl_reconfig_regs_if rif ();

  logic mem_write_error;
  logic mem_read_error;
  logic mem_error_valid;
  logic mem_error_read;
  line_addr_t mem_error_line;
  slice_idx_t mem_error_slice;
  mem_port_idx_t mem_error_port;
  slice_idx_t [NUM_BUCKETS-1:0] bucket_slice;
  bucket_state_e [NUM_BUCKETS-1:0] bucket_state;
  way_mask_t part_mask[NUM_PARTITIONS];
  logic drain_share_enable;
  logic [3:0] drain_share;
  logic [7:0] drain_reserve;
  logic [MAX_SLICES-1:0] rsv_enable;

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
      .mem_write_error   (mem_write_error),
      .mem_read_error    (mem_read_error),
      .mem_error_valid   (mem_error_valid),
      .mem_error_read    (mem_error_read),
      .mem_error_line    (mem_error_line),
      .mem_error_slice   (mem_error_slice),
      .mem_error_port    (mem_error_port),
      .bucket_slice      (bucket_slice),
      .bucket_state      (bucket_state),
      .reconfig          (rif),
      .part_mask         (part_mask),
      .drain_share_enable(drain_share_enable),
      .drain_share       (drain_share),
      .drain_reserve     (drain_reserve),
      .rsv_enable        (rsv_enable)
  );

  // a two-slice build on the same bus, whose missing slices read zero
  localparam int TwoSlices = 2;

  idl_event_if ev_two[TwoSlices] ();
  idl_reconfig_regs_if rif_two ();
  logic [APB_DATA_W-1:0] prdata_two;
  logic pready_two;
  logic pslverr_two;
  logic irq_two;
  way_mask_t part_mask_two[NUM_PARTITIONS];
  logic drain_share_enable_two;
  logic [3:0] drain_share_two;
  logic [7:0] drain_reserve_two;
  logic [MAX_SLICES-1:0] rsv_enable_two;
  logic [31:0] two_data;
  logic two_err;

  for (genvar s = 0; s < TwoSlices; s++) begin : g_ev_two
    assign ev_two[s].pulse = ev_pulse_all[s];
    assign ev_two[s].ecc_valid = ev_ecc_valid[s];
    assign ev_two[s].ecc_line = ev_ecc_line[s];
    assign ev_two[s].ecc_uncorrectable = ev_ecc_uncorr[s];
  end

  assign rif_two.slice_powered = rif.slice_powered;
  assign rif_two.slice_tags_ready = rif.slice_tags_ready;
  assign rif_two.slice_in_service = rif.slice_in_service;
  assign rif_two.walk_busy = rif.walk_busy;
  assign rif_two.seq_busy = rif.seq_busy;
  assign rif_two.seq_kind = rif.seq_kind;
  assign rif_two.seq_slice = rif.seq_slice;
  assign rif_two.seq_bucket = rif.seq_bucket;
  assign rif_two.seq_denied = rif.seq_denied;
  assign rif_two.usage_current = rif.usage_current;
  assign rif_two.usage_last = rif.usage_last;
  assign rif_two.usage_total_last = rif.usage_total_last;
  assign rif_two.walk_done = rif.walk_done;
  assign rif_two.walk_refused = rif.walk_refused;
  assign rif_two.seq_done = rif.seq_done;
  assign rif_two.move_rejected = rif.move_rejected;
  assign rif_two.cmd_refused = rif.cmd_refused;

  idl_regs #(
      .NUM_SLICES(TwoSlices)
  ) u_dut_two (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata_two),
      .pready            (pready_two),
      .pslverr           (pslverr_two),
      .irq               (irq_two),
      .events            (ev_two),
      .mem_write_error   (mem_write_error),
      .mem_read_error    (mem_read_error),
      .mem_error_valid   (mem_error_valid),
      .mem_error_read    (mem_error_read),
      .mem_error_line    (mem_error_line),
      .mem_error_slice   (mem_error_slice),
      .mem_error_port    (mem_error_port),
      .bucket_slice      (bucket_slice),
      .bucket_state      (bucket_state),
      .reconfig          (rif_two),
      .part_mask         (part_mask_two),
      .drain_share_enable(drain_share_enable_two),
      .drain_share       (drain_share_two),
      .drain_reserve     (drain_reserve_two),
      .rsv_enable        (rsv_enable_two)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // model

  int checks;
  int errors;
  int cycle;

  // read-write registers: value, writable bits, reset value
  logic [31:0] rw_value[int];
  logic [31:0] rw_bits[int];
  logic [31:0] rw_reset[int];

  logic [7:0] model_status;
  logic [15:0] model_walk_done;
  logic [15:0] model_walk_refused;
  logic [31:0] model_count[NumSlices][NumEvents];
  logic model_err_valid;
  logic model_err_overflow;
  logic [2:0] model_err_type;
  int model_err_slice;
  int model_err_port;
  line_addr_t model_err_line;
  logic pulses_on;

  // refusals of malformed commands, taken one cycle after the write
  logic pending_cmd_refused;
  logic [15:0] pending_walk_refused;

  typedef struct {
    int due;
    logic [1:0] op;
    logic [3:0] slice;
    logic [7:0] bucket;
  } cmd_expect_t;

  typedef struct {
    int due;
    logic [1:0] op;
    logic [1:0] filter;
    logic [3:0] slice;
    logic [3:0] steal;
  } walk_expect_t;

  cmd_expect_t cmd_queue[$];
  walk_expect_t walk_queue[$];
  int restart_queue[$];
  int cmd_seen;
  int walk_seen;
  int restart_seen;

  function automatic void check(logic ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void rw_define(int addr, logic [31:0] bits, logic [31:0] reset_value);
    rw_bits[addr]  = bits;
    rw_reset[addr] = reset_value;
  endfunction

  function automatic void model_define();
    rw_define(RegIrqEnable, 32'h0000_00FF, 32'h0);
    rw_define(RegMemportCtrl, 32'h0000_FFF1, 32'h6031);
    rw_define(RegRsvEnable, 32'h0000_FFFF, 32'hFFFF);
    rw_define(RegPolicyCtrl, 32'hFFFF_1FF1, 32'h0C02_0840);
    rw_define(RegRemapPeriod, 32'hFFFF_FFFF, 32'h0001_86A0);
    rw_define(RegSeqCtrl, 32'h0000_000F, 32'h1);
    rw_define(RegWalkBaseLo, 32'hFFFF_FFFF, 32'h0);
    rw_define(RegWalkBaseHi, 32'h0000_FFFF, 32'h0);
    rw_define(RegWalkLimitLo, 32'hFFFF_FFFF, 32'h0);
    rw_define(RegWalkLimitHi, 32'h0000_FFFF, 32'h0);
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      rw_define(reg_part_mask(p), 32'h0000_0FFF, 32'hFFF);
    end
    for (int i = 0; i < 8; i++) begin
      rw_define(reg_walk_buckets(i), 32'hFFFF_FFFF, 32'h0);
    end
  endfunction

  function automatic void model_reset();
    foreach (rw_reset[a]) begin
      rw_value[a] = rw_reset[a];
    end
    model_status = '0;
    model_walk_done = '0;
    model_walk_refused = '0;
    for (int s = 0; s < NumSlices; s++) begin
      for (int e = 0; e < NumEvents; e++) begin
        model_count[s][e] = '0;
      end
    end
    model_err_valid = 1'b0;
    model_err_overflow = 1'b0;
    model_err_type = '0;
    model_err_slice = 0;
    model_err_port = 0;
    model_err_line = '0;
    pending_cmd_refused = 1'b0;
    pending_walk_refused = '0;
    cmd_queue.delete();
    walk_queue.delete();
    restart_queue.delete();
  endfunction

  function automatic logic [31:0] strobe_bits(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) begin
      mask[b*8+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  function automatic int port_of(line_addr_t line);
    return int'(line[1:0] ^ line[13:12]);
  endfunction

  // expected read value and whether the offset is mapped
  function automatic logic expected(int addr, output logic [31:0] value);
    value = '0;
    if (addr % 4 != 0) begin
      return 1'b0;
    end
    if (rw_bits.exists(addr)) begin
      value = rw_value[addr];
      return 1'b1;
    end
    if (addr >= 'h100 && addr < 'h500) begin
      int s;
      int e;
      s = (addr - 'h100) / 'h40;
      e = ((addr - 'h100) % 'h40) / 4;
      if (e >= NumEvents) begin
        return 1'b0;
      end
      value = model_count[s][e];
      return 1'b1;
    end
    if (addr >= 'h500 && addr < 'h540) begin
      value = rif.usage_current[(addr-'h500)/4];
      return 1'b1;
    end
    if (addr >= 'h540 && addr < 'h580) begin
      value = rif.usage_last[(addr-'h540)/4];
      return 1'b1;
    end
    if (addr >= 'h600 && addr < 'h700) begin
      for (int k = 0; k < 4; k++) begin
        int b;
        b = (addr - 'h600) + k;
        value[k*8+:8] = {2'b00, 2'(bucket_state[b]), 4'(bucket_slice[b])};
      end
      return 1'b1;
    end
    case (addr)
      RegId: value = 32'h4944_4C4C;
      RegVersion: value = 32'h0002_0000;
      RegIrqStatus: value = 32'(model_status);
      RegErrAddrLo: value = 32'({model_err_line, 6'b0});
      RegErrAddrHi: value = 32'(model_err_line[41:26]);
      RegErrInfo:
      value = 32'(model_err_valid) | (32'(model_err_type) << 1) | (32'(model_err_slice) << 8) |
          (32'(model_err_port) << 12) | (32'(model_err_overflow) << 16);
      RegSliceStatus: value = {16'(rif.slice_tags_ready), 16'(rif.slice_powered)};
      RegSliceService: value = {16'(rif.walk_busy), 16'(rif.slice_in_service)};
      RegSeqStatus:
      value = 32'(rif.seq_busy) | (32'(rif.seq_kind) << 1) | (32'(rif.seq_slice) << 4) |
          (32'(rif.seq_bucket) << 8) | (32'(rif.seq_denied) << 16);
      RegCmd, RegWalkCtrl: value = '0;
      RegWalkStatus: value = {model_walk_refused, model_walk_done};
      RegUsageTotal: value = rif.usage_total_last;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // effect of a write on the model; returns whether it clears ERR_INFO.VALID
  function automatic logic model_write(int addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    mask = strobe_bits(strb);
    if (addr % 4 != 0) begin
      return 1'b0;
    end
    if (rw_bits.exists(addr)) begin
      rw_value[addr] = (rw_value[addr] & ~(mask & rw_bits[addr])) | (data & mask & rw_bits[addr]);
    end
    case (addr)
      RegIrqStatus: model_status = model_status & ~(data[7:0] & mask[7:0]);
      RegWalkStatus: begin
        model_walk_done = model_walk_done & ~(data[15:0] & mask[15:0]);
        model_walk_refused = model_walk_refused & ~(data[31:16] & mask[31:16]);
      end
      RegErrInfo: return strb[0] && data[0];
      RegRemapPeriod: begin
        if (strb != 4'h0) restart_queue.push_back(cycle + 1);
      end
      RegCmd: begin
        if (strb == 4'hF) begin
          if (data[1:0] == 2'd3) begin
            pending_cmd_refused = 1'b1;
          end else begin
            cmd_queue.push_back('{cycle, data[1:0], data[7:4], data[15:8]});
          end
        end
      end
      RegWalkCtrl: begin
        if (strb == 4'hF) begin
          if (data[1:0] == 2'd0 || data[3:2] == 2'd3) begin
            pending_cmd_refused = 1'b1;
            pending_walk_refused[data[7:4]] = 1'b1;
          end else begin
            walk_queue.push_back('{cycle, data[1:0], data[3:2], data[7:4], data[11:8]});
          end
        end
      end
      default: ;
    endcase
    return 1'b0;
  endfunction

  // The registers take the memory port's error reports one cycle late, so the model does too.
  logic mem_write_error_d;
  logic mem_read_error_d;
  logic mem_error_valid_d;
  logic mem_error_read_d;
  line_addr_t mem_error_line_d;
  slice_idx_t mem_error_slice_d;
  mem_port_idx_t mem_error_port_d;

  // model of the sources: status set, first error logged, events counted
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_reset();
      mem_write_error_d = 1'b0;
      mem_read_error_d  = 1'b0;
      mem_error_valid_d = 1'b0;
    end else begin
      logic [7:0] set;
      logic [15:0] walk_refused_set;
      logic err_clear;
      logic kept;
      logic arrives;
      int ecc_errors;
      set = '0;
      set[IrqMemWrite] = mem_write_error_d;
      set[IrqMemRead] = mem_read_error_d;
      set[IrqEccUncorr] = |(ev_ecc_valid & ev_ecc_uncorr);
      for (int s = 0; s < NumSlices; s++) begin
        set[IrqEccCorr] |= ev_pulse_all[s][EVT_ECC_CORR];
      end
      set[IrqWalkDone] = |rif.walk_done;
      set[IrqReconfigDone] = rif.seq_done;
      set[IrqMoveRejected] = rif.move_rejected;
      set[IrqCmdRefused] = rif.cmd_refused || (|rif.walk_refused) || pending_cmd_refused;
      walk_refused_set = rif.walk_refused | pending_walk_refused;
      pending_cmd_refused = 1'b0;
      pending_walk_refused = '0;

      // a write in this cycle lands before the sets, so a set wins over its clear
      err_clear = 1'b0;
      if (psel && penable && pwrite && pready) begin
        err_clear = model_write(int'(paddr), pwdata, pstrb);
      end
      model_status = model_status | set;
      model_walk_done = model_walk_done | rif.walk_done;
      model_walk_refused = model_walk_refused | walk_refused_set;

      // error log
      kept = model_err_valid && !err_clear;
      ecc_errors = $countones(ev_ecc_valid & ev_ecc_uncorr);
      arrives = mem_error_valid_d || ecc_errors > 0;
      if (kept) begin
        model_err_overflow = model_err_overflow || arrives;
      end else begin
        model_err_overflow = (mem_write_error_d && mem_read_error_d) ||
            (mem_error_valid_d && ecc_errors > 0) || ecc_errors > 1;
        model_err_valid = arrives;
        if (mem_error_valid_d) begin
          model_err_type  = mem_error_read_d ? 3'd1 : 3'd0;
          model_err_slice = int'(mem_error_slice_d);
          model_err_port  = int'(mem_error_port_d);
          model_err_line  = mem_error_line_d;
        end else begin
          for (int s = NumSlices - 1; s >= 0; s--) begin
            if (ev_ecc_valid[s] && ev_ecc_uncorr[s]) begin
              model_err_type  = 3'd2;
              model_err_slice = s;
              model_err_port  = port_of(ev_ecc_line[s]);
              model_err_line  = ev_ecc_line[s];
            end
          end
        end
      end

      for (int s = 0; s < NumSlices; s++) begin
        for (int e = 0; e < NumEvents; e++) begin
          if (ev_pulse_all[s][e]) begin
            model_count[s][e] = model_count[s][e] + 1;
          end
        end
      end
      mem_write_error_d = mem_write_error;
      mem_read_error_d  = mem_read_error;
      mem_error_valid_d = mem_error_valid;
    end
    mem_error_read_d  = mem_error_read;
    mem_error_line_d  = mem_error_line;
    mem_error_slice_d = mem_error_slice;
    mem_error_port_d  = mem_error_port;
  end

  // the capped remap period leaves from a register, one cycle after the register it follows
  logic [31:0] period_seen;

  // outputs against the model, every cycle
  always @(posedge clk) begin
    #2;
    if (!rst_n) begin
      period_seen = 32'd100000;
    end
    if (rst_n) begin
      logic [31:0] policy;
      logic [31:0] period;
      check(irq == |(model_status & rw_value[RegIrqEnable][7:0]), "irq against status and enable");
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        check(part_mask[p] == rw_value[reg_part_mask(p)][11:0], $sformatf("partition %0d mask", p));
      end
      check(drain_share_enable == rw_value[RegMemportCtrl][0], "drain share enable");
      check(drain_share == rw_value[RegMemportCtrl][7:4], "drain share");
      check(drain_reserve == rw_value[RegMemportCtrl][15:8], "drain reserve");
      check(rsv_enable == rw_value[RegRsvEnable][15:0], "reserve enable");
      policy = rw_value[RegPolicyCtrl];
      check(rif.policy_enable == policy[0], "policy enable");
      check(rif.policy_hysteresis == policy[7:4], "policy hysteresis");
      check(rif.policy_min_live == policy[12:8], "policy minimum live slices");
      check(rif.policy_low_pct == policy[23:16], "policy low percentage");
      check(rif.policy_high_pct == policy[31:24], "policy high percentage");
      period = period_seen;
      check(rif.remap_period == (period < 1024 ? 32'd1024 : period > 32'h0FFF_FFFF ?
                                 32'h0FFF_FFFF : period), "remap period");
      period_seen = rw_value[RegRemapPeriod];
      check(rif.seq_steal == rw_value[RegSeqCtrl][3:0], "sequencer steal rate");
      check(rif.walk_base == {rw_value[RegWalkBaseHi][15:0], rw_value[RegWalkBaseLo][31:6]},
            "walk base");
      check(rif.walk_limit == {rw_value[RegWalkLimitHi][15:0], rw_value[RegWalkLimitLo][31:6]},
            "walk limit");
      for (int i = 0; i < 8; i++) begin
        check(rif.walk_buckets[i*32+:32] == rw_value[reg_walk_buckets(i)], $sformatf(
              "walk bucket mask word %0d", i));
      end

      // command strobes, one cycle after the write
      if (rif.cmd_valid) begin
        cmd_seen++;
        if (cmd_queue.size() == 0) begin
          check(1'b0, "command strobe without a command write");
        end else begin
          cmd_expect_t want;
          want = cmd_queue.pop_front();
          check(want.due == cycle, $sformatf(
                "command strobe in cycle %0d, expected %0d", cycle, want.due));
          check(
              rif.cmd_op == reconfig_cmd_e'(want.op) && rif.cmd_slice == want.slice &&
                    rif.cmd_bucket == want.bucket,
              "command fields");
        end
      end
      if (rif.walk_valid) begin
        walk_seen++;
        if (walk_queue.size() == 0) begin
          check(1'b0, "walk strobe without a walk write");
        end else begin
          walk_expect_t want;
          want = walk_queue.pop_front();
          check(want.due == cycle, $sformatf(
                "walk strobe in cycle %0d, expected %0d", cycle, want.due));
          check(
              rif.walk_op == walk_op_e'({1'b0, want.op}) &&
                    rif.walk_filter == walk_filter_e'(want.filter) &&
                    rif.walk_slice == want.slice && rif.walk_steal == want.steal,
              "walk fields");
        end
      end
      // period restart, two cycles after the write
      if (rif.remap_restart) begin
        restart_seen++;
        check(restart_queue.size() != 0 && restart_queue[0] == cycle, "period restart without a REMAP_PERIOD write");
        if (restart_queue.size() != 0) void'(restart_queue.pop_front());
      end
      check(restart_queue.size() == 0 || restart_queue[0] >= cycle, "period restart missing");
      check(cmd_queue.size() == 0 || cmd_queue[0].due >= cycle, "command strobe missing");
      check(walk_queue.size() == 0 || walk_queue[0].due >= cycle, "walk strobe missing");
    end
  end

  // APB master

  task automatic apb(input logic write, input int addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = 12'(addr);
    pwdata = data;
    pstrb = write ? strb : 4'b0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    #4;
    check(pready, "pready low in an access phase");
    rdata = prdata;
    err = pslverr;
    two_data = prdata_two;
    two_err = pslverr_two;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic read_check(int addr);
    logic [31:0] data;
    logic [31:0] want;
    logic err;
    logic mapped;
    apb(1'b0, addr, '0, '0, data, err);
    mapped = expected(addr, want);
    check(err == !mapped, $sformatf("PSLVERR %0d on read of %h", err, addr));
    check(data == want, $sformatf("read %h gave %h, expected %h", addr, data, want));
  endtask

  // registers that the two-slice build shows as the full one does, with its missing slices at zero
  task automatic read_two_check(int addr);
    logic [31:0] want;
    logic mapped;
    read_check(addr);
    mapped = expected(addr, want);
    if (addr >= 'h100 && addr < 'h500 && (addr - 'h100) / 'h40 >= TwoSlices) begin
      want = '0;
    end
    if (addr >= 'h500 && addr < 'h580 && ((addr - 'h500) % 'h40) / 4 >= TwoSlices) begin
      want = '0;
    end
    if (addr == RegSliceStatus || addr == RegSliceService) begin
      want &= 32'h0003_0003;
    end
    if (addr == RegRsvEnable) begin
      want &= 32'h0000_0003;
      check(rsv_enable_two == MAX_SLICES'(want), "two-slice build: reserve enable outputs");
    end
    check(two_err == !mapped, $sformatf("two-slice build: PSLVERR %0d on read of %h", two_err, addr
          ));
    check(two_data == want, $sformatf(
          "two-slice build: read %h gave %h, expected %h", addr, two_data, want));
  endtask

  task automatic read_two_map();
    for (int a = 0; a < 'h1000; a += 4) begin
      if (a == RegIrqStatus || a == RegErrAddrLo || a == RegErrAddrHi || a == RegErrInfo ||
          a == RegWalkStatus) begin
        continue;
      end
      read_two_check(a);
    end
  endtask

  task automatic write_check(int addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] rdata;
    logic [31:0] want;
    logic err;
    logic mapped;
    mapped = expected(addr, want);
    apb(1'b1, addr, data, strb, rdata, err);
    check(err == !mapped, $sformatf("PSLVERR %0d on write of %h", err, addr));
  endtask

  task automatic read_map();
    for (int a = 0; a < 'h1000; a += 4) begin
      read_check(a);
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic expect_status(int bit_index, logic value, string what);
    read_check(RegIrqStatus);
    check(model_status[bit_index] == value, what);
  endtask

  // one-cycle pulse of a memory port error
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

  // one-cycle uncorrectable ECC report of a slice
  task automatic pulse_ecc(int slice, line_addr_t line, logic uncorrectable, logic corrected);
    @(negedge clk);
    ev_ecc_valid[slice] = 1'b1;
    ev_ecc_uncorr[slice] = uncorrectable;
    ev_ecc_line[slice] = line;
    ev_force[slice][EVT_ECC_UNCORR] = uncorrectable;
    ev_force[slice][EVT_ECC_CORR] = corrected;
    @(negedge clk);
    ev_ecc_valid = '0;
    ev_ecc_uncorr = '0;
    ev_force[slice] = '0;
  endtask

  // one-cycle pulse of an interrupt cause
  task automatic raise_cause(int cause);
    int slice;
    slice = $urandom_range(NumSlices - 1);
    case (cause)
      IrqMemWrite:  pulse_mem_error(1'b0, 42'($urandom) << 10, slice, $urandom_range(3));
      IrqMemRead:   pulse_mem_error(1'b1, 42'($urandom) << 10, slice, $urandom_range(3));
      IrqEccUncorr: pulse_ecc(slice, 42'($urandom), 1'b1, 1'b0);
      IrqEccCorr:   pulse_ecc(slice, 42'($urandom), 1'b0, 1'b1);
      default: begin
        @(negedge clk);
        case (cause)
          IrqWalkDone: rif.walk_done[slice] = 1'b1;
          IrqReconfigDone: rif.seq_done = 1'b1;
          IrqMoveRejected: rif.move_rejected = 1'b1;
          default: begin
            if ($urandom_range(1) == 0) begin
              rif.cmd_refused = 1'b1;
            end else begin
              rif.walk_refused[slice] = 1'b1;
            end
          end
        endcase
        @(negedge clk);
        rif.walk_done = '0;
        rif.walk_refused = '0;
        rif.seq_done = 1'b0;
        rif.move_rejected = 1'b0;
        rif.cmd_refused = 1'b0;
      end
    endcase
  endtask

  task automatic randomize_inputs();
    rif.slice_powered = 16'($urandom);
    rif.slice_tags_ready = 16'($urandom);
    rif.slice_in_service = 16'($urandom);
    rif.walk_busy = 16'($urandom);
    rif.seq_busy = 1'($urandom);
    rif.seq_kind = seq_kind_e'($urandom_range(3));
    rif.seq_slice = 4'($urandom);
    rif.seq_bucket = 8'($urandom);
    rif.seq_denied = 1'($urandom);
    for (int s = 0; s < MAX_SLICES; s++) begin
      rif.usage_current[s] = $urandom;
      rif.usage_last[s] = $urandom;
    end
    rif.usage_total_last = $urandom;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      bucket_slice[b] = 4'($urandom);
      bucket_state[b] = bucket_state_e'($urandom_range(2));
    end
  endtask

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
    cmd_seen = 0;
    restart_seen = 0;
    walk_seen = 0;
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
    rif.slice_powered = '1;
    rif.slice_tags_ready = '1;
    rif.slice_in_service = '1;
    rif.walk_busy = '0;
    rif.seq_busy = 1'b0;
    rif.seq_kind = SEQ_NONE;
    rif.seq_slice = '0;
    rif.seq_bucket = '0;
    rif.seq_denied = 1'b0;
    rif.usage_current = '0;
    rif.usage_last = '0;
    rif.usage_total_last = '0;
    rif.walk_done = '0;
    rif.walk_refused = '0;
    rif.seq_done = 1'b0;
    rif.move_rejected = 1'b0;
    rif.cmd_refused = 1'b0;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      bucket_slice[b] = slice_idx_t'(b % NumSlices);
      bucket_state[b] = BKT_NORMAL;
    end
    mem_write_error = 1'b0;
    mem_read_error  = 1'b0;
    mem_error_valid = 1'b0;
    mem_error_read  = 1'b0;
    mem_error_line  = '0;
    mem_error_slice = '0;
    mem_error_port  = '0;
    model_define();
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // reset values, and every byte offset of the 4 KiB space for PSLVERR
    read_map();
    read_two_check(RegRsvEnable);
    write_check(RegRsvEnable, 32'hFFFF_FFFF, 4'hF);
    read_two_check(RegRsvEnable);
    for (int a = 1; a < 'h1000; a += 4) begin
      read_check(a);
      read_check(a + 1);
      read_check(a + 2);
    end

    // writes to unmapped offsets answer PSLVERR and change nothing
    for (int a = 0; a < 'h1000; a++) begin
      logic [31:0] unused;
      if (!expected(a, unused)) begin
        write_check(a, $urandom, 4'hF);
      end
    end
    // writes to read-only registers are ignored without error
    write_check(RegId, 32'h0, 4'hF);
    write_check(RegVersion, 32'hFFFF_FFFF, 4'hF);
    write_check(RegErrAddrLo, 32'hFFFF_FFFF, 4'hF);
    write_check(RegErrAddrHi, 32'hFFFF_FFFF, 4'hF);
    write_check(RegSliceStatus, 32'hFFFF_FFFF, 4'hF);
    write_check(RegSliceService, 32'hFFFF_FFFF, 4'hF);
    write_check(RegSeqStatus, 32'hFFFF_FFFF, 4'hF);
    write_check(RegUsageTotal, 32'hFFFF_FFFF, 4'hF);
    for (int k = 0; k < 16; k++) begin
      write_check(reg_event($urandom_range(15), $urandom_range(9)), $urandom, 4'hF);
      write_check(reg_usage_cur($urandom_range(15)), $urandom, 4'hF);
      write_check(reg_usage_last($urandom_range(15)), $urandom, 4'hF);
      write_check(reg_bucket_table($urandom_range(63)), $urandom, 4'hF);
    end
    read_map();
    check(cmd_seen == 0 && walk_seen == 0, "no command strobe from unmapped or read-only writes");

    // every read-write register under random data and strobes
    for (int k = 0; k < 600; k++) begin
      int addrs[$];
      int addr;
      foreach (rw_bits[a]) begin
        addrs.push_back(a);
      end
      addr = addrs[$urandom_range(addrs.size()-1)];
      write_check(addr, $urandom, 4'($urandom));
      read_check(addr);
    end
    // every writable bit set and cleared
    foreach (rw_bits[a]) begin
      write_check(a, 32'hFFFF_FFFF, 4'hF);
      read_check(a);
      write_check(a, 32'h0, 4'hF);
      read_check(a);
    end
    // remap periods on both sides of the minimum
    write_check(RegRemapPeriod, 32'd1023, 4'hF);
    read_check(RegRemapPeriod);
    write_check(RegRemapPeriod, 32'd1024, 4'hF);
    write_check(RegRemapPeriod, 32'd1025, 4'hF);
    write_check(RegRemapPeriod, 32'd0, 4'hF);
    read_check(RegRemapPeriod);
    // and of the maximum, which reads back as written
    write_check(RegRemapPeriod, 32'h0FFF_FFFF, 4'hF);
    write_check(RegRemapPeriod, 32'h1000_0000, 4'hF);
    read_check(RegRemapPeriod);
    write_check(RegRemapPeriod, 32'h8000_0000, 4'hF);
    write_check(RegRemapPeriod, 32'h0001_86A0, 4'hF);
    // a write without strobes restarts nothing
    write_check(RegRemapPeriod, 32'h0000_0400, 4'h0);
    write_check(RegRemapPeriod, 32'h0001_86A0, 4'h2);
    wait_cycles(3);
    check(restart_seen >= 11 && restart_queue.size() == 0, $sformatf("%0d period restarts seen", restart_seen));
    write_check(RegIrqEnable, 32'h0, 4'hF);

    // status inputs from the controller and the bucket table
    for (int k = 0; k < 6; k++) begin
      randomize_inputs();
      read_map();
    end
    read_two_map();
    write_check(RegRsvEnable, 32'hFFFF_FFFF, 4'hF);
    read_two_check(RegRsvEnable);

    // event counters
    pulses_on = 1'b1;
    wait_cycles(3000);
    pulses_on = 1'b0;
    wait_cycles(2);
    for (int s = 0; s < NumSlices; s++) begin
      for (int e = 0; e < NumEvents + 6; e++) begin
        read_two_check(reg_event(s, e));
      end
    end
    write_check(RegIrqStatus, 32'hFF, 4'h1);

    // each cause sets its status bit whatever the enable, and raises irq only when enabled
    for (int cause = 0; cause < 8; cause++) begin
      write_check(RegIrqEnable, 32'hFF & ~(32'(1) << cause), 4'h1);
      raise_cause(cause);
      wait_cycles(2);
      expect_status(cause, 1'b1, $sformatf("cause %0d sets its bit while disabled", cause));
      check(!irq, $sformatf("irq low with cause %0d disabled", cause));
      write_check(RegIrqEnable, 32'(1) << cause, 4'h1);
      wait_cycles(2);
      check(irq, $sformatf("irq high once cause %0d is enabled", cause));
      write_check(RegIrqStatus, 32'hFF & ~(32'(1) << cause), 4'h1);
      wait_cycles(2);
      check(irq, $sformatf("irq kept by cause %0d while other bits are cleared", cause));
      write_check(RegIrqStatus, 32'(1) << cause, 4'h0);
      wait_cycles(2);
      check(irq, $sformatf("irq kept by cause %0d after a write without strobes", cause));
      write_check(RegIrqStatus, 32'(1) << cause, 4'h1);
      wait_cycles(2);
      expect_status(cause, 1'b0, $sformatf("cause %0d cleared", cause));
      check(!irq, $sformatf("irq low after cause %0d is cleared", cause));
      raise_cause(cause);
      wait_cycles(2);
      check(irq, $sformatf("irq high when cause %0d comes again", cause));
      write_check(RegIrqStatus, 32'hFF, 4'h1);
      write_check(RegErrInfo, 32'h1, 4'h1);
      wait_cycles(2);
      check(!irq, "irq low after clearing every bit");
    end
    write_check(RegIrqEnable, 32'hFF, 4'hF);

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
    expect_status(IrqMemWrite, 1'b1, "status set in the cycle of its clear");
    write_check(RegIrqStatus, 32'hFF, 4'h1);
    write_check(RegErrInfo, 32'h1, 4'h1);
    read_check(RegErrInfo);

    // error log: first error kept, later ones set OVERFLOW
    pulse_mem_error(1'b0, 42'h123_4567_89AB, 3, 2);
    read_check(RegErrInfo);
    read_check(RegErrAddrLo);
    read_check(RegErrAddrHi);
    check(model_err_valid && !model_err_overflow, "first error logged without overflow");
    pulse_mem_error(1'b1, 42'h3FF_0000_1111, 9, 1);
    read_check(RegErrInfo);
    read_check(RegErrAddrLo);
    read_check(RegErrAddrHi);
    check(model_err_overflow && model_err_type == 3'd0, "second error sets overflow only");
    pulse_ecc(5, 42'h0F0_F0F0_F0F0, 1'b1, 1'b0);
    read_check(RegErrInfo);
    read_check(RegErrAddrLo);
    // VALID needs its byte strobe, and the clear takes OVERFLOW with it
    write_check(RegErrInfo, 32'h1, 4'hE);
    read_check(RegErrInfo);
    write_check(RegErrInfo, 32'h1_0000, 4'hF);
    read_check(RegErrInfo);
    write_check(RegErrInfo, 32'h1, 4'h1);
    read_check(RegErrInfo);
    check(!model_err_valid && !model_err_overflow, "log cleared");

    // read error logged after the clear, then an ECC error
    pulse_mem_error(1'b1, 42'h0AA_5555_0001, 12, 3);
    read_check(RegErrInfo);
    read_check(RegErrAddrLo);
    read_check(RegErrAddrHi);
    write_check(RegErrInfo, 32'h1, 4'h1);
    pulse_ecc(7, 42'h2BC_DEF0_1234, 1'b1, 1'b0);
    read_check(RegErrInfo);
    read_check(RegErrAddrLo);
    read_check(RegErrAddrHi);
    check(model_err_type == 3'd2 && model_err_slice == 7, "uncorrectable ECC logged");
    write_check(RegErrInfo, 32'h1, 4'h1);

    // a corrected line is not logged
    pulse_ecc(2, 42'h111_2222_3333, 1'b0, 1'b1);
    read_check(RegErrInfo);
    check(!model_err_valid, "corrected line not logged");

    // simultaneous errors: memory first, then the lowest slice, with OVERFLOW
    @(negedge clk);
    ev_ecc_valid[9]  = 1'b1;
    ev_ecc_uncorr[9] = 1'b1;
    ev_ecc_line[9]   = 42'h2AA_0000_0009;
    ev_ecc_valid[4]  = 1'b1;
    ev_ecc_uncorr[4] = 1'b1;
    ev_ecc_line[4]   = 42'h155_0000_0004;
    @(negedge clk);
    ev_ecc_valid  = '0;
    ev_ecc_uncorr = '0;
    read_check(RegErrInfo);
    read_check(RegErrAddrLo);
    check(model_err_slice == 4 && model_err_overflow, "lowest slice logged, overflow set");
    // the memory port's report is registered at the border, so it goes one cycle ahead to meet the
    // slice's report at the log
    write_check(RegErrInfo, 32'h1, 4'h1);
    fork
      pulse_mem_error(1'b1, 42'h001_0000_00C0, 1, 0);
      begin
        @(negedge clk);
        pulse_ecc(6, 42'h002_0000_0006, 1'b1, 1'b1);
      end
    join
    read_check(RegErrInfo);
    read_check(RegErrAddrLo);
    check(model_err_type == 3'd1 && model_err_overflow, "memory error logged before ECC");
    write_check(RegErrInfo, 32'h1, 4'h1);
    @(negedge clk);
    mem_write_error = 1'b1;
    mem_read_error  = 1'b1;
    mem_error_valid = 1'b1;
    mem_error_read  = 1'b1;
    mem_error_line  = 42'h0CC_0000_1000;
    @(negedge clk);
    mem_write_error = 1'b0;
    mem_read_error  = 1'b0;
    mem_error_valid = 1'b0;
    read_check(RegErrInfo);
    check(model_err_overflow, "read and write error in one cycle set overflow");

    // an error in the cycle of the clear is logged as the new first error
    fork
      write_check(RegErrInfo, 32'h1, 4'h1);
      begin
        @(negedge clk);
        @(negedge clk);
        ev_ecc_valid[13]  = 1'b1;
        ev_ecc_uncorr[13] = 1'b1;
        ev_ecc_line[13]   = 42'h1FE_DCBA_9876;
        @(negedge clk);
        ev_ecc_valid  = '0;
        ev_ecc_uncorr = '0;
      end
    join
    read_check(RegErrInfo);
    read_check(RegErrAddrLo);
    read_check(RegErrAddrHi);
    check(model_err_valid && model_err_slice == 13 && !model_err_overflow,
          "error in the cycle of the clear logged");
    write_check(RegErrInfo, 32'h1, 4'h1);
    write_check(RegIrqStatus, 32'hFF, 4'h1);

    // command strobes: only full-strobe writes act, once each
    for (int k = 0; k < 200; k++) begin
      logic [3:0] strb;
      strb = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
      if ($urandom_range(1) == 0) begin
        write_check(RegCmd, $urandom, strb);
      end else begin
        write_check(RegWalkBaseLo + 4 * $urandom_range(3), $urandom, 4'($urandom));
        write_check(reg_walk_buckets($urandom_range(7)), $urandom, 4'($urandom));
        write_check(RegWalkCtrl, $urandom, strb);
      end
      if ($urandom_range(3) == 0) begin
        read_check(RegCmd);
        read_check(RegWalkCtrl);
        read_check(RegIrqStatus);
        read_check(RegWalkStatus);
      end
      if ($urandom_range(7) == 0) begin
        write_check(RegIrqStatus, 32'hFF, 4'h1);
        write_check(RegWalkStatus, $urandom, 4'($urandom));
      end
    end
    wait_cycles(3);
    read_check(RegIrqStatus);
    read_check(RegWalkStatus);
    check(cmd_seen > 40 && walk_seen > 20, $sformatf(
          "%0d command and %0d walk strobes seen", cmd_seen, walk_seen));
    check(cmd_queue.size() == 0 && walk_queue.size() == 0, "every command strobe seen");

    // malformed commands are refused here
    write_check(RegIrqStatus, 32'hFF, 4'h1);
    write_check(RegWalkStatus, 32'hFFFF_FFFF, 4'hF);
    write_check(RegCmd, 32'h0000_1233, 4'hF);
    wait_cycles(2);
    expect_status(IrqCmdRefused, 1'b1, "CMD with OP 3 refused");
    write_check(RegIrqStatus, 32'hFF, 4'h1);
    write_check(RegWalkCtrl, 32'h0000_0150, 4'hF);
    wait_cycles(2);
    read_check(RegWalkStatus);
    expect_status(IrqCmdRefused, 1'b1, "walk with OP 0 refused");
    check(model_walk_refused == 16'h0020, "walk refusal on slice 5");
    write_check(RegIrqStatus, 32'hFF, 4'h1);
    write_check(RegWalkCtrl, 32'h0000_03ED, 4'hF);
    wait_cycles(2);
    read_check(RegWalkStatus);
    expect_status(IrqCmdRefused, 1'b1, "walk with FILTER 3 refused");

    // walk status from the controller, W1C per byte
    write_check(RegWalkStatus, 32'hFFFF_FFFF, 4'hF);
    for (int k = 0; k < 20; k++) begin
      @(negedge clk);
      rif.walk_done = 16'($urandom) & 16'($urandom);
      rif.walk_refused = 16'($urandom) & 16'($urandom) & 16'($urandom);
      @(negedge clk);
      rif.walk_done = '0;
      rif.walk_refused = '0;
      read_check(RegWalkStatus);
      read_check(RegIrqStatus);
      write_check(RegWalkStatus, $urandom, 4'($urandom));
      write_check(RegIrqStatus, 32'hFF, 4'h1);
      read_check(RegWalkStatus);
    end
    write_check(RegWalkStatus, 32'hFFFF_FFFF, 4'hF);
    read_check(RegWalkStatus);

    // reset in mid-traffic, then an access in the first cycle after it
    pulses_on = 1'b1;
    write_check(reg_part_mask(5), 32'h0, 4'hF);
    write_check(RegMemportCtrl, 32'h0, 4'h3);
    write_check(RegRsvEnable, 32'h0, 4'hF);
    write_check(RegPolicyCtrl, 32'h0, 4'hF);
    wait_cycles(50);
    #1 rst_n = 1'b0;
    pulses_on = 1'b0;
    wait_cycles(2);
    #1 rst_n = 1'b1;
    randomize_inputs();
    read_check(RegId);
    read_map();

    if (errors == 0) begin
      $display("PASS %0d checks in %0d cycles, %0d command and %0d walk strobes", checks, cycle,
               cmd_seen, walk_seen);
    end else begin
      $error("FAIL %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
