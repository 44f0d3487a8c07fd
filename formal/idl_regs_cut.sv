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

  // Firmware issues moves only, with the policy off and walks at full rate. Every way is
  // allocatable and reserve storage is on.
  logic move_valid;
  bucket_t move_bucket;
  slice_idx_t move_slice;

  always_comb begin
    if (move_valid) begin
      assume (int'(move_slice) < int'(NUM_SLICES));
    end
  end

  assign reconfig.policy_enable = 1'b0;
  assign reconfig.policy_low_pct = '0;
  assign reconfig.policy_high_pct = '0;
  assign reconfig.policy_hysteresis = '0;
  assign reconfig.policy_min_live = '0;
  assign reconfig.remap_period = '1;
  assign reconfig.remap_restart = 1'b0;
  assign reconfig.seq_steal = '0;
  assign reconfig.cmd_valid = move_valid;
  assign reconfig.cmd_op = RCMD_MOVE;
  assign reconfig.cmd_slice = move_slice;
  assign reconfig.cmd_bucket = move_bucket;
  assign reconfig.walk_valid = 1'b0;
  assign reconfig.walk_op = WALK_CLEAN;
  assign reconfig.walk_filter = WFILT_ALL;
  assign reconfig.walk_slice = '0;
  assign reconfig.walk_steal = '0;
  assign reconfig.walk_base = '0;
  assign reconfig.walk_limit = '0;
  assign reconfig.walk_buckets = '0;

  for (genvar part = 0; part < NUM_PARTITIONS; part++) begin : g_part
    assign part_mask[part] = '1;
  end

  assign drain_share_enable = 1'b0;
  assign drain_share = '0;
  assign drain_reserve = '0;
  assign rsv_enable = '1;

  // the APB side is not modelled
  assign prdata = '0;
  assign pready = 1'b1;
  assign pslverr = 1'b0;
  assign irq = 1'b0;

endmodule
