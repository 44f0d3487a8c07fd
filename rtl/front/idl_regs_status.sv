module idl_regs_status
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    localparam int unsigned IrqW = 8,
    localparam int unsigned ErrTypeW = 3,
    localparam int unsigned CounterW = 32
) (
    input logic clk,
    input logic rst_n,

    // decoded register writes
    input logic                  irq_status_write,
    input logic                  irq_enable_write,
    input logic                  walk_status_write,
    input logic                  err_info_write,
    input logic [APB_DATA_W-1:0] write_data,
    input logic [APB_DATA_W-1:0] write_bits,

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

    // reconfiguration causes
    input logic [MAX_SLICES-1:0] walk_done,
    input logic [MAX_SLICES-1:0] walk_refused,
    input logic                  seq_done,
    input logic                  move_rejected,
    input logic                  cmd_refused,

    // register contents
    output logic          [      IrqW-1:0] irq_status,
    output logic          [      IrqW-1:0] irq_enable,
    output logic          [MAX_SLICES-1:0] walk_status_done,
    output logic          [MAX_SLICES-1:0] walk_status_refused,
    output logic                           err_valid,
    output logic                           err_overflow,
    output logic          [  ErrTypeW-1:0] err_type,
    output slice_idx_t                     err_slice,
    output mem_port_idx_t                  err_port,
    output line_addr_t                     err_line,
    output logic          [  CounterW-1:0] event_count        [MAX_SLICES][NUM_EVENTS],

    output logic irq
);

  // interrupt causes
  localparam int unsigned IrqMemWrite = 0;
  localparam int unsigned IrqMemRead = 1;
  localparam int unsigned IrqEccUncorr = 2;
  localparam int unsigned IrqEccCorr = 3;
  localparam int unsigned IrqWalkDone = 4;
  localparam int unsigned IrqReconfigDone = 5;
  localparam int unsigned IrqMoveRejected = 6;
  localparam int unsigned IrqCmdRefused = 7;

  // error types of ERR_INFO
  localparam logic [ErrTypeW-1:0] ErrMemWrite = ErrTypeW'(0);
  localparam logic [ErrTypeW-1:0] ErrMemRead = ErrTypeW'(1);
  localparam logic [ErrTypeW-1:0] ErrEccUncorr = ErrTypeW'(2);

  localparam int unsigned WalkRefusedLsb = 16;

  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic [IrqW-1:0] irq_status_next;
  logic [IrqW-1:0] irq_enable_next;
  logic [MAX_SLICES-1:0] walk_done_clear;
  logic [MAX_SLICES-1:0] walk_refused_clear;

  logic [NUM_SLICES-1:0] ecc_uncorr;
  logic [NUM_SLICES-1:0] ecc_corr;
  line_addr_t ecc_line[NUM_SLICES];
  logic ecc_log_valid;
  slice_idx_t ecc_log_slice;
  line_addr_t ecc_log_line;
  logic ecc_several;
  logic error_arrives;
  logic error_dropped;
  logic err_valid_kept;

  // slice inputs
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_in
    assign ecc_uncorr[s] = events[s].ecc_valid && events[s].ecc_uncorrectable;
    // a line can hold a corrected and an uncorrectable word, so correction has its own pulse
    assign ecc_corr[s]   = events[s].pulse[EVT_ECC_CORR];
    assign ecc_line[s]   = events[s].ecc_line;
  end

  // interrupt status
  // A set in the cycle of its clear wins, so no event is lost.
  assign irq_set[IrqMemWrite] = mem_write_error;
  assign irq_set[IrqMemRead] = mem_read_error;
  assign irq_set[IrqEccUncorr] = |ecc_uncorr;
  assign irq_set[IrqEccCorr] = |ecc_corr;
  assign irq_set[IrqWalkDone] = |walk_done;
  assign irq_set[IrqReconfigDone] = seq_done;
  assign irq_set[IrqMoveRejected] = move_rejected;
  assign irq_set[IrqCmdRefused] = cmd_refused || (|walk_refused);

  assign irq_clear = irq_status_write ? (write_data[IrqW-1:0] & write_bits[IrqW-1:0]) : '0;
  assign irq_status_next = (irq_status & ~irq_clear) | irq_set;
  assign irq_enable_next = irq_enable_write ?
      ((irq_enable & ~write_bits[IrqW-1:0]) | (write_data[IrqW-1:0] & write_bits[IrqW-1:0])) :
      irq_enable;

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

  // walk status
  assign walk_done_clear = walk_status_write ?
      (write_data[0+:MAX_SLICES] & write_bits[0+:MAX_SLICES]) : '0;
  assign walk_refused_clear = walk_status_write ?
      (write_data[WalkRefusedLsb+:MAX_SLICES] & write_bits[WalkRefusedLsb+:MAX_SLICES]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_status_done <= '0;
      walk_status_refused <= '0;
    end else begin
      walk_status_done <= (walk_status_done & ~walk_done_clear) | walk_done;
      walk_status_refused <= (walk_status_refused & ~walk_refused_clear) | walk_refused;
    end
  end

  // error log, lowest slice first among simultaneous ECC errors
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

  // Two memory errors of one kind in one cycle reach here as one, so they cannot set OVERFLOW.
  assign ecc_several = (ecc_uncorr & (ecc_uncorr - 1'b1)) != '0;
  assign error_arrives = mem_error_valid || ecc_log_valid;
  assign error_dropped = (mem_write_error && mem_read_error) ||
      (mem_error_valid && ecc_log_valid) || ecc_several;
  assign err_valid_kept = err_valid && !(err_info_write && write_bits[0] && write_data[0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_overflow <= 1'b0;
      err_type <= '0;
      err_slice <= '0;
      err_port <= '0;
      err_line <= '0;
    end else begin
      err_valid <= err_valid_kept || error_arrives;
      if (err_valid_kept) begin
        err_overflow <= err_overflow || error_arrives;
      end else begin
        err_overflow <= error_dropped;
      end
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

  // event counters, zero for slices the build leaves out
  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_count
    for (genvar e = 0; e < NUM_EVENTS; e++) begin : g_event
      if (s < NUM_SLICES) begin : g_present
        always_ff @(posedge clk) begin
          if (!rst_n) begin
            event_count[s][e] <= '0;
          end else if (events[s].pulse[e]) begin
            event_count[s][e] <= event_count[s][e] + 1'b1;
          end
        end
      end else begin : g_absent
        assign event_count[s][e] = '0;
      end
    end
  end

endmodule
