module idl_regs
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    localparam int unsigned ApbStrbW = APB_DATA_W / 8,
    localparam int unsigned ApbProtW = 3,
    localparam int unsigned ShareW = 4,
    localparam int unsigned ReserveW = 8
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [  ApbStrbW-1:0] pstrb,
    // protection carries no meaning here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  ApbProtW-1:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq,

    // slice events
    idl_event_if.dst events[NUM_SLICES],

    // memory port errors
    input logic          mem_write_error,
    input logic          mem_read_error,
    input logic          mem_error_valid,
    input logic          mem_error_read,
    input line_addr_t    mem_error_line,
    input slice_idx_t    mem_error_slice,
    input mem_port_idx_t mem_error_port,

    // bucket table readback
    input slice_idx_t    [NUM_BUCKETS-1:0] bucket_slice,
    input bucket_state_e [NUM_BUCKETS-1:0] bucket_state,

    // reconfiguration controller
    idl_reconfig_regs_if.regs reconfig,

    // configuration
    output way_mask_t                  part_mask         [NUM_PARTITIONS],
    output logic                       drain_share_enable,
    output logic      [    ShareW-1:0] drain_share,
    output logic      [  ReserveW-1:0] drain_reserve,
    output logic      [MAX_SLICES-1:0] rsv_enable
);

  // register map
  localparam logic [APB_ADDR_W-1:0] AddrId = 12'h000;
  localparam logic [APB_ADDR_W-1:0] AddrVersion = 12'h004;
  localparam logic [APB_ADDR_W-1:0] AddrIrqStatus = 12'h008;
  localparam logic [APB_ADDR_W-1:0] AddrIrqEnable = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] AddrErrAddrLo = 12'h010;
  localparam logic [APB_ADDR_W-1:0] AddrErrAddrHi = 12'h014;
  localparam logic [APB_ADDR_W-1:0] AddrErrInfo = 12'h018;
  localparam logic [APB_ADDR_W-1:0] AddrSliceStatus = 12'h020;
  localparam logic [APB_ADDR_W-1:0] AddrMemportCtrl = 12'h024;
  localparam logic [APB_ADDR_W-1:0] AddrSliceService = 12'h028;
  localparam logic [APB_ADDR_W-1:0] AddrRsvEnable = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] AddrPolicyCtrl = 12'h030;
  localparam logic [APB_ADDR_W-1:0] AddrRemapPeriod = 12'h034;
  localparam logic [APB_ADDR_W-1:0] AddrSeqCtrl = 12'h038;
  localparam logic [APB_ADDR_W-1:0] AddrSeqStatus = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] AddrCmd = 12'h080;
  localparam logic [APB_ADDR_W-1:0] AddrWalkCtrl = 12'h084;
  localparam logic [APB_ADDR_W-1:0] AddrWalkBaseLo = 12'h088;
  localparam logic [APB_ADDR_W-1:0] AddrWalkBaseHi = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] AddrWalkLimitLo = 12'h090;
  localparam logic [APB_ADDR_W-1:0] AddrWalkLimitHi = 12'h094;
  localparam logic [APB_ADDR_W-1:0] AddrWalkStatus = 12'h098;
  localparam logic [APB_ADDR_W-1:0] AddrUsageTotal = 12'h580;

  // register arrays, by the address bits above their index
  localparam int unsigned WordLsb = 2;
  localparam logic [5:0] PartMaskBlock = 6'h01;
  localparam logic [6:0] WalkBucketsBlock = 7'h05;
  localparam logic [5:0] EventFirstBlock = 6'h04;
  localparam logic [5:0] EventEndBlock = 6'h14;
  localparam logic [5:0] UsageCurBlock = 6'h14;
  localparam logic [5:0] UsageLastBlock = 6'h15;
  localparam logic [3:0] BucketTableBlock = 4'h6;
  localparam int unsigned WalkBucketRegs = NUM_BUCKETS / APB_DATA_W;
  localparam int unsigned BucketTableRegs = NUM_BUCKETS / ApbStrbW;
  localparam int unsigned BucketFieldW = 8;

  localparam logic [APB_DATA_W-1:0] IdValue = 32'h4944_4C4C;
  localparam logic [APB_DATA_W-1:0] VersionValue = 32'h0002_0000;

  // field positions
  localparam int unsigned IrqW = 8;
  localparam int unsigned ErrTypeW = 3;
  localparam int unsigned CounterW = 32;
  localparam int unsigned ErrTypeLsb = 1;
  localparam int unsigned ErrSliceLsb = 8;
  localparam int unsigned ErrPortLsb = 12;
  localparam int unsigned ErrOverflowBit = 16;
  localparam int unsigned UpperLsb = 16;
  localparam int unsigned ShareLsb = 4;
  localparam int unsigned ReserveLsb = 8;
  localparam int unsigned HystLsb = 4;
  localparam int unsigned MinLiveLsb = 8;
  localparam int unsigned LowPctLsb = 16;
  localparam int unsigned HighPctLsb = 24;
  localparam int unsigned SeqKindLsb = 1;
  localparam int unsigned SeqSliceLsb = 4;
  localparam int unsigned SeqBucketLsb = 8;
  localparam int unsigned SeqDeniedBit = 16;
  localparam int unsigned OpW = 2;
  localparam int unsigned CmdSliceLsb = 4;
  localparam int unsigned CmdBucketLsb = 8;
  localparam int unsigned WalkFilterLsb = 2;
  localparam int unsigned WalkSliceLsb = 4;
  localparam int unsigned WalkStealLsb = 8;
  localparam int unsigned AddrHiW = ADDR_W - 32;
  localparam int unsigned MinLiveW = SLICE_W + 1;

  // reset values
  localparam logic [ShareW-1:0] DrainShareReset = ShareW'(3);
  localparam logic [ReserveW-1:0] DrainReserveReset = ReserveW'(96);
  localparam logic [HYST_W-1:0] HystReset = HYST_W'(4);
  localparam logic [MinLiveW-1:0] MinLiveReset = MinLiveW'(8);
  localparam logic [PCT_W-1:0] LowPctReset = PCT_W'(2);
  localparam logic [PCT_W-1:0] HighPctReset = PCT_W'(12);
  localparam logic [PERIOD_W-1:0] RemapPeriodReset = PERIOD_W'(100000);
  localparam logic [PERIOD_W-1:0] RemapPeriodMin = PERIOD_W'(1024);
  localparam logic [PERIOD_W-1:0] RemapPeriodMax = PERIOD_W'(32'h0FFF_FFFF);
  localparam logic [STEAL_W-1:0] SeqStealReset = STEAL_W'(1);
  localparam int unsigned PeriodMinLsb = 10;
  localparam int unsigned PeriodMaxLsb = 28;

  // command encodings that the controller never sees
  localparam logic [OpW-1:0] CmdOpUnused = 2'd3;
  localparam logic [OpW-1:0] WalkOpNone = 2'd0;
  localparam logic [OpW-1:0] WalkFilterUnused = 2'd3;

  logic running;

  // access decode
  logic setup;
  logic access;
  logic write_access;
  logic full_strobe;
  logic [APB_DATA_W-1:0] write_bits;
  logic [3:0] word_index;
  logic [5:0] word_block;
  logic in_part_mask;
  logic in_walk_buckets;
  logic in_event;
  logic in_usage_cur;
  logic in_usage_last;
  logic in_bucket_table;
  logic [SLICE_W-1:0] event_slice;
  logic [3:0] event_index;
  logic [$clog2(BucketTableRegs)-1:0] bucket_reg;

  logic [APB_DATA_W-1:0] read_value;
  logic read_mapped;
  logic [APB_DATA_W-1:0] read_data;
  logic read_error;

  // read-write registers
  logic [HYST_W-1:0] policy_hysteresis;
  logic [MinLiveW-1:0] policy_min_live;
  logic [PCT_W-1:0] policy_low_pct;
  logic [PCT_W-1:0] policy_high_pct;
  logic policy_enable;
  logic [PERIOD_W-1:0] remap_period;
  logic [STEAL_W-1:0] seq_steal;
  logic [APB_DATA_W-1:0] walk_base_lo;
  logic [AddrHiW-1:0] walk_base_hi;
  logic [APB_DATA_W-1:0] walk_limit_lo;
  logic [AddrHiW-1:0] walk_limit_hi;
  logic [APB_DATA_W-1:0] walk_buckets[WalkBucketRegs];

  // command strobes
  logic cmd_write;
  logic walk_write;
  logic cmd_malformed;
  logic walk_malformed;
  logic cmd_strobe;
  logic walk_strobe;
  logic cmd_local_refused;
  logic [MAX_SLICES-1:0] walk_local_refused;
  reconfig_cmd_e cmd_op;
  slice_idx_t cmd_slice;
  bucket_t cmd_bucket;
  walk_op_e walk_op;
  walk_filter_e walk_filter;
  slice_idx_t walk_slice;
  logic [STEAL_W-1:0] walk_steal;

  // status side
  logic irq_status_write;
  logic irq_enable_write;
  logic walk_status_write;
  logic err_info_write;
  logic [MAX_SLICES-1:0] walk_done;
  logic [MAX_SLICES-1:0] walk_refused;
  logic cmd_refused;
  logic [IrqW-1:0] irq_status;
  logic [IrqW-1:0] irq_enable;
  logic [MAX_SLICES-1:0] walk_status_done;
  logic [MAX_SLICES-1:0] walk_status_refused;
  logic err_valid;
  logic err_overflow;
  logic [ErrTypeW-1:0] err_type;
  slice_idx_t err_slice;
  mem_port_idx_t err_port;
  line_addr_t err_line;
  logic [CounterW-1:0] event_count[MAX_SLICES][NUM_EVENTS];
  logic [MAX_SLICES-1:0] slice_present;
  logic [USAGE_W-1:0] usage_current[MAX_SLICES];
  logic [USAGE_W-1:0] usage_last[MAX_SLICES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign setup = psel && !penable;
  assign access = psel && penable && running;
  assign write_access = access && pwrite;
  assign full_strobe = &pstrb;

  always_comb begin
    for (int i = 0; i < APB_DATA_W; i++) begin
      write_bits[i] = pstrb[i/8];
    end
  end

  // address windows
  assign word_index = paddr[WordLsb+:4];
  assign word_block = paddr[APB_ADDR_W-1-:6];
  assign in_part_mask = word_block == PartMaskBlock;
  assign in_walk_buckets = paddr[APB_ADDR_W-1-:7] == WalkBucketsBlock;
  assign in_event = (word_block >= EventFirstBlock) && (word_block < EventEndBlock);
  assign in_usage_cur = word_block == UsageCurBlock;
  assign in_usage_last = word_block == UsageLastBlock;
  assign in_bucket_table = paddr[APB_ADDR_W-1-:4] == BucketTableBlock;
  assign event_slice = SLICE_W'(word_block - EventFirstBlock);
  assign event_index = word_index;
  assign bucket_reg = paddr[WordLsb+:$clog2(BucketTableRegs)];

  // controller inputs, zero for slices the build leaves out
  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_slice_in
    assign slice_present[s] = s < NUM_SLICES;
    assign usage_current[s] = slice_present[s] ? reconfig.usage_current[s] : '0;
    assign usage_last[s] = slice_present[s] ? reconfig.usage_last[s] : '0;
  end

  // read mux
  always_comb begin
    read_value  = '0;
    read_mapped = 1'b1;
    if (paddr[WordLsb-1:0] != '0) begin
      read_mapped = 1'b0;
    end else if (in_part_mask) begin
      read_value = APB_DATA_W'(part_mask[word_index]);
    end else if (in_walk_buckets) begin
      read_value = walk_buckets[word_index[2:0]];
    end else if (in_event) begin
      if (32'(event_index) < NUM_EVENTS) begin
        read_value = event_count[event_slice][event_index];
      end else begin
        read_mapped = 1'b0;
      end
    end else if (in_usage_cur) begin
      read_value = usage_current[word_index];
    end else if (in_usage_last) begin
      read_value = usage_last[word_index];
    end else if (in_bucket_table) begin
      for (int k = 0; k < ApbStrbW; k++) begin
        read_value[k*BucketFieldW+:SLICE_W]   = bucket_slice[ApbStrbW*bucket_reg+k];
        read_value[k*BucketFieldW+SLICE_W+:2] = bucket_state[ApbStrbW*bucket_reg+k];
      end
    end else begin
      case (paddr)
        AddrId: read_value = IdValue;
        AddrVersion: read_value = VersionValue;
        AddrIrqStatus: read_value = APB_DATA_W'(irq_status);
        AddrIrqEnable: read_value = APB_DATA_W'(irq_enable);
        AddrErrAddrLo: read_value = {err_line[31-OFFSET_W:0], OFFSET_W'(0)};
        AddrErrAddrHi: read_value = APB_DATA_W'(err_line[LINE_ADDR_W-1-:AddrHiW]);
        AddrErrInfo: begin
          read_value[0] = err_valid;
          read_value[ErrTypeLsb+:ErrTypeW] = err_type;
          read_value[ErrSliceLsb+:SLICE_W] = err_slice;
          read_value[ErrPortLsb+:MEM_PORT_W] = err_port;
          read_value[ErrOverflowBit] = err_overflow;
        end
        AddrSliceStatus: begin
          read_value[0+:MAX_SLICES] = reconfig.slice_powered & slice_present;
          read_value[UpperLsb+:MAX_SLICES] = reconfig.slice_tags_ready & slice_present;
        end
        AddrMemportCtrl: begin
          read_value[0] = drain_share_enable;
          read_value[ShareLsb+:ShareW] = drain_share;
          read_value[ReserveLsb+:ReserveW] = drain_reserve;
        end
        AddrSliceService: begin
          read_value[0+:MAX_SLICES] = reconfig.slice_in_service & slice_present;
          read_value[UpperLsb+:MAX_SLICES] = reconfig.walk_busy & slice_present;
        end
        AddrRsvEnable: read_value = APB_DATA_W'(rsv_enable);
        AddrPolicyCtrl: begin
          read_value[0] = policy_enable;
          read_value[HystLsb+:HYST_W] = policy_hysteresis;
          read_value[MinLiveLsb+:MinLiveW] = policy_min_live;
          read_value[LowPctLsb+:PCT_W] = policy_low_pct;
          read_value[HighPctLsb+:PCT_W] = policy_high_pct;
        end
        AddrRemapPeriod: read_value = remap_period;
        AddrSeqCtrl: read_value = APB_DATA_W'(seq_steal);
        AddrSeqStatus: begin
          read_value[0] = reconfig.seq_busy;
          read_value[SeqKindLsb+:2] = reconfig.seq_kind;
          read_value[SeqSliceLsb+:SLICE_W] = reconfig.seq_slice;
          read_value[SeqBucketLsb+:BUCKET_W] = reconfig.seq_bucket;
          read_value[SeqDeniedBit] = reconfig.seq_denied;
        end
        AddrCmd, AddrWalkCtrl: read_value = '0;
        AddrWalkBaseLo: read_value = walk_base_lo;
        AddrWalkBaseHi: read_value = APB_DATA_W'(walk_base_hi);
        AddrWalkLimitLo: read_value = walk_limit_lo;
        AddrWalkLimitHi: read_value = APB_DATA_W'(walk_limit_hi);
        AddrWalkStatus: read_value = {walk_status_refused, walk_status_done};
        AddrUsageTotal: read_value = reconfig.usage_total_last;
        default: read_mapped = 1'b0;
      endcase
    end
  end

  // The read value is taken in the setup phase and shown in the access phase,
  // which keeps the counter mux off the output path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data  <= '0;
      read_error <= 1'b0;
    end else if (setup) begin
      read_data  <= read_mapped ? read_value : '0;
      read_error <= !read_mapped;
    end
  end

  assign pready  = running;
  assign prdata  = access ? read_data : '0;
  assign pslverr = access && read_error;

  // configuration registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        part_mask[p] <= '1;
      end
      drain_share_enable <= 1'b1;
      drain_share <= DrainShareReset;
      drain_reserve <= DrainReserveReset;
      rsv_enable <= slice_present;
      policy_enable <= 1'b0;
      policy_hysteresis <= HystReset;
      policy_min_live <= MinLiveReset;
      policy_low_pct <= LowPctReset;
      policy_high_pct <= HighPctReset;
      remap_period <= RemapPeriodReset;
      seq_steal <= SeqStealReset;
    end else if (write_access) begin
      if (in_part_mask && (paddr[WordLsb-1:0] == '0)) begin
        part_mask[word_index] <= (part_mask[word_index] & ~write_bits[NUM_WAYS-1:0]) |
            (pwdata[NUM_WAYS-1:0] & write_bits[NUM_WAYS-1:0]);
      end
      if ((paddr == AddrMemportCtrl) && pstrb[0]) begin
        drain_share_enable <= pwdata[0];
        drain_share <= pwdata[ShareLsb+:ShareW];
      end
      if ((paddr == AddrMemportCtrl) && pstrb[1]) begin
        drain_reserve <= pwdata[ReserveLsb+:ReserveW];
      end
      if (paddr == AddrRsvEnable) begin
        rsv_enable <= ((rsv_enable & ~write_bits[MAX_SLICES-1:0]) |
            (pwdata[MAX_SLICES-1:0] & write_bits[MAX_SLICES-1:0])) & slice_present;
      end
      if (paddr == AddrPolicyCtrl) begin
        if (pstrb[0]) begin
          policy_enable <= pwdata[0];
          policy_hysteresis <= pwdata[HystLsb+:HYST_W];
        end
        if (pstrb[1]) begin
          policy_min_live <= pwdata[MinLiveLsb+:MinLiveW];
        end
        if (pstrb[2]) begin
          policy_low_pct <= pwdata[LowPctLsb+:PCT_W];
        end
        if (pstrb[3]) begin
          policy_high_pct <= pwdata[HighPctLsb+:PCT_W];
        end
      end
      if (paddr == AddrRemapPeriod) begin
        remap_period <= (remap_period & ~write_bits) | (pwdata & write_bits);
      end
      if ((paddr == AddrSeqCtrl) && pstrb[0]) begin
        seq_steal <= pwdata[0+:STEAL_W];
      end
    end
  end

  // walk range and bucket mask
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_base_lo  <= '0;
      walk_base_hi  <= '0;
      walk_limit_lo <= '0;
      walk_limit_hi <= '0;
      for (int i = 0; i < WalkBucketRegs; i++) begin
        walk_buckets[i] <= '0;
      end
    end else if (write_access) begin
      if (paddr == AddrWalkBaseLo) begin
        walk_base_lo <= (walk_base_lo & ~write_bits) | (pwdata & write_bits);
      end
      if (paddr == AddrWalkBaseHi) begin
        walk_base_hi <= (walk_base_hi & ~write_bits[AddrHiW-1:0]) |
            (pwdata[AddrHiW-1:0] & write_bits[AddrHiW-1:0]);
      end
      if (paddr == AddrWalkLimitLo) begin
        walk_limit_lo <= (walk_limit_lo & ~write_bits) | (pwdata & write_bits);
      end
      if (paddr == AddrWalkLimitHi) begin
        walk_limit_hi <= (walk_limit_hi & ~write_bits[AddrHiW-1:0]) |
            (pwdata[AddrHiW-1:0] & write_bits[AddrHiW-1:0]);
      end
      if (in_walk_buckets && (paddr[WordLsb-1:0] == '0)) begin
        walk_buckets[word_index[2:0]] <= (walk_buckets[word_index[2:0]] & ~write_bits) |
            (pwdata & write_bits);
      end
    end
  end

  // command strobes
  // An encoding that names no operation is refused here and never reaches the controller.
  assign cmd_write = write_access && (paddr == AddrCmd) && full_strobe;
  assign walk_write = write_access && (paddr == AddrWalkCtrl) && full_strobe;
  assign cmd_malformed = pwdata[0+:OpW] == CmdOpUnused;
  assign walk_malformed = (pwdata[0+:OpW] == WalkOpNone) ||
      (pwdata[WalkFilterLsb+:2] == WalkFilterUnused);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_strobe <= 1'b0;
      cmd_local_refused <= 1'b0;
      cmd_op <= RCMD_POWER_DOWN;
      cmd_slice <= '0;
      cmd_bucket <= '0;
      walk_strobe <= 1'b0;
      walk_local_refused <= '0;
      walk_op <= WALK_CLEAN;
      walk_filter <= WFILT_ALL;
      walk_slice <= '0;
      walk_steal <= '0;
    end else begin
      cmd_strobe <= cmd_write && !cmd_malformed;
      cmd_local_refused <= (cmd_write && cmd_malformed) || (walk_write && walk_malformed);
      walk_strobe <= walk_write && !walk_malformed;
      walk_local_refused <= '0;
      if (walk_write && walk_malformed) begin
        walk_local_refused[pwdata[WalkSliceLsb+:SLICE_W]] <= 1'b1;
      end
      if (cmd_write) begin
        cmd_op <= reconfig_cmd_e'(pwdata[0+:OpW]);
        cmd_slice <= pwdata[CmdSliceLsb+:SLICE_W];
        cmd_bucket <= pwdata[CmdBucketLsb+:BUCKET_W];
      end
      if (walk_write) begin
        walk_op <= walk_op_e'({1'b0, pwdata[0+:OpW]});
        walk_filter <= walk_filter_e'(pwdata[WalkFilterLsb+:2]);
        walk_slice <= pwdata[WalkSliceLsb+:SLICE_W];
        walk_steal <= pwdata[WalkStealLsb+:STEAL_W];
      end
    end
  end

  // controller settings
  assign reconfig.policy_enable = policy_enable;
  assign reconfig.policy_low_pct = policy_low_pct;
  assign reconfig.policy_high_pct = policy_high_pct;
  assign reconfig.policy_hysteresis = policy_hysteresis;
  assign reconfig.policy_min_live = policy_min_live;
  // The cap keeps a period's total access count within USAGE_TOTAL. The capped length leaves
  // from a register of its own, because the controller compares and subtracts it further.
  logic [PERIOD_W-1:0] remap_period_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remap_period_out <= RemapPeriodReset;
    end else begin
      remap_period_out <= (|remap_period[PERIOD_W-1:PeriodMaxLsb]) ? RemapPeriodMax :
          (|remap_period[PERIOD_W-1:PeriodMinLsb]) ? remap_period : RemapPeriodMin;
    end
  end

  // period restart
  // The restart leaves one cycle after the write's own register, so that it meets the new capped
  // length at the controller.
  logic remap_written;
  logic remap_restart_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remap_written <= 1'b0;
      remap_restart_out <= 1'b0;
    end else begin
      remap_written <= write_access && (paddr == AddrRemapPeriod) && (|pstrb);
      remap_restart_out <= remap_written;
    end
  end

  assign reconfig.remap_period = remap_period_out;
  assign reconfig.remap_restart = remap_restart_out;
  assign reconfig.seq_steal = seq_steal;
  assign reconfig.cmd_valid = cmd_strobe;
  assign reconfig.cmd_op = cmd_op;
  assign reconfig.cmd_slice = cmd_slice;
  assign reconfig.cmd_bucket = cmd_bucket;
  assign reconfig.walk_valid = walk_strobe;
  assign reconfig.walk_op = walk_op;
  assign reconfig.walk_filter = walk_filter;
  assign reconfig.walk_slice = walk_slice;
  assign reconfig.walk_steal = walk_steal;
  assign reconfig.walk_base = {walk_base_hi, walk_base_lo[31:OFFSET_W]};
  assign reconfig.walk_limit = {walk_limit_hi, walk_limit_lo[31:OFFSET_W]};

  for (genvar i = 0; i < WalkBucketRegs; i++) begin : g_walk_buckets
    assign reconfig.walk_buckets[i*APB_DATA_W+:APB_DATA_W] = walk_buckets[i];
  end

  // interrupt, walk status, error log and event counters
  assign irq_status_write = write_access && (paddr == AddrIrqStatus);
  assign irq_enable_write = write_access && (paddr == AddrIrqEnable);
  assign walk_status_write = write_access && (paddr == AddrWalkStatus);
  assign err_info_write = write_access && (paddr == AddrErrInfo);
  assign walk_done = reconfig.walk_done & slice_present;
  assign walk_refused = (reconfig.walk_refused | walk_local_refused) & slice_present;
  assign cmd_refused = reconfig.cmd_refused || cmd_local_refused;

  // memory port errors, registered at the border
  logic mem_write_error_q;
  logic mem_read_error_q;
  logic mem_error_valid_q;
  logic mem_error_read_q;
  line_addr_t mem_error_line_q;
  slice_idx_t mem_error_slice_q;
  mem_port_idx_t mem_error_port_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_write_error_q <= 1'b0;
      mem_read_error_q  <= 1'b0;
      mem_error_valid_q <= 1'b0;
    end else begin
      mem_write_error_q <= mem_write_error;
      mem_read_error_q  <= mem_read_error;
      mem_error_valid_q <= mem_error_valid;
    end
  end

  always_ff @(posedge clk) begin
    mem_error_read_q  <= mem_error_read;
    mem_error_line_q  <= mem_error_line;
    mem_error_slice_q <= mem_error_slice;
    mem_error_port_q  <= mem_error_port;
  end

  idl_regs_status #(
      .NUM_SLICES(NUM_SLICES)
  ) u_status (
      .clk                (clk),
      .rst_n              (rst_n),
      .irq_status_write   (irq_status_write),
      .irq_enable_write   (irq_enable_write),
      .walk_status_write  (walk_status_write),
      .err_info_write     (err_info_write),
      .write_data         (pwdata),
      .write_bits         (write_bits),
      .events             (events),
      .mem_write_error    (mem_write_error_q),
      .mem_read_error     (mem_read_error_q),
      .mem_error_valid    (mem_error_valid_q),
      .mem_error_read     (mem_error_read_q),
      .mem_error_line     (mem_error_line_q),
      .mem_error_slice    (mem_error_slice_q),
      .mem_error_port     (mem_error_port_q),
      .walk_done          (walk_done),
      .walk_refused       (walk_refused),
      .seq_done           (reconfig.seq_done),
      .move_rejected      (reconfig.move_rejected),
      .cmd_refused        (cmd_refused),
      .irq_status         (irq_status),
      .irq_enable         (irq_enable),
      .walk_status_done   (walk_status_done),
      .walk_status_refused(walk_status_refused),
      .err_valid          (err_valid),
      .err_overflow       (err_overflow),
      .err_type           (err_type),
      .err_slice          (err_slice),
      .err_port           (err_port),
      .err_line           (err_line),
      .event_count        (event_count),
      .irq                (irq)
  );

endmodule
