module idl_slice
  import idl_pkg::*;
#(
    parameter int unsigned SETS = 1024,
    parameter int unsigned INPUT_DEPTH = 2,
    parameter int unsigned SLICE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic powered,

    idl_line_req_if.dst      line_req,
    idl_line_rsp_if.slice_src line_rsp,
    idl_retire_if.src        retire_report,
    idl_mem_req_if.src       mem_rd       [NUM_MEM_PORTS],
    idl_mem_req_if.src       mem_wr       [NUM_MEM_PORTS],
    idl_mem_rsp_if.dst       mem_rsp,
    idl_cfg_if.dst           cfg,
    idl_event_if.src         events,
    idl_slice_ctl_if.slice   ctl,

    output logic usage_access
);

  localparam int unsigned ResetStages = 2;
  localparam int unsigned RetireRsp = 0;
  localparam int unsigned RetireMshr = 1;
  localparam int unsigned RetireMerge = 2;
  localparam int unsigned RetireWbb = 3;
  localparam int unsigned RetireSources = RetireWbb + NUM_MEM_PORTS;
  localparam int unsigned RspReadShared = 8;

  // power isolation
  // The slice reset is released two cycles after the supply returns, so its flops
  // see reset edges on the restarted clock before any traffic. The global reset clears the
  // chain, so the slice enters reset one cycle after rst_n falls and leaves it two cycles
  // after rst_n rises. The slice reset thus leaves a flip-flop, and rst_n, which the border
  // budget gives half the period, reaches only the chain. In the first cycle of a global
  // reset every unit that the slice talks to is in reset itself. The RAMs see the slice as
  // unpowered until the release, which is when their models drop their contents.
  // Inside the slice, powered is left out of the reset and of the unit inputs: the clock gate
  // stops the slice clock in every cycle that powered is low, so no slice flop or RAM samples
  // them then, and the reset chain drops a cycle later. Only the ports take powered itself, which
  // keeps the wide reset and RAM enable fan-out off the powered path.
  logic [ResetStages-1:0] reset_chain;
  logic slice_rst_n;
  logic gated_clk;
  logic running;
  logic alive;

  always_ff @(posedge clk) begin
    if (!rst_n || !powered) begin
      reset_chain <= '0;
    end else begin
      reset_chain <= {reset_chain[ResetStages-2:0], 1'b1};
    end
  end

  assign slice_rst_n = reset_chain[ResetStages-1];
  assign running = slice_rst_n;
  assign alive = running && powered;

  idl_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (powered),
      .test_enable(1'b0),
      .gated_clk  (gated_clk)
  );

  // unit interfaces
  idl_line_req_if pipe_req ();
  idl_fill_if fill_link ();
  idl_walk_slot_if walk_slot ();
  idl_da_cmd_if da_cmd ();
  idl_da_merge_if da_merge ();
  idl_mshr_cmd_if mshr_cmd ();
  idl_wbb_alloc_if wbb_alloc ();
  idl_wbb_data_if wbb_data ();
  idl_slice_rsp_if da_rsp ();
  idl_slice_rsp_if mshr_rsp ();
  idl_mem_req_if mshr_mem[NUM_MEM_PORTS] ();
  idl_mem_req_if wbb_mem[NUM_MEM_PORTS] ();
  idl_mem_rsp_if fill_rsp ();
  idl_line_rsp_if rsp_out ();
  idl_retire_if retire_out ();
  idl_walker_ctl_if walk_ctl ();

  // input queue
  logic walker_done;
  logic tags_ready;
  logic input_full;
  logic input_empty;
  logic input_push;
  line_req_t input_head;
  // occupancy is checked on the queue itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(INPUT_DEPTH+1)-1:0] input_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tags_ready = alive && walker_done;
  assign line_req.ready = tags_ready && !input_full;
  assign input_push = line_req.valid && line_req.ready;
  assign usage_access = input_push;

  idl_fifo #(
      .WIDTH($bits(line_req_t)),
      .DEPTH(INPUT_DEPTH)
  ) u_input (
      .clk      (gated_clk),
      .rst_n    (slice_rst_n),
      .push     (input_push),
      .push_data(line_req.req),
      .full     (input_full),
      .pop      (pipe_req.valid && pipe_req.ready),
      .pop_data (input_head),
      .empty    (input_empty),
      .count    (input_count)
  );

  assign pipe_req.valid = !input_empty;
  assign pipe_req.req   = input_head;

  // tag pipeline
  logic ack_valid;
  slice_rsp_t ack;
  logic read_credit_return;
  logic read_take;
  port_idx_t read_take_port;
  logic read_cancel;
  port_idx_t read_cancel_port;
  logic [NUM_PORTS-1:0] read_room;
  logic ack_credit_return;
  logic merge_retire_valid;
  bucket_t merge_retire_bucket;
  logic [NUM_EVENTS-1:0] pipe_events;
  logic [RETIRE_COUNT_W-1:0] fill_writes;
  logic fill_retry;
  logic [(1<<MSHR_IDX_W)-1:0] batch_open;
  logic [(1<<MSHR_IDX_W)-1:0] batch_ready;
  logic [(1<<MSHR_IDX_W)-1:0] batch_drop;
  logic batch_close;
  mshr_idx_t batch_close_idx;
  logic pipe_busy;
  line_addr_t walk_base;
  line_addr_t walk_limit;
  logic [NUM_BUCKETS-1:0] walk_buckets;
  logic walk_result_valid;
  logic walk_result_replay;
  logic walk_evicting;

  idl_tag_pipe #(
      .SETS        (SETS),
      .READ_CREDITS(RspReadShared + NUM_PORTS)
  ) u_tag_pipe (
      .clk                (gated_clk),
      .rst_n              (slice_rst_n),
      .powered            (running),
      .rsv_enable         (cfg.rsv_enable[SLICE]),
      .req_in             (pipe_req.dst),
      .fill               (fill_link.pipe),
      .fill_writes        (fill_writes),
      .fill_retry         (fill_retry),
      .batch_open         (batch_open),
      .batch_ready        (batch_ready),
      .batch_drop         (batch_drop),
      .batch_close        (batch_close),
      .batch_close_idx    (batch_close_idx),
      .walk               (walk_slot.pipe),
      .da_cmd             (da_cmd.pipe),
      .da_merge           (da_merge.pipe),
      .mshr_cmd           (mshr_cmd.pipe),
      .wbb_alloc          (wbb_alloc.pipe),
      .cfg                (cfg),
      .walk_base          (walk_base),
      .walk_limit         (walk_limit),
      .walk_buckets       (walk_buckets),
      .walk_result_valid  (walk_result_valid),
      .walk_result_replay (walk_result_replay),
      .walk_evicting      (walk_evicting),
      .ack_valid          (ack_valid),
      .ack                (ack),
      .read_credit_return (read_credit_return),
      .ack_credit_return  (ack_credit_return),
      .read_take          (read_take),
      .read_take_port     (read_take_port),
      .read_cancel        (read_cancel),
      .read_cancel_port   (read_cancel_port),
      .read_room          (read_room),
      .merge_retire_valid (merge_retire_valid),
      .merge_retire_bucket(merge_retire_bucket),
      .event_pulse        (pipe_events),
      .busy               (pipe_busy)
  );

  // MSHR file
  logic mshr_retire_valid;
  bucket_t mshr_retire_bucket;
  logic mshr_empty;
  // the pipe keeps its own install flag per entry from the allocation
  /* verilator lint_off UNUSEDSIGNAL */
  logic fill_install;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fill_rsp.valid = running && mem_rsp.valid;
  assign fill_rsp.rsp   = mem_rsp.rsp;

  idl_mshr u_mshr (
      .clk          (gated_clk),
      .rst_n        (slice_rst_n),
      .powered      (running),
      .cmd_if       (mshr_cmd.mshr),
      .fill_if      (fill_link.mshr),
      .fill_install (fill_install),
      .fill_writes  (fill_writes),
      .fill_retry   (fill_retry),
      .batch_open   (batch_open),
      .batch_ready  (batch_ready),
      .batch_drop   (batch_drop),
      .batch_close  (batch_close),
      .batch_close_idx(batch_close_idx),
      .wbb_status   (wbb_alloc.status),
      .mem_req_if   (mshr_mem),
      .mem_rsp_if   (fill_rsp.dst),
      .rsp_if       (mshr_rsp.src),
      .retire_valid (mshr_retire_valid),
      .retire_bucket(mshr_retire_bucket),
      .mark         (running && ctl.mshr_mark),
      .marked_clear (ctl.mshr_marked_clear),
      .empty        (mshr_empty)
  );

  // write-back buffer
  logic writeback_event;
  logic [NUM_MEM_PORTS-1:0] wbb_retire_valid;
  bucket_t [NUM_MEM_PORTS-1:0] wbb_retire_bucket;
  logic [NUM_MEM_PORTS-1:0][RETIRE_COUNT_W-1:0] wbb_retire_count;

  idl_wbb u_wbb (
      .clk            (gated_clk),
      .rst_n          (slice_rst_n),
      .powered        (running),
      .alloc_if       (wbb_alloc.wbb),
      .data_if        (wbb_data.dst),
      .mem_req_if     (wbb_mem),
      .retire_valid   (wbb_retire_valid),
      .retire_bucket  (wbb_retire_bucket),
      .retire_count   (wbb_retire_count),
      .writeback_event(writeback_event)
  );

  // data array
  logic ecc_corrected;
  logic ecc_uncorrectable;
  line_addr_t ecc_line;

  idl_data_array #(
      .SETS(SETS)
  ) u_data_array (
      .clk              (gated_clk),
      .rst_n            (slice_rst_n),
      .powered          (running),
      .cmd_if           (da_cmd.array),
      .rsp_if           (da_rsp.src),
      .wbb_if           (wbb_data.src),
      .merge_if         (da_merge.array),
      .wbb_status       (wbb_alloc.status),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .ecc_line         (ecc_line)
  );

  // maintenance walker
  line_status_t [WBB_ENTRIES-1:0] wbb_status;
  logic [WBB_ENTRIES-1:0] wbb_valid;

  assign wbb_status = wbb_alloc.status;

  always_comb begin
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      wbb_valid[i] = wbb_status[i].valid;
    end
  end

  assign walk_ctl.start = running && ctl.walk_start;
  assign walk_ctl.op = ctl.walk_op;
  assign walk_ctl.filter = ctl.walk_filter;
  assign walk_ctl.range_base = ctl.walk_base;
  assign walk_ctl.range_limit = ctl.walk_limit;
  assign walk_ctl.bucket_mask = ctl.walk_buckets;

  idl_walker #(
      .SETS(SETS)
  ) u_walker (
      .clk           (gated_clk),
      .rst_n         (slice_rst_n),
      .slot_if       (walk_slot.walker),
      .ctl_if        (walk_ctl.walker),
      .steal         (ctl.walk_steal),
      .filter_base   (walk_base),
      .filter_limit  (walk_limit),
      .filter_buckets(walk_buckets),
      .result_valid  (walk_result_valid),
      .result_replay (walk_result_replay),
      .evicting      (walk_evicting),
      .wbb_valid     (wbb_valid),
      .tags_ready    (walker_done)
  );

  assign ctl.walk_busy  = alive && walk_ctl.busy;
  assign ctl.walk_done  = alive && walk_ctl.done;
  assign ctl.tags_ready = tags_ready;

  // responses
  logic rsp_retire_valid;
  bucket_t rsp_retire_bucket;

  logic rsp_empty;

  idl_slice_rsp #(
      .READ_DEPTH(RspReadShared)
  ) u_rsp (
      .clk               (gated_clk),
      .rst_n             (slice_rst_n),
      .da_rsp            (da_rsp.dst),
      .read_take         (read_take),
      .read_take_port    (read_take_port),
      .read_cancel       (read_cancel),
      .read_cancel_port  (read_cancel_port),
      .read_room         (read_room),
      .ack_valid         (ack_valid),
      .ack               (ack),
      .mshr_rsp          (mshr_rsp.dst),
      .out               (rsp_out.slice_src),
      .read_credit_return(read_credit_return),
      .ack_credit_return (ack_credit_return),
      .retire_valid      (rsp_retire_valid),
      .retire_bucket     (rsp_retire_bucket),
      .empty             (rsp_empty)
  );

  assign line_rsp.valid = alive && rsp_out.valid;
  assign line_rsp.rsp   = rsp_out.rsp;
  assign rsp_out.ready  = running && line_rsp.ready;
  assign rsp_out.room   = running ? line_rsp.room : '0;

  // retirements
  logic [RetireSources-1:0] retire_valid;
  bucket_t [RetireSources-1:0] retire_bucket;
  logic [RetireSources-1:0][RETIRE_COUNT_W-1:0] retire_count;

  always_comb begin
    retire_valid[RetireRsp] = rsp_retire_valid;
    retire_bucket[RetireRsp] = rsp_retire_bucket;
    retire_valid[RetireMshr] = mshr_retire_valid;
    retire_bucket[RetireMshr] = mshr_retire_bucket;
    retire_valid[RetireMerge] = merge_retire_valid;
    retire_bucket[RetireMerge] = merge_retire_bucket;
    for (int s = 0; s < RetireWbb; s++) begin
      retire_count[s] = RETIRE_COUNT_W'(1);
    end
    for (int p = 0; p < NUM_MEM_PORTS; p++) begin
      retire_valid[RetireWbb+p]  = wbb_retire_valid[p];
      retire_bucket[RetireWbb+p] = wbb_retire_bucket[p];
      retire_count[RetireWbb+p]  = wbb_retire_count[p];
    end
  end

  logic retire_idle;

  idl_slice_retire #(
      .SOURCES(RetireSources)
  ) u_retire (
      .clk         (gated_clk),
      .rst_n       (slice_rst_n),
      .event_valid (retire_valid),
      .event_bucket(retire_bucket),
      .event_count (retire_count),
      .out         (retire_out.src),
      .idle        (retire_idle)
  );

  assign retire_report.valid  = alive && retire_out.valid;
  assign retire_report.retire = retire_out.retire;

  // downstream requests
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_MEM_PORTS-1:0] mem_req_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_mem_port
    assign mem_rd[p].valid = alive && mshr_mem[p].valid;
    assign mem_rd[p].req = mshr_mem[p].req;
    assign mshr_mem[p].ready = running && mem_rd[p].ready;
    assign mem_wr[p].valid = alive && wbb_mem[p].valid;
    assign mem_wr[p].req = wbb_mem[p].req;
    assign wbb_mem[p].ready = running && mem_wr[p].ready;
    assign mem_req_valid[p] = mem_rd[p].valid || mem_wr[p].valid;
  end

  // idle for the power sequencer
  assign ctl.idle = alive && input_empty && !pipe_busy && mshr_empty && rsp_empty &&
      (wbb_alloc.free_count == (WBB_IDX_W + 1)'(WBB_ENTRIES)) && !walk_ctl.busy && retire_idle;

  // events
  always_comb begin
    events.pulse = '0;
    if (alive) begin
      events.pulse = pipe_events;
      events.pulse[EVT_ACCESS] = usage_access;
      events.pulse[EVT_WRITEBACK] = writeback_event;
      events.pulse[EVT_ECC_CORR] = ecc_corrected;
      events.pulse[EVT_ECC_UNCORR] = ecc_uncorrectable;
    end
    events.ecc_valid = alive && (ecc_corrected || ecc_uncorrectable);
    events.ecc_uncorrectable = ecc_uncorrectable;
    events.ecc_line = ecc_line;
  end

endmodule
