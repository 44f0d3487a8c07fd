module idl_regs
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    localparam int unsigned ApbStrbW = APB_DATA_W / 8,
    localparam int unsigned ApbProtW = 3,
    localparam int unsigned ShareW = 4
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    // no writable field lies above bit 11
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  ApbStrbW-1:0] pstrb,
    // protection carries no meaning here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  ApbProtW-1:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq,

    // slice events and status
          idl_event_if.dst                  events          [NUM_SLICES],
    input logic            [NUM_SLICES-1:0] slice_powered,
    input logic            [NUM_SLICES-1:0] slice_tags_ready,

    // memory port errors
    input logic          mem_write_error,
    input logic          mem_read_error,
    input logic          mem_error_valid,
    input logic          mem_error_read,
    input line_addr_t    mem_error_line,
    input slice_idx_t    mem_error_slice,
    input mem_port_idx_t mem_error_port,

    // maintenance and reconfiguration
    input logic walk_done,
    input logic reconfig_done,
    input logic move_rejected,

    // configuration
    output way_mask_t              part_mask         [NUM_PARTITIONS],
    output logic                   drain_share_enable,
    output logic      [ShareW-1:0] drain_share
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
  localparam logic [APB_ADDR_W-1:0] AddrPartMask = 12'h040;
  localparam logic [APB_ADDR_W-1:0] AddrEvent = 12'h100;
  localparam int unsigned PartMaskSpan = NUM_PARTITIONS * 4;
  localparam int unsigned EventSliceSpan = 32'h20;
  localparam int unsigned EventSpan = NUM_SLICES * EventSliceSpan;
  localparam int unsigned EventSliceW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  localparam logic [APB_DATA_W-1:0] IdValue = 32'h4944_4C4C;
  localparam logic [APB_DATA_W-1:0] VersionValue = 32'h0001_0000;

  // interrupt sources
  localparam int unsigned IrqW = 7;
  localparam int unsigned IrqMemWrite = 0;
  localparam int unsigned IrqMemRead = 1;
  localparam int unsigned IrqEccUncorr = 2;
  localparam int unsigned IrqEccCorr = 3;
  localparam int unsigned IrqWalkDone = 4;
  localparam int unsigned IrqReconfigDone = 5;
  localparam int unsigned IrqMoveRejected = 6;

  // error types of ERR_INFO
  localparam int unsigned WordOffsetW = $clog2(ApbStrbW);
  localparam int unsigned ErrTypeW = 3;
  localparam logic [ErrTypeW-1:0] ErrMemWrite = ErrTypeW'(0);
  localparam logic [ErrTypeW-1:0] ErrMemRead = ErrTypeW'(1);
  localparam logic [ErrTypeW-1:0] ErrEccUncorr = ErrTypeW'(2);

  // field positions of ERR_INFO, SLICE_STATUS and MEMPORT_CTRL
  localparam int unsigned ErrTypeLsb = 1;
  localparam int unsigned ErrSliceLsb = 8;
  localparam int unsigned ErrPortLsb = 12;
  localparam int unsigned TagsReadyLsb = 16;
  localparam int unsigned ShareLsb = 4;

  localparam logic [ShareW-1:0] DrainShareReset = ShareW'(4);
  localparam int unsigned CounterW = 32;

  logic running;

  // state
  logic [IrqW-1:0] irq_status;
  logic [IrqW-1:0] irq_enable;
  logic [IrqW-1:0] irq_status_next;
  logic [IrqW-1:0] irq_enable_next;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic err_valid;
  logic [ErrTypeW-1:0] err_type;
  slice_idx_t err_slice;
  mem_port_idx_t err_port;
  line_addr_t err_line;
  logic [CounterW-1:0] counter[NUM_SLICES][NUM_EVENTS];

  // access decode
  logic setup;
  logic access;
  logic write_access;
  localparam int unsigned WriteW = NUM_WAYS;

  logic [WriteW-1:0] byte_mask;
  logic [APB_DATA_W-1:0] read_value;
  logic read_mapped;
  logic [APB_DATA_W-1:0] read_data;
  logic read_error;
  logic in_part_mask;
  logic in_event;
  logic [APB_ADDR_W-1:0] part_offset;
  logic [APB_ADDR_W-1:0] event_offset;
  logic [$clog2(NUM_PARTITIONS)-1:0] part_index;
  logic [EventSliceW-1:0] event_slice;
  logic [$clog2(NUM_EVENTS)-1:0] event_index;

  // new errors
  logic [NUM_SLICES-1:0] ecc_uncorr;
  logic [NUM_SLICES-1:0] ecc_corr;
  logic ecc_log_valid;
  slice_idx_t ecc_log_slice;
  line_addr_t ecc_log_line;
  logic err_valid_kept;
  line_addr_t ecc_line[NUM_SLICES];
  logic [NUM_EVENTS-1:0] event_pulse[NUM_SLICES];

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

  always_comb begin
    for (int i = 0; i < WriteW; i++) begin
      byte_mask[i] = pstrb[i/8];
    end
  end

  // address windows
  assign part_offset = paddr - AddrPartMask;
  assign event_offset = paddr - AddrEvent;
  assign in_part_mask = (paddr >= AddrPartMask) && (32'(part_offset) < PartMaskSpan);
  assign in_event = (paddr >= AddrEvent) && (32'(event_offset) < EventSpan);
  assign part_index = part_offset[2+:$clog2(NUM_PARTITIONS)];
  assign event_slice = EventSliceW'(event_offset >> $clog2(EventSliceSpan));
  // eight counters fit a slice's window of this map
  assign event_index = ($clog2(NUM_EVENTS))'(event_offset[4:2]);

  // slice inputs
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    assign ecc_uncorr[s] = events[s].ecc_valid && events[s].ecc_uncorrectable;
    // a line can hold a corrected and an uncorrectable word, so correction has its own pulse
    assign ecc_corr[s] = events[s].pulse[EVT_ECC_CORR];
    assign ecc_line[s] = events[s].ecc_line;
    assign event_pulse[s] = events[s].pulse;
  end

  // read mux
  always_comb begin
    read_value  = '0;
    read_mapped = 1'b1;
    if (paddr[WordOffsetW-1:0] != '0) begin
      read_mapped = 1'b0;
    end else if (in_part_mask) begin
      read_value = APB_DATA_W'(part_mask[part_index]);
    end else if (in_event) begin
      read_value = counter[event_slice][event_index];
    end else begin
      case (paddr)
        AddrId: read_value = IdValue;
        AddrVersion: read_value = VersionValue;
        AddrIrqStatus: read_value = APB_DATA_W'(irq_status);
        AddrIrqEnable: read_value = APB_DATA_W'(irq_enable);
        AddrErrAddrLo: read_value = {err_line[31-OFFSET_W:0], OFFSET_W'(0)};
        AddrErrAddrHi: read_value = APB_DATA_W'(err_line[LINE_ADDR_W-1-:ADDR_W-32]);
        AddrErrInfo: begin
          read_value[0] = err_valid;
          read_value[ErrTypeLsb+:ErrTypeW] = err_type;
          read_value[ErrSliceLsb+:SLICE_W] = err_slice;
          read_value[ErrPortLsb+:MEM_PORT_W] = err_port;
        end
        AddrSliceStatus: begin
          read_value[0+:NUM_SLICES] = slice_powered;
          read_value[TagsReadyLsb+:NUM_SLICES] = slice_tags_ready;
        end
        AddrMemportCtrl: begin
          read_value[0] = drain_share_enable;
          read_value[ShareLsb+:ShareW] = drain_share;
        end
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

  assign pready = running;
  assign prdata = access ? read_data : '0;
  assign pslverr = access && read_error;

  // interrupt status
  // A set in the cycle of a clear wins, so no event is lost.
  assign irq_set[IrqMemWrite] = mem_write_error;
  assign irq_set[IrqMemRead] = mem_read_error;
  assign irq_set[IrqEccUncorr] = |ecc_uncorr;
  assign irq_set[IrqEccCorr] = |ecc_corr;
  assign irq_set[IrqWalkDone] = walk_done;
  assign irq_set[IrqReconfigDone] = reconfig_done;
  assign irq_set[IrqMoveRejected] = move_rejected;
  assign irq_clear = (write_access && (paddr == AddrIrqStatus)) ?
      (pwdata[IrqW-1:0] & byte_mask[IrqW-1:0]) : '0;
  assign irq_status_next = (irq_status & ~irq_clear) | irq_set;

  always_comb begin
    irq_enable_next = irq_enable;
    if (write_access && (paddr == AddrIrqEnable)) begin
      irq_enable_next = (irq_enable & ~byte_mask[IrqW-1:0]) | (pwdata[IrqW-1:0] & byte_mask[IrqW-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq_enable <= irq_enable_next;
      irq <= |(irq_status_next & irq_enable_next);
    end
  end

  // error log
  always_comb begin
    ecc_log_valid = 1'b0;
    ecc_log_slice = '0;
    ecc_log_line  = '0;
    for (int s = NUM_SLICES - 1; s >= 0; s--) begin
      if (ecc_uncorr[s]) begin
        ecc_log_valid = 1'b1;
        ecc_log_slice = slice_idx_t'(s);
        ecc_log_line  = ecc_line[s];
      end
    end
  end

  assign err_valid_kept = err_valid &&
      !(write_access && (paddr == AddrErrInfo) && pstrb[0] && pwdata[0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_type  <= '0;
      err_slice <= '0;
      err_port  <= '0;
      err_line  <= '0;
    end else begin
      err_valid <= err_valid_kept || mem_error_valid || ecc_log_valid;
      if (!err_valid_kept && mem_error_valid) begin
        err_type  <= mem_error_read ? ErrMemRead : ErrMemWrite;
        err_slice <= mem_error_slice;
        err_port  <= mem_error_port;
        err_line  <= mem_error_line;
      end else if (!err_valid_kept && ecc_log_valid) begin
        err_type  <= ErrEccUncorr;
        err_slice <= ecc_log_slice;
        err_port  <= mem_port_of(ecc_log_line);
        err_line  <= ecc_log_line;
      end
    end
  end

  // configuration registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        part_mask[p] <= '1;
      end
      drain_share_enable <= 1'b1;
      drain_share <= DrainShareReset;
    end else if (write_access) begin
      if (in_part_mask && (paddr[WordOffsetW-1:0] == '0)) begin
        part_mask[part_index] <= (part_mask[part_index] & ~byte_mask[NUM_WAYS-1:0]) |
            (pwdata[NUM_WAYS-1:0] & byte_mask[NUM_WAYS-1:0]);
      end
      if ((paddr == AddrMemportCtrl) && pstrb[0]) begin
        drain_share_enable <= pwdata[0];
        drain_share <= pwdata[ShareLsb+:ShareW];
      end
    end
  end

  // event counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int e = 0; e < NUM_EVENTS; e++) begin
          counter[s][e] <= '0;
        end
      end
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int e = 0; e < NUM_EVENTS; e++) begin
          if (event_pulse[s][e]) begin
            counter[s][e] <= counter[s][e] + 1'b1;
          end
        end
      end
    end
  end

endmodule
